// Tracking under drift, and resets in mid-traffic

package coc_tb_track_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_train_pkg::*;

  // Readings of the specification where it leaves a choice open.
  //
  // The interval counts every cycle outside the ignored span of a PHY-master window,
  // from the request rise to the cycle after the acknowledge falls, and restarts at each
  // tracking write seen at the port and at a tracking enable. The block may place these
  // restarts and the expiry a few cycles away from the port event, so the plant drives
  // counts that net to zero for LoopGuard cycles around each of them and the sums stay
  // exact. A nibble has locked once the read DQS of every rank is within one step of the
  // true phase, and its distance after lock is the worst over its ranks.
  localparam int unsigned LoopGuard = 16;
  localparam int unsigned RampPeriod = 20000;
  localparam int unsigned RampCycles = 280000;
  localparam int unsigned RampOffset = 3;
  localparam int unsigned RampDetectorGain = 4;
  localparam int unsigned LockBound = 100000;
  localparam int unsigned AccuracyTarget = 2;
  localparam int unsigned RefusedCycles = 160000;
  localparam int unsigned DriftSteps = 3;
  localparam int unsigned AckResetCycles = 8;
  localparam int unsigned RetrainDriftPeriod = 2000;
  localparam int unsigned RetrainRampCycles = 240000;
  localparam int unsigned RetrainDqsCycles = 60000;
  localparam int unsigned RetrainDqsJobs = 2;
  localparam int unsigned RetrainDqsLimit = 400000;

  // Rank order under an acknowledge one to six cycles after the request: page 0 moves
  // nibbles 0 and 8 at every expiry of a 256-cycle interval, and the run lasts this many
  // of its windows
  localparam int unsigned RankOrderWindows = 200;
  localparam int unsigned RankOrderPages = 3;
  localparam int unsigned RankOrderNibble = 8;

  // Shadow slots checked after a reset: read DQ bit 0, read DQS, write DQS
  localparam int unsigned ResetSlots[3] = '{0, 8, 11};

  // Fields and shadow slots of the gate and leveling pairs
  localparam dly_field_e ResetPairFields[4] = '{DLY_GATE_COARSE, DLY_GATE_FINE, DLY_WR_DQS,
                                                DLY_WR_DQ};
  localparam int unsigned ResetPairSlots[7] = '{4, 5, 6, 7, 9, 10, 11};

  class tb_track_tests extends tb_train_tests;
    // loop log in the sequence-file format of the NumPy loop model
    int loop_fd;
    string loop_path;
    string loop_script;
    longint loop_cycle;
    bit loop_on[MaxSubch];
    bit loop_guard[MaxSubch];
    int unsigned loop_interval[MaxSubch];
    int unsigned loop_counted[MaxSubch];
    int loop_sums[MaxSubch][MaxNibbles];
    int unsigned loop_kp[MaxSubch];
    int unsigned loop_ki[MaxSubch];
    int unsigned loop_dead_band[MaxSubch];
    int unsigned loop_step[MaxSubch];
    int unsigned loop_expiries;
    longint quiet_until[MaxSubch];
    longint update_end[MaxSubch];
    bit mstr_ack_h1[MaxSubch];
    bit mstr_ack_h2[MaxSubch];

    // tracking writes seen at the port
    int unsigned rd_dqs_landed[MaxSubch];
    int first_move[MaxSubch][MaxRanks][MaxNibbles];
    bit record_first_move;

    // accuracy under the ramp
    bit accuracy_on;
    longint accuracy_start;
    longint lock_at[MaxSubch][MaxNibbles];
    int worst_distance;
    string worst_where;

    // moves per update window, and write DQS moves in landing order
    bit moved_in_window[MaxSubch][MaxRanks][MaxNibbles][2];
    bit update_req_q[MaxSubch];
    string move_error;
    int wr_moves[MaxSubch][MaxRanks][MaxNibbles][$];

    // last sequencer read DQS write of the subchannel under test, with the true phase then,
    // and tracking writes landed while it had a job
    int sequencer_code[MaxRanks][MaxNibbles];
    int sequencer_truth[MaxRanks][MaxNibbles];
    int unsigned landed_in_job;

    // window counts of the subchannel under test, and the flip of its counts
    int unsigned window_pd_cycles;
    bit flip_at_window;
    bit flipped;

    // one-rank read DQS retrains under the ramp: ranks of the jobs in hand, the rank that
    // the open window commits, and per rank the live cycles since its commit window closed
    bit accuracy_live;
    bit retrain_watch_on;
    bit guard_commits;
    int unsigned retrain_ranks[MaxSubch][$];
    int unsigned retrain_next[MaxSubch];
    int unsigned retrain_done[MaxSubch];
    bit retrain_irq_q[MaxSubch];
    bit retrain_window_q[MaxSubch];
    int retrain_commit_rank[MaxSubch];
    bit guard_on[MaxSubch][MaxRanks];
    int unsigned guard_count[MaxSubch][MaxRanks];
    int unsigned guard_windows[MaxSubch][MaxRanks];
    int unsigned guards_started;
    int unsigned guarded_writes;
    int unsigned closest_move;
    int worst_port_distance;
    string worst_port_where;
    string retrain_error;

    // Read DQS moves of the rank-order test in landing order, with every rank committed:
    // the ranks the move in progress has reached, its amount and the window of each rank,
    // then what each PHY-update window carried
    bit rank_watch_on;
    bit rank_window_check;
    logic [MaxSubch-1:0] rank_pages;
    logic [MaxNibbles-1:0] rank_moving;
    logic [MaxRanks-1:0] rank_landed[MaxSubch][MaxNibbles];
    bit rank_out_of_order[MaxSubch][MaxNibbles];
    int rank_amount[MaxSubch][MaxNibbles];
    longint rank_window_of[MaxSubch][MaxNibbles][MaxRanks];
    int unsigned rank_moves;
    int unsigned rank_split_moves;
    int unsigned rank_errors;
    string rank_first_error;
    string rank_first_split;
    bit rank_req_q[MaxSubch];
    longint rank_window_start[MaxSubch];
    int unsigned rank_windows[MaxSubch];
    logic [MaxRanks-1:0] rank_carried[MaxSubch][MaxNibbles];
    int unsigned rank_other_writes[MaxSubch];
    int unsigned rank_window_misses;
    string rank_first_miss;

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      rank_watch_on = 1'b0;
      rank_window_check = 1'b0;
      loop_fd = 0;
      loop_cycle = 0;
      loop_expiries = 0;
      loop_script = "dv/unit/pi_model.py";
      void'($value$plusargs("pi_model=%s", loop_script));
      accuracy_on = 1'b0;
      accuracy_live = 1'b0;
      retrain_watch_on = 1'b0;
      retrain_error = "";
      record_first_move = 1'b0;
      flip_at_window = 1'b0;
      reset_error = "";
      move_error = "";
      reset_cycles_seen = 0;
      clear_loop();
    endfunction

    function void clear_loop();
      for (int s = 0; s < MaxSubch; s++) begin
        loop_on[s] = 1'b0;
        loop_guard[s] = 1'b0;
        loop_counted[s] = 0;
        quiet_until[s] = -1;
        update_end[s] = -1000000;
        mstr_ack_h1[s] = 1'b0;
        mstr_ack_h2[s] = 1'b0;
        rd_dqs_landed[s] = 0;
        update_req_q[s] = 1'b0;
        foreach (moved_in_window[, r, n, f]) moved_in_window[s][r][n][f] = 1'b0;
        for (int r = 0; r < MaxRanks; r++)
          for (int n = 0; n < MaxNibbles; n++) wr_moves[s][r][n].delete();
        for (int n = 0; n < MaxNibbles; n++) loop_sums[s][n] = 0;
        for (int r = 0; r < MaxRanks; r++)
          for (int n = 0; n < MaxNibbles; n++) first_move[s][r][n] = 0;
      end
      window_pd_cycles = 0;
      flipped = 1'b0;
    endfunction

    // Per cycle: landings, interval sums and expiries, guards, accuracy
    function void loop_sample(int unsigned s);
      bit write_here;
      bit excluded;
      write_here = vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s &&
                   vif.phyupd_req[s] && vif.phyupd_ack[s];
      excluded = vif.phymstr_req[s] || vif.phymstr_ack[s] || mstr_ack_h1[s] || mstr_ack_h2[s];

      if (write_here) begin
        int move;
        int unsigned rank;
        int unsigned nibble;
        rank = vif.dly_write.rank;
        nibble = vif.dly_write.nibble;
        move = circ_diff(int'(vif.dly_write.code),
                         plants[s].phy_code(rank, nibble, 0, vif.dly_write.field), num_codes);
        if (moved_in_window[s][rank][nibble][vif.dly_write.field == DLY_WR_DQS] &&
            move_error == "")
          move_error = $sformatf("cycle %0d: subch %0d rank %0d nibble %0d field %s moved twice in one update window",
                                   loop_cycle, s, rank, nibble, vif.dly_write.field.name());
        moved_in_window[s][rank][nibble][vif.dly_write.field == DLY_WR_DQS] = 1'b1;
        if (vif.dly_write.field == DLY_WR_DQS) wr_moves[s][rank][nibble].push_back(move);
        if (vif.dly_write.field == DLY_RD_DQS) rd_dqs_landed[s]++;
        if (record_first_move && first_move[s][rank][nibble] == 0 &&
            vif.dly_write.field == DLY_RD_DQS)
          first_move[s][rank][nibble] = move;
        if (loop_on[s]) begin
          $fdisplay(loop_fd, "M %0d %0d %0d %0d %0d %0d %0d", loop_cycle, s, rank, nibble,
                    int'(vif.dly_write.field), move, loop_step[s]);
          loop_counted[s] = 0;
          for (int n = 0; n < num_nibbles; n++) loop_sums[s][n] = 0;
        end
      end

      if (s == focus && vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s &&
          vif.phymstr_req[s] && vif.phymstr_ack[s] && vif.dly_write.field == DLY_RD_DQS) begin
        sequencer_code[vif.dly_write.rank][vif.dly_write.nibble] = vif.dly_write.code;
        sequencer_truth[vif.dly_write.rank][vif.dly_write.nibble] =
            (truth_of(s, vif.dly_write.nibble) % int'(num_codes) + int'(num_codes)) %
            int'(num_codes);
      end
      if (s == focus && write_here && vif.busy[s]) landed_in_job++;

      if (loop_on[s] && !excluded) begin
        loop_counted[s]++;
        for (int n = 0; n < num_nibbles; n++) loop_sums[s][n] += plants[s].pd_net[n];
        if (loop_counted[s] >= loop_interval[s]) begin
          string counts;
          counts = "";
          for (int n = 0; n < num_nibbles; n++) counts = {counts, $sformatf(" %0d", loop_sums[s][n])};
          $fdisplay(loop_fd, "E %0d %0d %0d %0d %0d %0d%s", loop_cycle, s, loop_kp[s], loop_ki[s],
                    loop_dead_band[s], loop_step[s], counts);
          loop_expiries++;
          loop_counted[s] = 0;
          for (int n = 0; n < num_nibbles; n++) loop_sums[s][n] = 0;
        end
      end

      if (vif.phyupd_req[s] && !update_req_q[s])
        foreach (moved_in_window[, r, n, f]) moved_in_window[s][r][n][f] = 1'b0;
      update_req_q[s] = vif.phyupd_req[s];
      if (vif.phyupd_req[s] || vif.phyupd_ack[s]) update_end[s] = loop_cycle;
      if (loop_guard[s])
        plants[s].pd_balanced = quiet_until[s] > loop_cycle ||
                                loop_cycle - update_end[s] <= LoopGuard ||
                                (loop_on[s] && (loop_counted[s] + LoopGuard >= loop_interval[s] ||
                                                loop_counted[s] < LoopGuard));
      if ((vif.phymstr_req[s] || vif.phymstr_ack[s]) && plants[s].pd_in_window)
        window_pd_cycles++;
      mstr_ack_h2[s] = mstr_ack_h1[s];
      mstr_ack_h1[s] = vif.phymstr_ack[s];
    endfunction

    // Distance of every committed read DQS from the true phase, lock per nibble
    function void accuracy_sample();
      for (int s = 0; s < num_subch; s++) begin
        // a read DQS retrain leaves sweep codes in the PHY until its window closes
        if (accuracy_live && (vif.phymstr_req[s] || vif.phymstr_ack[s])) continue;
        for (int n = 0; n < num_nibbles; n++) begin
          int truth;
          int worst;
          truth = plants[s].pd_target[n] + plants[s].drift(n);
          worst = 0;
          for (int r = 0; r < num_ranks; r++) begin
            int distance;
            distance = circ_dist(plants[s].phy_code(r, n, 0, DLY_RD_DQS), truth, num_codes);
            if (distance > worst) worst = distance;
          end
          if (lock_at[s][n] < 0 && worst <= 1) lock_at[s][n] = loop_cycle;
          if (lock_at[s][n] >= 0 && worst > worst_distance) begin
            worst_distance = worst;
            worst_where = $sformatf("subch %0d nibble %0d at cycle %0d", s, n,
                                    loop_cycle - accuracy_start);
          end
        end
      end
    endfunction

    // Every output low and every field zero while the reset is asserted
    int unsigned reset_cycles_seen;
    string reset_error;

    function void reset_sample();
      reset_cycles_seen++;
      if (reset_error != "") return;
      if (vif.phymstr_req != '0 || vif.phyupd_req != '0 || vif.phymstr_type != '0 ||
          vif.phymstr_cs_state != '0 || vif.cmd_valid || vif.dly_valid || vif.fenced != '0 ||
          vif.busy != '0 || vif.trained != '0 || vif.tracking != '0 || vif.irq != '0 ||
          apb.vif.pready || apb.vif.pslverr || apb.vif.prdata != '0)
        reset_error = $sformatf("cycle %0d, reset cycle %0d: output not low in reset (requests %b %b, valids %b %b, pready %b, prdata 0x%08h, status %b %b %b %b, irq %b)",
                                loop_cycle, reset_cycles_seen, vif.phymstr_req, vif.phyupd_req,
                                vif.cmd_valid, vif.dly_valid, apb.vif.pready, apb.vif.prdata,
                                vif.fenced, vif.busy, vif.trained, vif.tracking, vif.irq);
    endfunction

    // Reset held for some cycles. The block enters it at the second rising edge at which
    // rst_n is low and leaves it at the second at which it is high, and samples its inputs
    // first at the third, the first cycle after reset. The watch checks the outputs in
    // every cycle of the block's own reset.
    task pulse_reset(int unsigned cycles);
      reset_cycles_seen = 0;
      vif.rst_n <= 1'b0;
      ticks(cycles);
      vif.rst_n <= 1'b1;
      for (int s = 0; s < MaxSubch; s++) jobs_expected[s] = 0;
      if (reset_error != "") tb_fail(reset_error);
    endtask

    task loop_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        loop_cycle++;
        if (!vif.block_rst_n) begin
          reset_sample();
          if (reset_error != "") tb_fail(reset_error);
          continue;
        end
        for (int s = 0; s < num_subch; s++) begin
          if (flip_at_window && s == focus && vif.phymstr_req[s] && !flipped) begin
            plants[s].pd_force = PD_EARLY;
            flipped = 1'b1;
          end
          loop_sample(s);
        end
        if (retrain_watch_on) retrain_sample();
        if (accuracy_on && loop_cycle % 4 == 0) accuracy_sample();
        if (move_error != "") tb_fail(move_error);
      end
    endtask

    // Log file and the model run
    function void loop_open(string name);
      loop_path = $sformatf("%s/%s_%0dx%0dx%0dx%0d_s%0d.loop", log_dir(), name, num_subch,
                            num_nibbles, num_ranks, code_width, test_seed);
      loop_fd = $fopen(loop_path, "w");
      if (loop_fd == 0) tb_fail($sformatf("cannot open %s", loop_path));
      $fdisplay(loop_fd, "B %0d %0d %0d %0d", num_subch, num_nibbles, num_ranks, code_width);
    endfunction

    function string log_dir();
      string dir;
      dir = ".";
      void'($value$plusargs("log_dir=%s", dir));
      return dir;
    endfunction

    // The log ends at a quiet point of every logged page, so that no move of its
    // last expiry is still on its way: no PHY-update request or acknowledge, and
    // more counting cycles since its last expiry or landing than the longest
    // deferral of a request (Tracking) and the request's rise
    task loop_quiet();
      longint start;
      int unsigned settle;
      settle = num_subch * (num_nibbles + 1) + 5 + 8;
      start = loop_cycle;
      forever begin
        bit quiet;
        quiet = 1'b1;
        for (int s = 0; s < num_subch; s++)
          if (loop_on[s] && (vif.phyupd_req[s] || vif.phyupd_ack[s] || loop_counted[s] <= settle))
            quiet = 1'b0;
        if (quiet) break;
        if (loop_cycle - start > 20000) tb_fail("no quiet point to end the loop log");
        tick();
      end
    endtask

    task loop_close_and_check();
      int status;
      loop_quiet();
      $fdisplay(loop_fd, "Z %0d", loop_cycle);
      $fclose(loop_fd);
      loop_fd = 0;
      for (int s = 0; s < num_subch; s++) loop_on[s] = 1'b0;
      $display("loop log %s: %0d expiries", loop_path, loop_expiries);
      status = $system($sformatf("python3 %s %s", loop_script, loop_path));
      if (status != 0)
        tb_fail($sformatf("NumPy loop model disagrees with the moves, exit status %0d", status));
    endtask

    // Loop settings of a page as read back, and the start of its model
    task loop_start(int unsigned s);
      logic [31:0] gain;
      logic [31:0] control;
      read_field(s, PageTrackGain, gain);
      read_field(s, PageTrackCtrl, control);
      loop_kp[s] = gain[7:0];
      loop_ki[s] = gain[15:8];
      loop_dead_band[s] = control[3:0];
      loop_step[s] = control[7:4];
      loop_interval[s] = (control[31:16] < TrackIntervalMin) ? TrackIntervalMin : control[31:16];
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          $fdisplay(loop_fd, "C %0d %0d %0d %0d %0d", loop_cycle, s, r, n, int'(DLY_RD_DQS));
      $display("subch %0d loop: kp %0d ki %0d dead band %0d step %0d interval %0d", s, loop_kp[s],
               loop_ki[s], loop_dead_band[s], loop_step[s], loop_interval[s]);
    endtask

    // Tracking on for the pages, with the interval model started at the enable
    task tracking_on(logic [MaxSubch-1:0] pages, bit logged);
      if (!logged) begin
        for (int s = 0; s < num_subch; s++)
          if (pages[s]) apb.write(page_addr(s, PageCtrl), 32'h3);
        return;
      end
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        loop_guard[s] = 1'b1;
        quiet_until[s] = loop_cycle + 1000000;
        plants[s].pd_balanced = 1'b1;
      end
      ticks(4);
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        if (logged) loop_start(s);
        apb.write(page_addr(s, PageCtrl), 32'h3);
        quiet_until[s] = loop_cycle + LoopGuard;
        loop_counted[s] = 0;
        for (int n = 0; n < num_nibbles; n++) loop_sums[s][n] = 0;
        loop_on[s] = logged;
      end
    endtask

    // Eyes and phase-detector targets shared by each nibble, read DQS committed on every
    // rank, tracking still off
    task track_bring_up(logic [MaxSubch-1:0] pages);
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        make_dqs_eyes(s);
        plants[s].drift_period = 0;
      end
      program_tables(DLY_RD_DQS);
      apb.write(GlbQuantum, (200 + 294 + 64 + 3) / 4);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd4096);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageCtrl), pages[s] ? 32'h1 : 32'h0);
      end
      enable_engine();
      wait_clean(pages, 60000);
      for (int s = 0; s < num_subch; s++)
        if (pages[s]) submit(s, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(pages, 1, BringUpCycles);
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) begin
            logic [31:0] data;
            apb.read(shadow_addr(s, r, n, 8), data);
            if (!data[8]) tb_fail($sformatf("subch %0d rank %0d nibble %0d read DQS not committed",
                                            s, r, n));
          end
      end
    endtask

    // The read-centering table sweeps read DQ from now on
    task sweep_read_dq();
      write_step(KIND_RD_CENTER, 4, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, setup.hyst, setup.threshold,
                                               setup.bursts, setup.burst_gap, setup.settle,
                                               setup.pattern));
    endtask

    task set_loop(int unsigned s, int unsigned kp, int unsigned ki, int unsigned dead_band,
                  int unsigned step, int unsigned interval);
      apb.write(page_addr(s, PageTrackGain), {16'h0, 8'(ki), 8'(kp)});
      apb.write(page_addr(s, PageTrackCtrl), {16'(interval), 8'h00, 4'(step), 4'(dead_band)});
    endtask

    function int truth_of(int unsigned s, int unsigned n);
      return plants[s].pd_target[n] + plants[s].drift(n);
    endfunction

    function int read_dqs(int unsigned s, int unsigned r, int unsigned n);
      return plants[s].phy_code(r, n, 0, DLY_RD_DQS);
    endfunction

    // One step per RampPeriod with one step of jitter on every nibble, and a detector of
    // gain counts per step. A nonzero offset moves each detector target by that many steps
    // either way.
    task start_ramp(logic [MaxSubch-1:0] pages, int unsigned offset, int unsigned gain);
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        plants[s].drift_period = RampPeriod;
        plants[s].drift_origin = plants[s].cycle;
        for (int n = 0; n < num_nibbles; n++) begin
          plants[s].drift_offset[n] = plants[s].rng.range(0, RampPeriod - 1);
          if (offset != 0)
            plants[s].pd_target[n] += plants[s].rng.percent(50) ? int'(offset) : -int'(offset);
        end
        plants[s].pd_jitter = 1;
        plants[s].pd_gain = gain;
      end
    endtask

    // Tracking accuracy: ramp of one step per RampPeriod with one step of jitter on every
    // nibble of every subchannel, default loop registers, moves against the NumPy model
    task test_track_ramp();
      logic [MaxSubch-1:0] pages;
      int unsigned ramp_gain;
      longint latest_lock;
      string late_nibble;
      ramp_gain = RampDetectorGain;
      void'($value$plusargs("pd_gain=%d", ramp_gain));
      monitor.cycle_budget = 2 * BringUpCycles + RampCycles + 100000;
      choose_addresses();
      set_backpressure(90, 90);
      focus = 0;
      pages = MaxSubch'((1 << num_subch) - 1);
      start_run(0);
      track_bring_up(pages);

      // phase ramp, jitter and a step of RampOffset that tracking must pull in
      start_ramp(pages, RampOffset, ramp_gain);
      loop_open("track_ramp");
      tracking_on(pages, 1'b1);
      step_limit = loop_step[0];

      accuracy_start = loop_cycle;
      worst_distance = 0;
      worst_where = "";
      for (int s = 0; s < MaxSubch; s++)
        for (int n = 0; n < MaxNibbles; n++) lock_at[s][n] = -1;
      accuracy_on = 1'b1;
      ticks(RampCycles);
      accuracy_on = 1'b0;

      // quiet counts let the last moves land before the log closes
      for (int s = 0; s < num_subch; s++) plants[s].pd_force = PD_BALANCED;
      ticks(3 * loop_interval[0] + 2000);
      loop_close_and_check();

      latest_lock = 0;
      late_nibble = "";
      for (int s = 0; s < num_subch; s++)
        for (int n = 0; n < num_nibbles; n++) begin
          if (lock_at[s][n] < 0) tb_fail($sformatf("subch %0d nibble %0d never locked", s, n));
          if (lock_at[s][n] - accuracy_start > latest_lock) begin
            latest_lock = lock_at[s][n] - accuracy_start;
            late_nibble = $sformatf("subch %0d nibble %0d", s, n);
          end
        end
      $display("tracking accuracy: worst_distance_steps=%0d target_steps=%0d lock_cycles=%0d ramp_steps=%0d subchannels=%0d nibbles=%0d ranks=%0d cycles=%0d",
               worst_distance, AccuracyTarget, latest_lock, RampCycles / RampPeriod, num_subch,
               num_nibbles, num_ranks, RampCycles);
      $display("worst distance at %s, latest lock on %s", worst_where, late_nibble);
      if (latest_lock > LockBound)
        tb_fail($sformatf("lock took %0d cycles on %s, bound %0d", latest_lock, late_nibble,
                          LockBound));
      if (worst_distance > int'(AccuracyTarget))
        tb_fail($sformatf("tracked read DQS %0d steps from the true phase after lock, %s",
                          worst_distance, worst_where));
      for (int s = 0; s < num_subch; s++)
        if (vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
    endtask

    // Per cycle while one-rank read DQS retrains run under the ramp. A job completes in the
    // window that commits its rank, and the commit restarts the interval and drops the
    // rank's pending moves, so the first read DQS tracking write to reach that rank after
    // the window must come a fresh interval of live cycles after it. The block may count a
    // cycle or two more than we do at each window edge, as the loop model allows, hence
    // two cycles per window and LoopGuard of slack.
    function void retrain_sample();
      for (int s = 0; s < num_subch; s++) begin
        bit window;
        window = vif.phymstr_req[s] || vif.phymstr_ack[s];

        if (vif.irq[s] && !retrain_irq_q[s]) begin
          if (retrain_ranks[s].size() == 0) begin
            if (retrain_error == "")
              retrain_error = $sformatf("cycle %0d: subch %0d reported a job done with none in hand",
                                        loop_cycle, s);
          end else begin
            retrain_commit_rank[s] = int'(retrain_ranks[s].pop_front());
            retrain_done[s]++;
          end
        end
        retrain_irq_q[s] = vif.irq[s];

        if (window && !retrain_window_q[s])
          for (int r = 0; r < num_ranks; r++) guard_windows[s][r]++;
        retrain_window_q[s] = window;
        if (!window && retrain_commit_rank[s] >= 0 && guard_commits) begin
          guard_on[s][retrain_commit_rank[s]] = 1'b1;
          guard_count[s][retrain_commit_rank[s]] = 0;
          guard_windows[s][retrain_commit_rank[s]] = 0;
          guards_started++;
        end
        if (!window) retrain_commit_rank[s] = -1;

        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s && vif.phyupd_req[s] &&
            vif.phyupd_ack[s] && vif.dly_write.field == DLY_RD_DQS) begin
          int unsigned rank;
          int unsigned nibble;
          int distance;
          rank = vif.dly_write.rank;
          nibble = vif.dly_write.nibble;
          distance = circ_dist(int'(vif.dly_write.code), truth_of(s, nibble), num_codes);
          if (lock_at[s][nibble] >= 0 && distance > worst_port_distance) begin
            worst_port_distance = distance;
            worst_port_where = $sformatf("subch %0d rank %0d nibble %0d wrote %0d at cycle %0d, true center %0d",
                                         s, rank, nibble, vif.dly_write.code,
                                         loop_cycle - accuracy_start,
                                         (truth_of(s, nibble) % int'(num_codes) +
                                          int'(num_codes)) % int'(num_codes));
          end
          if (guard_on[s][rank]) begin
            int bound;
            guarded_writes++;
            if (guard_count[s][rank] < closest_move) closest_move = guard_count[s][rank];
            bound = int'(loop_interval[s]) - int'(LoopGuard) - 2 * int'(guard_windows[s][rank]);
            if (int'(guard_count[s][rank]) < bound && retrain_error == "")
              retrain_error = $sformatf("cycle %0d: subch %0d rank %0d nibble %0d read DQS tracking write %0d live cycles after the window that committed the rank, a move from fresh counts needs %0d",
                                        loop_cycle, s, rank, nibble, guard_count[s][rank], bound);
            guard_on[s][rank] = 1'b0;
          end
        end

        if (!window)
          for (int r = 0; r < num_ranks; r++)
            if (guard_on[s][r]) guard_count[s][r]++;
      end
    endfunction

    task retrain_submit(int unsigned s);
      retrain_ranks[s].push_back(retrain_next[s]);
      submit(s, MaxRanks'(1 << retrain_next[s]));
      retrain_next[s] = (retrain_next[s] + 1) % num_ranks;
    endtask

    // Submits on every enabled page at each job end until the page has done jobs_wanted
    // jobs and the stretch of cycles has passed, keeping jobs_held jobs in hand. With drain
    // set the jobs in hand then run to their end. Commit windows are checked only for read
    // DQS retrains.
    task retrain_stretch(logic [MaxSubch-1:0] pages, int unsigned cycles,
                         int unsigned jobs_wanted, int unsigned jobs_held, bit read_dqs,
                         bit drain, int unsigned limit);
      longint start;
      bit open;
      start = loop_cycle;
      guard_commits = read_dqs;
      for (int s = 0; s < num_subch; s++) begin
        retrain_done[s] = 0;
        if (pages[s]) repeat (jobs_held) retrain_submit(s);
      end
      do begin
        tick();
        open = 1'b0;
        for (int s = 0; s < num_subch; s++) begin
          bit more;
          if (!pages[s]) continue;
          more = loop_cycle - start < cycles || retrain_done[s] < jobs_wanted;
          if (vif.irq[s]) begin
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            if (more && retrain_ranks[s].size() < jobs_held) retrain_submit(s);
          end
          if (more || (drain && retrain_ranks[s].size() != 0)) open = 1'b1;
        end
        if (retrain_error != "") tb_fail(retrain_error);
        if (loop_cycle - start > limit)
          tb_fail($sformatf("retrain jobs still in hand %0d cycles into the stretch", limit));
      end while (open);
      if (read_dqs) $display("read DQS retrains done after %0d cycles", loop_cycle - start);
      else $display("read DQ retrains done after %0d cycles", loop_cycle - start);
    endtask

    // Tracking accuracy while every enabled page retrains without a break, at the register
    // defaults under the ramp. One-rank read DQS retrains come first, with the commit
    // windows checked against the moves after them. Then read DQ retrains, which leave read
    // DQS to tracking alone, run for RetrainRampCycles.
    task test_track_retrain_ramp();
      logic [MaxSubch-1:0] pages;
      logic [31:0] gain;
      logic [31:0] control;
      logic [31:0] data;
      int unsigned count;
      int unsigned windows_before[MaxSubch];
      int unsigned landed_before[MaxSubch];
      int unsigned dqs_jobs[MaxSubch];
      longint latest_lock;
      string late_nibble;
      string failures[$];
      count = num_subch;
      void'($value$plusargs("pages=%d", count));
      if (count < 1 || count > num_subch)
        tb_fail($sformatf("+pages=%0d outside 1 to %0d", count, num_subch));
      monitor.cycle_budget = 2 * BringUpCycles + RetrainDqsLimit + RetrainRampCycles + 400000;
      choose_addresses();
      set_backpressure(90, 90);
      focus = 0;
      pages = MaxSubch'((1 << count) - 1);
      start_run(0);
      track_bring_up(pages);

      // loop registers at their reset values
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        read_field(s, PageTrackGain, gain);
        read_field(s, PageTrackCtrl, control);
        if (gain[15:0] != {8'd2, 8'd16} || control[7:0] != {4'd1, 4'd1} ||
            control[31:16] != 16'd4096)
          tb_fail($sformatf("subch %0d TRACK_GAIN 0x%08h TRACK_CTRL 0x%08h, not the reset values",
                            s, gain, control));
        loop_interval[s] = control[31:16];
      end

      start_ramp(pages, 0, RampDetectorGain);
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        apb.write(page_addr(s, PageIrqStatus), 32'hF);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
      end
      tracking_on(pages, 1'b0);
      step_limit = 1;

      for (int s = 0; s < MaxSubch; s++) begin
        retrain_ranks[s].delete();
        retrain_next[s] = 0;
        retrain_irq_q[s] = vif.irq[s];
        retrain_window_q[s] = vif.phymstr_req[s] || vif.phymstr_ack[s];
        retrain_commit_rank[s] = -1;
        for (int r = 0; r < MaxRanks; r++) begin
          guard_on[s][r] = 1'b0;
          guard_count[s][r] = 0;
          guard_windows[s][r] = 0;
        end
        for (int n = 0; n < MaxNibbles; n++) lock_at[s][n] = -1;
      end
      guards_started = 0;
      guarded_writes = 0;
      closest_move = '1;
      worst_distance = 0;
      worst_where = "";
      worst_port_distance = 0;
      worst_port_where = "";
      accuracy_start = loop_cycle;
      accuracy_live = 1'b1;
      accuracy_on = 1'b1;
      retrain_watch_on = 1'b1;

      // read DQS retrains, one job in hand per page
      retrain_stretch(pages, RetrainDqsCycles, RetrainDqsJobs, 1, 1'b1, 1'b1, RetrainDqsLimit);
      for (int s = 0; s < num_subch; s++) dqs_jobs[s] = retrain_done[s];
      sweep_read_dq();

      // read DQ retrains, one job active and one queued per page
      for (int s = 0; s < num_subch; s++) begin
        windows_before[s] = monitor.upd_windows[s];
        landed_before[s] = rd_dqs_landed[s];
      end
      retrain_stretch(pages, RetrainRampCycles, 0, 2, 1'b0, 1'b0, RetrainRampCycles + 1000);
      accuracy_on = 1'b0;
      retrain_watch_on = 1'b0;

      // figures first, then the verdict
      latest_lock = 0;
      late_nibble = "";
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        for (int n = 0; n < num_nibbles; n++) begin
          if (lock_at[s][n] < 0) failures.push_back($sformatf("subch %0d nibble %0d never locked", s, n));
          else if (lock_at[s][n] - accuracy_start > latest_lock) begin
            latest_lock = lock_at[s][n] - accuracy_start;
            late_nibble = $sformatf("subch %0d nibble %0d", s, n);
          end
        end
      end
      for (int s = 0; s < num_subch; s++) begin
        int unsigned windows;
        if (!pages[s]) continue;
        windows = monitor.upd_windows[s] - windows_before[s];
        read_field(s, PageUpdateCount, data);
        $display("subch %0d: %0d read DQS retrains, then %0d read DQ retrains with %0d PHY-update windows and %0d read DQS tracking writes, UPDATE_COUNT %0d in all",
                 s, dqs_jobs[s], retrain_done[s], windows, rd_dqs_landed[s] - landed_before[s],
                 data[15:0]);
        if (windows == 0)
          failures.push_back($sformatf("subch %0d: no PHY-update window in %0d cycles of read DQ retrains",
                                       s, RetrainRampCycles));
        if (vif.fenced[s]) failures.push_back($sformatf("subch %0d fenced", s));
        read_field(s, PageError, data);
        if (data[17:0] != 0) failures.push_back($sformatf("subch %0d ERROR 0x%05h", s, data[17:0]));
      end
      $display("tracking under retraining: worst_distance_steps=%0d port_worst_steps=%0d target_steps=%0d lock_cycles=%0d pages=%0d cycles=%0d commit_windows=%0d",
               worst_distance, worst_port_distance, AccuracyTarget, latest_lock, count,
               loop_cycle - accuracy_start, guards_started);
      if (guarded_writes == 0)
        $display("no read DQS tracking write reached a rank after its commit window");
      else
        $display("%0d first read DQS tracking writes after a commit window, the closest %0d live cycles after it",
                 guarded_writes, closest_move);
      $display("worst distance at %s", worst_where == "" ? "none" : worst_where);
      $display("worst tracking write: %s", worst_port_where == "" ? "none" : worst_port_where);
      if (latest_lock > LockBound)
        failures.push_back($sformatf("lock took %0d cycles on %s, bound %0d", latest_lock,
                                     late_nibble, LockBound));
      if (worst_distance > int'(AccuracyTarget))
        failures.push_back($sformatf("tracked read DQS %0d steps from the true center after lock, %s",
                                     worst_distance, worst_where));
      if (worst_port_distance > int'(AccuracyTarget))
        failures.push_back($sformatf("read DQS tracking write %0d steps from the true center, %s",
                                     worst_port_distance, worst_port_where));
      if (guards_started == 0) failures.push_back("no window with a read DQS commit seen");
      if (failures.size() != 0) begin
        foreach (failures[i]) $display("  %s", failures[i]);
        tb_fail($sformatf("%0d checks failed, first: %s", failures.size(), failures[0]));
      end
    endtask

    // R2: counts driven inside the windows of a read deskew retrain move nothing
    task test_track_window_pd();
      int unsigned victim;
      int codes_before[MaxRanks][MaxNibbles];
      int unsigned rises;
      longint start;
      monitor.cycle_budget = BringUpCycles + 400000;
      begin_victim_run(90, 90, victim);
      track_bring_up(MaxSubch'(1 << victim));
      sweep_read_dq();
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);

      // the most sensitive loop: any window count that leaks in moves read DQS
      set_loop(victim, 255, 255, 0, 15, TrackIntervalMin);
      step_limit = 15;
      plants[victim].pd_force = PD_BALANCED;
      plants[victim].pd_in_window = 1'b1;
      plants[victim].pd_window_force = urange(0, 1) ? PD_LATE : PD_EARLY;
      tracking_on(MaxSubch'(1 << victim), 1'b0);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) codes_before[r][n] = read_dqs(victim, r, n);

      rises = mstr_rise_count[victim];
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 2, 400000);
      ticks(4 * TrackIntervalMin + 2000);
      $display("retrain in %0d windows, %0d window cycles with %s counts, %0d read DQS tracking writes",
               mstr_rise_count[victim] - rises, window_pd_cycles,
               plants[victim].pd_window_force.name(), rd_dqs_landed[victim]);
      if (mstr_rise_count[victim] - rises < 3)
        tb_fail("retrain ran in fewer than three windows");
      if (window_pd_cycles < 1000) tb_fail("too few window cycles with counts");
      if (rd_dqs_landed[victim] != 0)
        tb_fail($sformatf("%0d read DQS tracking writes from counts taken inside windows",
                          rd_dqs_landed[victim]));
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          if (read_dqs(victim, r, n) != codes_before[r][n])
            tb_fail($sformatf("rank %0d nibble %0d read DQS moved from %0d to %0d", r, n,
                              codes_before[r][n], read_dqs(victim, r, n)));

      // the same counts outside the windows do move it
      plants[victim].pd_force = plants[victim].pd_window_force;
      start = loop_cycle;
      while (rd_dqs_landed[victim] == 0) begin
        tick();
        if (loop_cycle - start > 20000) tb_fail("live counts outside the windows moved nothing");
      end
      $display("control: first read DQS tracking write %0d cycles after the live counts began",
               loop_cycle - start);
      plants[victim].pd_force = PD_BALANCED;
      ticks(2000);
    endtask

    // A move pending while a read DQS retrain commits is dropped, so the retrain result wins
    task test_track_retrain_wins();
      int unsigned victim;
      logic [31:0] data;
      int committed_code[MaxRanks][MaxNibbles];
      int unsigned withdrawn_before;
      int unsigned stale;
      longint start;
      monitor.cycle_budget = BringUpCycles + 500000;
      begin_victim_run(90, 90, victim);
      track_bring_up(MaxSubch'(1 << victim));
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);

      // late counts with windows refused leave a +1 move pending on every nibble
      set_loop(victim, 255, 0, 0, 1, TrackIntervalMin);
      step_limit = 1;
      upd_mc[victim].mode = MC_STICK_LOW;
      upd_mc[victim].clear_counts();
      tracking_on(MaxSubch'(1 << victim), 1'b0);
      plants[victim].pd_force = PD_LATE;
      start = loop_cycle;
      while (upd_mc[victim].withdrawn == 0) begin
        tick();
        if (loop_cycle - start > 20000) tb_fail("no PHY-update request for the pending moves");
      end
      withdrawn_before = upd_mc[victim].withdrawn;

      // the retrain; the counts turn early from its first window on
      flipped = 1'b0;
      flip_at_window = 1'b1;
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 2, 400000);
      flip_at_window = 1'b0;
      if (!flipped) tb_fail("no window of the retrain seen");
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int truth;
          apb.read(shadow_addr(victim, r, n, 8), data);
          committed_code[r][n] = data[7:0];
          truth = truth_of(victim, n);
          if (read_dqs(victim, r, n) != int'(data[7:0]))
            tb_fail($sformatf("rank %0d nibble %0d: PHY read DQS %0d, shadow %0d after the retrain",
                              r, n, read_dqs(victim, r, n), data[7:0]));
          if (circ_dist(int'(data[7:0]), truth, num_codes) > 1)
            tb_fail($sformatf("rank %0d nibble %0d: retrain committed %0d, true center %0d", r, n,
                              data[7:0], truth));
        end

      // fresh early counts give -1 moves, which land once windows are granted again
      ticks(4 * TrackIntervalMin + 200);
      record_first_move = 1'b1;
      upd_mc[victim].mode = MC_GOOD;
      start = loop_cycle;
      while (rd_dqs_landed[victim] < num_ranks * num_nibbles) begin
        tick();
        if (loop_cycle - start > 20000) tb_fail("moves after the retrain did not land");
      end
      plants[victim].pd_force = PD_BALANCED;
      record_first_move = 1'b0;
      stale = 0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          if (first_move[victim][r][n] != -1) begin
            stale++;
            $display("  rank %0d nibble %0d: first move after the retrain %0d from %0d", r, n,
                     first_move[victim][r][n], committed_code[r][n]);
          end
      $display("%0d update requests refused before the retrain, %0d during and after it, %0d first moves not from the fresh counts",
               withdrawn_before, upd_mc[victim].withdrawn - withdrawn_before, stale);
      if (stale != 0)
        tb_fail($sformatf("%0d nibble moves computed before the retrain landed after its commit",
                          stale));
      ticks(1000);
    endtask

    // Windows refused for a long stretch: moves held, no windup, one step per window after
    task test_track_refused();
      int unsigned victim;
      logic [MaxSubch-1:0] page;
      int lag_at_regrant;
      int worst_after;
      int unsigned catch_windows;
      int unsigned windows_before;
      int unsigned writes_refused;
      longint regrant;
      longint caught_up;
      int unsigned refused_cycles;
      refused_cycles = RefusedCycles;
      void'($value$plusargs("refused_cycles=%d", refused_cycles));
      monitor.cycle_budget = BringUpCycles + refused_cycles + 300000;
      begin_victim_run(90, 90, victim);
      page = MaxSubch'(1 << victim);
      track_bring_up(page);

      // the ramp of the accuracy target, every nibble the same way, default loop registers
      plants[victim].drift_period = RampPeriod;
      plants[victim].drift_origin = plants[victim].cycle;
      plants[victim].pd_gain = RampDetectorGain;
      for (int n = 0; n < num_nibbles; n++) begin
        plants[victim].drift_sign[n] = 1;
        plants[victim].drift_offset[n] = plants[victim].rng.range(0, RampPeriod - 1);
      end
      loop_open("track_refused");
      tracking_on(page, 1'b1);
      step_limit = loop_step[victim];
      ticks(40000);

      upd_mc[victim].mode = MC_STICK_LOW;
      ticks(64);
      writes_refused = rd_dqs_landed[victim];
      ticks(refused_cycles);
      lag_at_regrant = 0;
      for (int n = 0; n < num_nibbles; n++)
        if (circ_diff(truth_of(victim, n), read_dqs(victim, 0, n), num_codes) > lag_at_regrant)
          lag_at_regrant = circ_diff(truth_of(victim, n), read_dqs(victim, 0, n), num_codes);
      if (rd_dqs_landed[victim] != writes_refused)
        tb_fail($sformatf("%0d tracking writes while every window was refused",
                          rd_dqs_landed[victim] - writes_refused));
      if (lag_at_regrant < 5) tb_fail($sformatf("lag of %0d steps only", lag_at_regrant));

      // granted again: one step per window until caught up, then within the target
      upd_mc[victim].mode = MC_GOOD;
      regrant = loop_cycle;
      windows_before = monitor.upd_windows[victim];
      caught_up = -1;
      worst_after = 0;
      while (loop_cycle - regrant < 120000) begin
        int lag;
        int lag_nibble;
        tick();
        lag = 0;
        for (int n = 0; n < num_nibbles; n++) begin
          int error;
          error = circ_diff(truth_of(victim, n), read_dqs(victim, 0, n), num_codes);
          if (error < 0) error = -error;
          if (error > lag) begin
            lag = error;
            lag_nibble = n;
          end
        end
        if (caught_up < 0 && lag <= 1) begin
          caught_up = loop_cycle;
          catch_windows = monitor.upd_windows[victim] - windows_before;
        end
        if (caught_up >= 0 && lag > worst_after) begin
          worst_after = lag;
          worst_where = $sformatf("cycle %0d (%0d after the regrant), nibble %0d read DQS %0d, true phase %0d",
                                  monitor.cycle, loop_cycle - regrant, lag_nibble,
                                  read_dqs(victim, 0, lag_nibble),
                                  (truth_of(victim, lag_nibble) % int'(num_codes) +
                                   int'(num_codes)) % int'(num_codes));
        end
      end
      plants[victim].pd_force = PD_BALANCED;
      ticks(4000);
      loop_close_and_check();
      $display("refused: lag_steps=%0d catch_up_windows=%0d catch_up_cycles=%0d worst_after_steps=%0d",
               lag_at_regrant, catch_windows, caught_up - regrant, worst_after);
      if (caught_up < 0) tb_fail("never caught up after the windows came back");
      if (catch_windows < lag_at_regrant - 1)
        tb_fail($sformatf("caught up %0d steps in %0d windows, more than one step per window",
                          lag_at_regrant, catch_windows));
      if (worst_after > int'(AccuracyTarget))
        tb_fail($sformatf("%0d steps off after catching up: windup, at %s", worst_after,
                          worst_where));
    endtask

    // A fence stops tracking, and recovery with its cleanup starts it fresh
    // Neither PHY-update requests nor tracking writes of a fenced subchannel for 4,000 cycles
    task check_still_fenced(int unsigned victim);
      int unsigned landed;
      int unsigned windows;
      landed = rd_dqs_landed[victim];
      windows = monitor.upd_windows[victim];
      ticks(4000);
      if (monitor.upd_windows[victim] != windows)
        tb_fail($sformatf("%0d PHY-update requests while fenced", monitor.upd_windows[victim] - windows));
      if (rd_dqs_landed[victim] != landed)
        tb_fail($sformatf("%0d tracking writes while fenced", rd_dqs_landed[victim] - landed));
    endtask

    // A PHY-update acknowledge falling inside its window fences the subchannel at once.
    // Nothing of it moves until recovery, the others keep their pages clean, and tracking
    // moves again after the recovery.
    task test_track_upd_drop();
      int unsigned victim;
      logic [MaxSubch-1:0] page;
      int unsigned landed;
      longint start;
      monitor.cycle_budget = BringUpCycles + 300000;
      begin_victim_run(90, 90, victim);
      page = MaxSubch'(1 << victim);
      track_bring_up(page);
      apb.write(page_addr(victim, PageRecoverTime), 32'd64);
      // an interval below the minimum, which the loop model raises to it
      set_loop(victim, 255, 255, 0, 15, TrackIntervalMin / 2);
      step_limit = 15;
      plants[victim].pd_force = PD_LATE;
      loop_open("track_upd_drop");
      tracking_on(page, 1'b1);

      // the acknowledge falls a few cycles into a PHY-update window
      start = loop_cycle;
      while (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim])) begin
        tick();
        if (loop_cycle - start > 100000) tb_fail("no PHY-update window");
      end
      ticks(urange(0, 2));
      if (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim]))
        tb_fail("PHY-update window closed before the acknowledge could be dropped");
      fences.predict(victim, ERR_UPD_ACK_DROP, REF_UPD_ACK_DROP, 0);
      upd_mc[victim].drop_now = 1'b1;
      while (!vif.fenced[victim]) begin
        tick();
        if (loop_cycle - start > 200000) tb_fail("no fence after the update acknowledge fell");
      end
      $fdisplay(loop_fd, "F %0d %0d", loop_cycle, victim);
      loop_on[victim] = 1'b0;
      check_fence(victim, ERR_UPD_ACK_DROP);
      check_still_fenced(victim);
      for (int s = 0; s < num_subch; s++) if (s != victim) check_untouched(s, 0);

      // recovery, then tracking moves again
      apb.write(page_addr(victim, PageCtrl), 32'h103);
      start = loop_cycle;
      while (vif.fenced[victim] || vif.phymstr_req[victim] || vif.phymstr_ack[victim]) begin
        tick();
        if (loop_cycle - start > 60000) tb_fail("fence not cleared after the recovery");
      end
      loop_counted[victim] = 0;
      for (int n = 0; n < num_nibbles; n++) loop_sums[victim][n] = 0;
      quiet_until[victim] = loop_cycle + LoopGuard;
      loop_on[victim] = 1'b1;
      landed = rd_dqs_landed[victim];
      plants[victim].pd_force = PD_EARLY;
      ticks(3000 + 2 * TrackIntervalMin);
      if (rd_dqs_landed[victim] == landed) tb_fail("no tracking after the recovery");
      plants[victim].pd_force = PD_BALANCED;
      ticks(3 * TrackIntervalMin + 1000);
      loop_close_and_check();
    endtask

    task test_track_fence();
      int unsigned victim;
      logic [MaxSubch-1:0] page;
      logic [31:0] data;
      int unsigned landed;
      int unsigned windows;
      int unsigned rises;
      longint start;
      longint fence_at;
      monitor.cycle_budget = BringUpCycles + 400000;
      begin_victim_run(90, 90, victim);
      page = MaxSubch'(1 << victim);
      track_bring_up(page);
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);
      apb.write(page_addr(victim, PageRecoverTime), 32'd64);

      // late counts build the integrator up
      set_loop(victim, 255, 255, 0, 15, TrackIntervalMin);
      step_limit = 15;
      plants[victim].pd_force = PD_LATE;
      loop_open("track_fence");
      tracking_on(page, 1'b1);
      ticks(6000);
      if (rd_dqs_landed[victim] == 0) tb_fail("no tracking moves before the fence");

      // a read deskew retrain loses its window in its second slice
      sweep_read_dq();
      rises = mstr_rise_count[victim];
      submit(victim, MaxRanks'(1));
      start = loop_cycle;
      while (mstr_rise_count[victim] < rises + 2 || !vif.phymstr_ack[victim]) begin
        tick();
        if (loop_cycle - start > 100000) tb_fail("no second window of the retrain");
      end
      ticks(urange(100, 300));
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      mstr_mc[victim].drop_now = 1'b1;
      while (!vif.fenced[victim]) begin
        tick();
        if (loop_cycle - start > 200000) tb_fail("no fence after the acknowledge fell");
      end
      fence_at = loop_cycle;
      $fdisplay(loop_fd, "F %0d %0d", loop_cycle, victim);
      loop_on[victim] = 1'b0;
      check_fence(victim, ERR_MSTR_ACK_DROP);

      // fenced: nothing moves, whatever the counts say
      check_still_fenced(victim);

      // recovery: balanced counts now, so a kept integrator would still move read DQS
      plants[victim].pd_force = PD_BALANCED;
      rises = mstr_rise_count[victim];
      apb.write(page_addr(victim, PageCtrl), 32'h103);
      start = loop_cycle;
      while (vif.fenced[victim] || mstr_rise_count[victim] == rises || vif.phymstr_req[victim] ||
             vif.phymstr_ack[victim]) begin
        tick();
        if (loop_cycle - start > 60000) tb_fail("no cleanup window after the recovery");
      end
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced])
        tb_fail($sformatf("status 0x%08h after the cleanup window", data));
      loop_counted[victim] = 0;
      for (int n = 0; n < num_nibbles; n++) loop_sums[victim][n] = 0;
      quiet_until[victim] = loop_cycle + LoopGuard;
      loop_on[victim] = 1'b1;
      landed = rd_dqs_landed[victim];
      ticks(12 * TrackIntervalMin);
      $display("fence at cycle %0d, cleanup done %0d cycles later, %0d read DQS writes over %0d quiet cycles after it",
               fence_at, loop_cycle - fence_at, rd_dqs_landed[victim] - landed,
               12 * TrackIntervalMin);
      if (rd_dqs_landed[victim] != landed)
        tb_fail($sformatf("%0d read DQS writes after recovery with balanced counts: state kept across the fence",
                          rd_dqs_landed[victim] - landed));

      // and tracking works again
      plants[victim].pd_force = PD_EARLY;
      ticks(3000);
      if (rd_dqs_landed[victim] == landed) tb_fail("no tracking after the recovery");
      plants[victim].pd_force = PD_BALANCED;
      ticks(3 * TrackIntervalMin + 1000);
      loop_close_and_check();
    endtask


    // Reset held for some more cycles, then released
    task release_after(int unsigned cycles);
      ticks(cycles);
      vif.rst_n <= 1'b1;
      for (int s = 0; s < MaxSubch; s++) jobs_expected[s] = 0;
    endtask

    // APB transfer driven pin by pin, so that a reset can cut it: with its setup phase
    // inside the reset (cut_cycles negative) or that many cycles into the access phase.
    // A reset_len of zero cuts nothing. The access is held until pready, and the cycles
    // from the release are counted.
    task raw_access(bit write, logic [15:0] addr, logic [31:0] wdata, int cut_cycles,
                    int unsigned reset_len, output logic [31:0] rdata, output bit error,
                    output int unsigned after_release);
      int unsigned waited;
      bit cut;

      // The block takes a reset at the second edge after rst_n falls, so rst_n falls two
      // cycles ahead of the cycle in which the access is to meet the reset
      cut = reset_len != 0;
      if (cut && cut_cycles <= 0) begin
        reset_cycles_seen = 0;
        vif.rst_n <= 1'b0;
        ticks(cut_cycles < 0 ? 2 : 1);
      end
      apb.vif.psel <= 1'b1;
      apb.vif.penable <= 1'b0;
      apb.vif.pwrite <= write;
      apb.vif.paddr <= addr;
      apb.vif.pwdata <= wdata;
      apb.vif.pstrb <= write ? 4'hF : 4'h0;
      if (cut && cut_cycles < 0) release_after(reset_len);
      if (cut && cut_cycles == 1) begin
        reset_cycles_seen = 0;
        vif.rst_n <= 1'b0;
      end
      tick();
      apb.vif.penable <= 1'b1;
      if (apb.vif.pready)
        tb_fail($sformatf("APB access to 0x%04h ready in its first access cycle", addr));
      if (cut && cut_cycles >= 2) begin
        ticks(cut_cycles - 2);
        if (apb.vif.pready) tb_fail("access completed before the reset could cut it");
        reset_cycles_seen = 0;
        vif.rst_n <= 1'b0;
      end
      if (cut && cut_cycles >= 0) release_after(reset_len);
      after_release = 0;
      waited = 0;
      while (!apb.vif.pready) begin
        tick();
        after_release++;
        if (++waited > 20000) tb_fail($sformatf("APB access to 0x%04h never completed", addr));
      end
      if (cut && after_release == 0) tb_fail("access completed before the reset could cut it");
      rdata = apb.vif.prdata;
      error = apb.vif.pslverr;
      tick();
      apb.vif.psel <= 1'b0;
      apb.vif.penable <= 1'b0;
      apb.vif.pwrite <= 1'b0;
    endtask

    // Longest initialization sweep, and the cycles an access may take past the release.
    // The release takes two edges, the sweep starts in the first cycle after reset and
    // init_done follows its end within three cycles. We allow the stretched access four
    // more cycles to see init_done and complete.
    function int unsigned init_bound();
      int unsigned words;
      words = num_subch * num_ranks * num_nibbles;
      if (words < 256) words = 256;
      return 3 + words + 3 + 4;
    endfunction

    // What firmware sees after a reset: reset values, dirty pages, cleared tables and shadow
    task check_after_reset(string when);
      apb.check(GlbCtrl, 32'h1, 32'h0, {"global CTRL ", when});
      for (int s = 0; s < num_subch; s++) begin
        apb.check(page_addr(s, PageStatus), 32'h0000_3F7F, 32'h10,
                  $sformatf("subch %0d STATUS %s", s, when));
        apb.check(page_addr(s, PageCtrl), 32'h3, 32'h0, $sformatf("subch %0d CTRL %s", s, when));
        apb.check(page_addr(s, PageWeight), 32'hFF, 32'd4, $sformatf("subch %0d WEIGHT %s", s, when));
        apb.check(page_addr(s, PageError), 32'h3_FFFF, 32'h0, $sformatf("subch %0d ERROR %s", s, when));
        apb.check(page_addr(s, PageErrorInfo), 32'h3_F7FF, 32'h0,
                  $sformatf("subch %0d ERROR_INFO %s", s, when));
        apb.check(page_addr(s, PageIrqStatus), 32'hF, 32'h0,
                  $sformatf("subch %0d IRQ_STATUS %s", s, when));
        apb.check(page_addr(s, PageFenceCount), 32'hFFFF, 32'h0,
                  $sformatf("subch %0d FENCE_COUNT %s", s, when));
        apb.check(page_addr(s, PageUpdateCount), 32'hFFFF, 32'h0,
                  $sformatf("subch %0d UPDATE_COUNT %s", s, when));
        apb.check(page_addr(s, PageJobCount), 32'hFFFF, 32'h0,
                  $sformatf("subch %0d JOB_COUNT %s", s, when));
      end
      for (int i = 0; i < 32; i++)
        apb.check(mr_addr(i), 32'hFFFF, 32'h0, $sformatf("MR table entry %0d %s", i, when));
      for (int e = 0; e < 9; e++) begin
        apb.check(step_addr(KIND_RD_CENTER, e), 32'hFFFF_FFFF, 32'h0,
                  $sformatf("step entry %0d low %s", e, when));
        apb.check(step_addr(KIND_RD_CENTER, e) + 16'd4, 32'hFFFF_FFFF, 32'h0,
                  $sformatf("step entry %0d high %s", e, when));
      end
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          foreach (ResetSlots[i])
            apb.check(shadow_addr(focus, r, n, ResetSlots[i]), 32'h1FF, 32'h0,
                      $sformatf("shadow rank %0d nibble %0d slot %0d %s", r, n, ResetSlots[i],
                                when));
    endtask

    // Firmware programs the tables and pages again and enables the engine. The first window
    // of every enabled page runs only exit entries
    task restart_after_reset(logic [MaxSubch-1:0] pages, dly_field_e field, bit tracking);
      program_tables(field);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageCtrl), !pages[s] ? 32'h0 : tracking ? 32'h3 : 32'h1);
      end
      enable_engine();
      wait_first_windows(pages, 60000);
      for (int s = 0; s < num_subch; s++)
        if (pages[s] && cleanup_issue(s) != "") tb_fail(cleanup_issue(s));
    endtask

    // Tracking moves nothing before a commit since reset, then tracks after one
    task tracking_after_reset(int unsigned subch);
      int unsigned windows;
      longint start;
      for (int s = 0; s < num_subch; s++) plants[s].pd_force = PD_LATE;
      windows = monitor.upd_windows[subch];
      ticks(8 * TrackIntervalMin + 4000);
      if (rd_dqs_landed[subch] != 0 || monitor.upd_windows[subch] != windows)
        tb_fail($sformatf("subch %0d: %0d tracking writes and %0d update requests before any commit since reset",
                          subch, rd_dqs_landed[subch], monitor.upd_windows[subch] - windows));
      tlm.job_begin(subch);
      submit(subch, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << subch), 1, 200000);
      start = loop_cycle;
      while (rd_dqs_landed[subch] == 0) begin
        tick();
        if (loop_cycle - start > 40000) tb_fail("no tracking after the first commit since reset");
      end
      for (int s = 0; s < num_subch; s++) plants[s].pd_force = PD_BALANCED;
      $display("subch %0d: first tracking write %0d cycles after its first job since reset",
               subch, loop_cycle - start);
    endtask

    // Reset alone, with an APB setup phase inside it and one in the first cycle after it
    task test_reset_alone();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      bit error;
      int unsigned after;
      int unsigned victim;
      monitor.cycle_budget = BringUpCycles + 400000;
      begin_victim_run(90, 90, victim);
      pages = MaxSubch'((1 << num_subch) - 1);
      track_bring_up(pages);
      for (int s = 0; s < num_subch; s++) plants[s].pd_force = PD_BALANCED;
      tracking_on(pages, 1'b0);
      ticks(2000);

      // first cycle after reset
      pulse_reset(urange(4, 12));
      ticks(2);
      raw_access(1'b0, GlbId, 32'h0, 0, 0, data, error, after);
      if (reset_cycles_seen < 4) tb_fail($sformatf("reset seen for %0d cycles", reset_cycles_seen));
      $display("reset alone: %0d reset cycles, ID read set up in the first cycle after reset completed %0d cycles later (bound %0d)",
               reset_cycles_seen, after + 2, init_bound());
      if (error || data != 32'h434F_4331)
        tb_fail($sformatf("ID 0x%08h, pslverr %0d, in the first cycle after reset", data, error));
      if (after + 2 > init_bound())
        tb_fail($sformatf("first access after reset took %0d cycles, bound %0d", after + 2,
                          init_bound()));
      apb.check(GlbStatus, 32'h1, 32'h1, "init_done after the first access");

      // setup phase inside the reset
      raw_access(1'b0, page_addr(victim, PageStatus), 32'h0, -1, urange(4, 12), data, error, after);
      $display("reset alone: STATUS read set up inside the reset completed %0d cycles after the release",
               after);
      if (error || data[13:0] != 14'h10)
        tb_fail($sformatf("STATUS 0x%08h, pslverr %0d, set up inside the reset", data, error));
      if (after > init_bound())
        tb_fail($sformatf("access set up in reset took %0d cycles after it, bound %0d", after,
                          init_bound()));
      // a second reset in the middle of the initialization sweep
      pulse_reset(urange(4, 12));
      ticks(urange(50, 200));
      pulse_reset(urange(4, 12));
      raw_access(1'b0, GlbStatus, 32'h0, 0, 0, data, error, after);
      $display("reset alone: a reset inside the initialization sweep, the next access completed %0d cycles after its release",
               after);
      if (error || !data[0]) tb_fail($sformatf("STATUS 0x%08h pslverr %0d after a reset inside the sweep",
                                               data, error));
      if (after > init_bound())
        tb_fail($sformatf("access after a reset inside the sweep took %0d cycles, bound %0d", after,
                          init_bound()));
      check_after_reset("after a reset alone");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after a reset alone", vif.fenced));
      restart_after_reset(pages, DLY_RD_DQS, 1'b1);
      tracking_after_reset(victim);
    endtask

    // R9 on reset: a reset mid-slice leaves scratch codes in the PHY, the first window
    // runs only exit entries, and the retrain leaves the PHY on committed codes
    task test_reset_mid_slice();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int scratch_code[MaxBits];
      int unsigned scratch;
      int unsigned victim;
      int unsigned rises;
      longint start;
      monitor.cycle_budget = BringUpCycles + 500000;
      begin_victim_run(90, 90, victim);
      pages = MaxSubch'(1 << victim);
      track_bring_up(pages);
      sweep_read_dq();
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);
      rises = mstr_rise_count[victim];
      submit(victim, MaxRanks'(1));
      start = loop_cycle;
      while (mstr_rise_count[victim] < rises + 2 || !vif.phymstr_ack[victim] ||
             !(vif.dly_valid && vif.dly_write.subch == victim)) begin
        tick();
        if (loop_cycle - start > 100000) tb_fail("no delay write in a second window");
      end
      ticks(urange(20, 200));
      if (!vif.phymstr_ack[victim]) tb_fail("window closed before the reset");

      // held past the release timeout, so the controller drops its acknowledge in time
      pulse_reset(210);
      for (int d = 0; d < num_bits; d++)
        scratch_code[d] = plants[victim].phy_code(0, d / BitsPerNibble, d % BitsPerNibble,
                                                  DLY_RD_DQ);
      ticks(3);
      if (vif.phymstr_ack[victim]) tb_fail("acknowledge still high after a long reset");
      scratch = 0;
      for (int d = 0; d < num_bits; d++) if (scratch_code[d] != 0) scratch++;
      $display("reset mid-slice: %0d read DQ codes of rank 0 hold scratch values, training mode %0d",
               scratch, plants[victim].in_training(0));
      check_after_reset("after a reset mid-slice");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after a reset mid-slice", vif.fenced));

      restart_after_reset(pages, DLY_RD_DQ, 1'b0);
      $display("first window after reset: %0d commands, %0d delay writes",
               monitor.first_window_cmds[victim].size(), monitor.first_window_writes[victim]);
      if (plants[victim].in_training(0)) tb_fail("rank 0 still in read training mode");
      for (int b = 0; b < 32; b++)
        if (plants[victim].bank_open[0][b]) tb_fail($sformatf("bank %0d of rank 0 open", b));

      // the retrain firmware runs before traffic leaves every code committed
      tlm.job_begin(victim);
      submit(victim, MaxRanks'(1));
      wait_jobs(pages, 1, 200000);
      check_commits(victim, 0, '0);
      report_misses("read centering after a reset mid-slice");
      $display("every read DQ code of rank 0 in the PHY equals its committed shadow code");
    endtask

    // Reset in the middle of a tracking batch
    task test_reset_mid_batch();
      logic [MaxSubch-1:0] pages;
      int unsigned victim;
      int unsigned landed;
      longint start;
      monitor.cycle_budget = BringUpCycles + 400000;
      begin_victim_run(90, 60, victim);
      pages = MaxSubch'(1 << victim);
      track_bring_up(pages);
      set_loop(victim, 255, 0, 0, 1, TrackIntervalMin);
      step_limit = 1;
      tracking_on(pages, 1'b0);
      plants[victim].pd_force = PD_LATE;
      start = loop_cycle;
      while (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim] && rd_dqs_landed[victim] > 0 &&
               vif.dly_valid && vif.dly_write.subch == victim)) begin
        tick();
        if (loop_cycle - start > 20000) tb_fail("no tracking batch");
      end
      landed = rd_dqs_landed[victim];
      pulse_reset(210);
      ticks(3);
      $display("reset mid-batch after %0d tracking writes", landed);
      if (vif.phyupd_ack[victim]) tb_fail("update acknowledge still high after a long reset");
      check_after_reset("after a reset mid-batch");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after a reset mid-batch", vif.fenced));
      rd_dqs_landed[victim] = 0;
      restart_after_reset(pages, DLY_RD_DQS, 1'b1);
      tracking_after_reset(victim);
    endtask

    // An acknowledge still high in the first cycle after reset is unexpected: fenced, and
    // recovered with the recover bit once the controller has dropped it
    // With rising set, the controller leaves the request waiting, the reset withdraws it,
    // and the acknowledge rises late, in the first cycle after reset
    task ack_across_reset(bit update, bit rising);
      logic [31:0] data;
      int unsigned victim;
      longint start;
      longint released;
      string how;
      mc_cfg controller;
      begin_victim_run(90, 90, victim);
      track_bring_up(MaxSubch'(1 << victim));
      controller = update ? upd_mc[victim] : mstr_mc[victim];
      if (rising) begin
        controller.mode = MC_LATE;
        // the request falls when the block takes the reset, two edges into it
        controller.late_delay = AckResetCycles;
        controller.late_hold = 4;
      end
      if (update) begin
        set_loop(victim, 255, 0, 0, 1, TrackIntervalMin);
        step_limit = 1;
        tracking_on(MaxSubch'(1 << victim), 1'b0);
        plants[victim].pd_force = PD_LATE;
      end else begin
        sweep_read_dq();
        submit(victim, MaxRanks'(1));
      end
      start = loop_cycle;
      while (!(rising ? (update ? vif.phyupd_req[victim] : vif.phymstr_req[victim]) :
                        (update ? vif.phyupd_ack[victim] : vif.phymstr_ack[victim]))) begin
        tick();
        if (loop_cycle - start > 40000) tb_fail("no window to cut");
      end
      ticks(4);
      // The release timeout is back at its reset value when the count starts, and no write
      // can raise it before, so the acknowledge falls inside it
      controller.release_min = 28;
      controller.release_max = 28;
      pulse_reset(AckResetCycles);
      if (rising) controller.mode = MC_GOOD;
      released = loop_cycle;

      // the acknowledge is the release of the window the reset cut short: no fence, and
      // no request of the victim while it is high
      ticks(3);
      if (!(update ? vif.phyupd_ack[victim] : vif.phymstr_ack[victim]))
        tb_fail("acknowledge already low in the first cycle after reset");
      while (update ? vif.phyupd_ack[victim] : vif.phymstr_ack[victim]) begin
        if (vif.phymstr_req[victim] || vif.phyupd_req[victim])
          tb_fail("request raised while the acknowledge of the cut window is still high");
        if (vif.fenced[victim]) tb_fail("fenced by an acknowledge held across the reset");
        tick();
        if (loop_cycle - released > 400) tb_fail("acknowledge never released after the reset");
      end
      how = rising ? "rising in the first cycle after reset" : "high across the reset";
      $display("%s acknowledge %s: low %0d cycles after the release, no fence",
               update ? "PHY-update" : "PHY-master", how, loop_cycle - released);
      controller.release_min = 1;
      controller.release_max = 8;
      wait_init_done();

      // the first window after reset runs the cleanup
      program_tables(DLY_RD_DQS);
      apb.write(page_addr(victim, PageCtrl), 32'h1);
      enable_engine();
      wait_first_windows(MaxSubch'(1 << victim), 60000);
      if (cleanup_issue(victim) != "") tb_fail(cleanup_issue(victim));
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced])
        tb_fail($sformatf("status 0x%08h after the cleanup", data));
      for (int s = 0; s < num_subch; s++)
        if (vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
    endtask

    // Resets cutting APB transfers
    task test_reset_mid_apb();
      logic [31:0] data;
      bit error;
      int unsigned after;
      monitor.cycle_budget = 200000;
      choose_addresses();
      set_backpressure(90, 90);
      focus = pick_victim();
      start_run(0);
      apb.write(page_addr(focus, PageWeight), 32'd5);

      // a register write cut in its access phase is applied once, after the reset
      raw_access(1'b1, page_addr(focus, PageWeight), 32'd9, 0, urange(4, 12), data, error, after);
      $display("WEIGHT write cut by a reset completed %0d cycles after the release, pslverr %0d",
               after, error);
      if (error) tb_fail("pslverr on a write held across the reset");
      if (after > init_bound())
        tb_fail($sformatf("held write completed %0d cycles after the release, bound %0d", after,
                          init_bound()));
      apb.check(page_addr(focus, PageWeight), 32'hFF, 32'd9, "WEIGHT after a write held across reset");
      apb.check(page_addr(focus, PageStatus), 32'h3F7F, 32'h10, "STATUS after the reset");

      // a shadow readback cut while it waits returns the state after the reset
      raw_access(1'b0, shadow_addr(focus, 0, 0, 8), 32'h0, 1, urange(4, 12), data, error, after);
      $display("shadow readback cut by a reset completed %0d cycles after the release, data 0x%03h",
               after, data[8:0]);
      if (error || data[8:0] != 9'h0)
        tb_fail($sformatf("shadow readback 0x%03h pslverr %0d after the reset", data[8:0], error));

      // a write set up inside the reset
      raw_access(1'b1, page_addr(focus, PageWeight), 32'd3, -1, urange(4, 12), data, error, after);
      if (error) tb_fail("pslverr on a write set up inside the reset");
      apb.check(page_addr(focus, PageWeight), 32'hFF, 32'd3, "WEIGHT written from inside the reset");

      // a table write cut by the reset
      raw_access(1'b1, mr_addr(3), 32'h0000_1234, 0, urange(4, 12), data, error, after);
      if (error) tb_fail("pslverr on a table write held across the reset");
      apb.check(mr_addr(3), 32'hFFFF, 32'h1234, "MR entry written across the reset");
      check_quiet_pages("after the APB resets");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after the APB resets", vif.fenced));
    endtask


    // A reset asserted between clock edges in mid-traffic, with a slice offering commands
    // and delay writes, a PHY-update request of another subchannel up and a shadow
    // readback in its access phase. Every output of the block changes only at a rising
    // edge of clk, while the block enters reset, in it and when it leaves.
    task test_reset_between_edges();
      logic [MaxSubch-1:0] pages;
      int unsigned victim;
      int unsigned tracker;
      int unsigned offset;
      int unsigned tries;
      int unsigned waited;
      longint start;
      bit busy_ports;
      monitor.cycle_budget = BringUpCycles + 600000;
      begin_victim_run(60, 60, victim);
      tracker = (victim + 1) % num_subch;
      pages = MaxSubch'(1 << victim) | MaxSubch'(1 << tracker);
      track_bring_up(pages);
      sweep_read_dq();
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);

      // the tracker's controller leaves its update requests waiting
      if (tracker != victim) begin
        set_loop(tracker, 255, 0, 0, 1, TrackIntervalMin);
        step_limit = 1;
        tracking_on(MaxSubch'(1 << tracker), 1'b0);
        plants[tracker].pd_force = PD_LATE;
        upd_mc[tracker].mode = MC_DELAY;
        upd_mc[tracker].delay_cycles = 100000;
      end
      submit(victim, MaxRanks'(1));

      // Traffic on every port, then a shadow readback set up and in its access phase.
      // A try whose traffic has ended by then finishes the readback and waits again.
      edge_faults = 0;
      edge_changes = 0;
      edge_fault_text = "";
      edge_watch_on = 1'b1;
      start = loop_cycle;
      tries = 0;
      forever begin
        tick();
        if (loop_cycle - start > 200000) tb_fail("no cycle with traffic on every port");
        if (!(vif.phymstr_ack[victim] && (vif.cmd_valid || vif.dly_valid) &&
              (tracker == victim || vif.phyupd_req[tracker])))
          continue;
        tries++;
        apb.vif.psel <= 1'b1;
        apb.vif.penable <= 1'b0;
        apb.vif.pwrite <= 1'b0;
        apb.vif.paddr <= shadow_addr(tracker, 0, 0, 8);
        apb.vif.pstrb <= 4'h0;
        tick();
        apb.vif.penable <= 1'b1;
        tick();
        busy_ports = vif.phymstr_ack[victim] && (vif.cmd_valid || vif.dly_valid) &&
                     (tracker == victim || vif.phyupd_req[tracker]) && !apb.vif.pready;
        if (busy_ports) break;
        while (!apb.vif.pready) tick();
        tick();
        apb.idle();
      end

      // Asserted and released between two edges, while clk is high at odd seeds and
      // low at even ones. A tick ends two units after the edge and clk falls at five.
      offset = (test_seed % 2 == 1) ? urange(1, 2) : urange(4, 7);
      #(offset);
      $display("reset between edges: asserted %0d after a rising edge, try %0d, valids %b %b, update request %b",
               offset + 2, tries, vif.cmd_valid, vif.dly_valid, vif.phyupd_req[tracker]);
      reset_cycles_seen = 0;
      vif.rst_n <= 1'b0;
      ticks(210);
      #((test_seed % 2 == 1) ? urange(4, 7) : urange(1, 2));
      vif.rst_n <= 1'b1;
      for (int s = 0; s < MaxSubch; s++) jobs_expected[s] = 0;
      waited = 0;
      while (!apb.vif.pready) begin
        tick();
        if (++waited > init_bound() + 8) tb_fail("readback held across the reset never completed");
      end
      tick();
      apb.idle();
      ticks(2000);
      edge_watch_on = 1'b0;
      $display("reset between edges: %0d output changes watched, %0d between edges", edge_changes,
               edge_faults);
      if (edge_faults != 0) tb_fail(edge_fault_text);
      if (edge_changes == 0) tb_fail("no output change watched");
      check_after_reset("after a reset between edges");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after a reset between edges", vif.fenced));
    endtask

    // R3: a fixed write drift of DriftSteps converges in as many updates and stays. A write
    // retrain that reads a fresh baseline leaves later drift jobs nothing to move. The plant
    // has no write eye yet, so every write DQS code passes and the write-centering sweep
    // commits the whole-circle center, code 0, which is all this test needs of it.
    task program_write_tables();
      int unsigned entry;
      tables_begin();
      program_drift_table();
      entry = 0;
      write_step(KIND_WR_CENTER, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                   setup.trcd));
      write_step(KIND_WR_CENTER, entry++, step_sweep(DLY_WR_DQS, 1'b0, 1'b1, setup.hyst,
                                                     setup.threshold, setup.bursts,
                                                     setup.burst_gap, setup.settle,
                                                     setup.pattern));
      write_step(KIND_WR_CENTER, entry++, step_epilogue());
      write_step(KIND_WR_CENTER, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_WR_CENTER, entry++, step_mrr(osc_low_index, MRR_TO_OSC_LOW, setup.tmrd));
      write_step(KIND_WR_CENTER, entry++, step_mrr(osc_high_index, MRR_TO_OSC_HIGH, setup.tmrd));
      write_step(KIND_WR_CENTER, entry++, step_end());
      tables_end();
    endtask

    task set_osc_count(int unsigned subch, int unsigned count);
      for (int r = 0; r < num_ranks; r++) begin
        plants[subch].mr[r][osc_low_addr] = count[7:0];
        plants[subch].mr[r][osc_high_addr] = count[15:8];
      end
    endtask

    task run_kind_job(int unsigned subch, train_kind_e kind, int unsigned done);
      apb.write(page_addr(subch, PageJobInitial),
                {20'h0, 4'((1 << num_ranks) - 1), 1'b0, 7'(1 << kind)});
      wait_jobs(MaxSubch'(1 << subch), done, 300000);
    endtask

    // Write DQS moves per rank and nibble since the last call, each one checked
    function string take_wr_moves(int unsigned subch, int expected, output int unsigned total);
      string issue;
      issue = "";
      total = 0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int count;
          count = wr_moves[subch][r][n].size();
          total += count;
          if (issue == "" && expected == 0 && count != 0)
            issue = $sformatf("rank %0d nibble %0d: %0d write DQS moves, expected none", r, n, count);
          if (issue == "" && expected != 0 && (count != 1 || wr_moves[subch][r][n][0] != expected))
            issue = $sformatf("rank %0d nibble %0d: %0d write DQS moves (first %0d), expected one of %0d",
                              r, n, count, count != 0 ? wr_moves[subch][r][n][0] : 0, expected);
          wr_moves[subch][r][n].delete();
        end
      return issue;
    endfunction

    task test_track_write_drift();
      int unsigned victim;
      int unsigned baseline;
      int unsigned jobs;
      int unsigned total;
      int sign;
      string issue;
      logic [31:0] data;
      monitor.cycle_budget = BringUpCycles + 900000;
      begin_victim_run(90, 90, victim);
      track_bring_up(MaxSubch'(1 << victim));
      program_write_tables();
      apb.write(page_addr(victim, PageSliceMax), 32'd2048);
      plants[victim].pd_force = PD_BALANCED;
      set_loop(victim, 16, 0, 0, 1, 1024);
      step_limit = 1;
      sign = urange(0, 1) ? 1 : -1;
      baseline = urange(1000, 60000);
      set_osc_count(victim, baseline);

      // write centering commits write DQS and reads the baseline
      jobs = 1;
      run_kind_job(victim, KIND_WR_CENTER, ++jobs);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          apb.read(shadow_addr(victim, r, n, 11), data);
          if (!data[8]) tb_fail($sformatf("rank %0d nibble %0d write DQS not committed", r, n));
        end
      tracking_on(MaxSubch'(1 << victim), 1'b0);
      set_osc_count(victim, baseline + sign * int'(DriftSteps));
      $display("write drift: baseline %0d, count %0d, gain 1.0, step limit 1", baseline,
               baseline + sign * int'(DriftSteps));
      void'(take_wr_moves(victim, 0, total));

      // one step per drift job until the correction is complete, then nothing
      for (int k = 0; k < DriftSteps + 2; k++) begin
        run_kind_job(victim, KIND_WR_DRIFT, ++jobs);
        ticks(3000);
        issue = take_wr_moves(victim, (k < DriftSteps) ? sign : 0, total);
        $display("drift job %0d: %0d write DQS moves", k + 1, total);
        if (issue != "") tb_fail($sformatf("drift job %0d: %s", k + 1, issue));
      end

      // a write retrain, then drift jobs at the same count move nothing
      run_kind_job(victim, KIND_WR_CENTER, ++jobs);
      void'(take_wr_moves(victim, 0, total));
      for (int k = 0; k < 2; k++) begin
        run_kind_job(victim, KIND_WR_DRIFT, ++jobs);
        ticks(3000);
        issue = take_wr_moves(victim, 0, total);
        $display("drift job %0d after the write retrain: %0d write DQS moves", k + 1, total);
        if (issue != "") tb_fail($sformatf("drift job %0d after the write retrain: %s", k + 1, issue));
      end
      if (rd_dqs_landed[victim] != 0)
        tb_fail($sformatf("%0d read DQS moves with balanced counts", rd_dqs_landed[victim]));
    endtask


    // Tracking moves land between the slices of a read DQS retrain under a fast ramp, and
    // the commit is the center measured in the tracked frame. We allow it two steps from
    // the true phase: one for training and one for the drift within the last code steps.
    task test_track_retrain_drift();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int unsigned victim;
      int unsigned count;
      int worst;
      int drift_start;
      longint start;
      string where;
      monitor.cycle_budget = BringUpCycles + 600000;
      choose_addresses();
      set_backpressure(90, 90);
      count = (num_subch < 4) ? num_subch : 4;
      pages = MaxSubch'((1 << count) - 1);
      victim = pick_victim() % count;
      focus = victim;
      start_run(0);
      track_bring_up(pages);
      for (int s = 0; s < count; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        plants[s].pd_force = (s == victim) ? PD_FOLLOW : PD_BALANCED;
      end
      plants[victim].drift_period = RetrainDriftPeriod;
      plants[victim].drift_origin = plants[victim].cycle;
      plants[victim].pd_gain = RampDetectorGain;
      for (int n = 0; n < num_nibbles; n++) begin
        plants[victim].drift_sign[n] = plants[victim].rng.percent(50) ? 1 : -1;
        plants[victim].drift_offset[n] = plants[victim].rng.range(0, RetrainDriftPeriod - 1);
      end
      set_loop(victim, 16, 2, 0, 1, TrackIntervalMin);
      step_limit = 1;
      tracking_on(MaxSubch'(1 << victim), 1'b0);
      ticks(20000);

      landed_in_job = 0;
      foreach (sequencer_code[r, n]) sequencer_code[r][n] = -1;
      start = loop_cycle;
      drift_start = plants[victim].drift(0);
      for (int s = 0; s < count; s++) submit(s, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(pages, 2, 500000);
      $display("retrain jobs done after %0d cycles, nibble 0 drifted %0d steps meanwhile",
               loop_cycle - start, plants[victim].drift(0) - drift_start);
      worst = 0;
      where = "";
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int distance;
          apb.read(shadow_addr(victim, r, n, 8), data);
          if (!data[8] || sequencer_code[r][n] < 0)
            tb_fail($sformatf("rank %0d nibble %0d read DQS not committed by the retrain", r, n));
          distance = circ_dist(sequencer_code[r][n], sequencer_truth[r][n], num_codes);
          if (distance > worst) begin
            worst = distance;
            where = $sformatf("rank %0d nibble %0d committed %0d, true phase %0d", r, n,
                              sequencer_code[r][n], sequencer_truth[r][n]);
          end
        end
      $display("retrain under drift: %0d tracking writes landed during the job, worst commit %0d steps from the true phase (%s)",
               landed_in_job, worst, where);
      if (landed_in_job == 0) tb_fail("no tracking write landed during the retrain");
      if (worst > 2) tb_fail($sformatf("retrain commit %0d steps from the true phase: %s", worst, where));
    endtask

    // Tracking disabled, or the subchannel fenced by an update acknowledge that falls, while
    // a batch is between the ranks of its read DQS moves. Every move must reach all ranks of
    // its nibble or none, after the recovery in the fenced case, and the PHY must equal the
    // shadow.
    task test_track_batch_cut(bit fence);
      int unsigned victim;
      logic [MaxSubch-1:0] page;
      int start_code[MaxRanks][MaxNibbles];
      int unsigned split;
      int unsigned seen;
      bit cut;
      longint start;
      logic [31:0] data;
      monitor.cycle_budget = BringUpCycles + 400000;
      begin_victim_run(90, 90, victim);
      page = MaxSubch'(1 << victim);
      if (num_ranks < 2) tb_fail("the test needs two ranks");
      track_bring_up(page);
      apb.write(page_addr(victim, PageRecoverTime), 32'd64);
      set_loop(victim, 255, 0, 0, 3, TrackIntervalMin);
      step_limit = 3;
      split = urange(1, num_nibbles - 2);
      // a slow port spreads the batch, so that the cut lands inside it
      set_backpressure(90, 25);
      plants[victim].pd_force = PD_LATE;
      tracking_on(page, 1'b0);

      // the first read DQS write of a window, then the cut after rank 0 nibble split
      cut = 1'b0;
      seen = 0;
      start = loop_cycle;
      while (!cut) begin
        @(posedge vif.clk);
        #1;
        if (!vif.phyupd_req[victim]) seen = 0;
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == victim &&
            vif.phyupd_req[victim] && vif.dly_write.field == DLY_RD_DQS) begin
          if (seen == 0)
            for (int r = 0; r < num_ranks; r++)
              for (int n = 0; n < num_nibbles; n++)
                start_code[r][n] = plants[victim].phy_code(r, n, 0, DLY_RD_DQS);
          seen++;
          if (vif.dly_write.rank == 0 && vif.dly_write.nibble == split) begin
            if (fence) begin
              fences.predict(victim, ERR_UPD_ACK_DROP, REF_UPD_ACK_DROP, 0);
              upd_mc[victim].drop_now = 1'b1;
            end else begin
              fork
                apb.write(page_addr(victim, PageCtrl), 32'h1);
              join_none
            end
            cut = 1'b1;
          end
        end
        if (loop_cycle - start > 200000) tb_fail("no tracking batch reached the split nibble");
      end
      $display("%s after the write of rank 0 nibble %0d, write %0d of the batch",
               fence ? "update acknowledge dropped" : "tracking disabled", split, seen);
      plants[victim].pd_force = PD_BALANCED;
      ticks(4000);
      if (fence) begin
        if (!vif.fenced[victim]) tb_fail("no fence after the update acknowledge fell");
        check_fence(victim, ERR_UPD_ACK_DROP);
        // the started moves reach their other ranks in the first window after recovery
        apb.write(page_addr(victim, PageCtrl), 32'h103);
        ticks(4000);
        if (vif.fenced[victim]) tb_fail("fence not cleared after the recovery");
      end

      for (int n = 0; n < num_nibbles; n++) begin
        int move[MaxRanks];
        string text;
        text = "";
        for (int r = 0; r < num_ranks; r++) begin
          apb.read(shadow_addr(victim, r, n, SlotRdDqs), data);
          move[r] = circ_diff(plants[victim].phy_code(r, n, 0, DLY_RD_DQS), start_code[r][n],
                              num_codes);
          text = {text, $sformatf(" %0d", move[r])};
          if (int'(data[7:0]) != plants[victim].phy_code(r, n, 0, DLY_RD_DQS))
            misses.push_back($sformatf("rank %0d nibble %0d: read DQS shadow %0d, PHY %0d", r, n,
                                       data[7:0], plants[victim].phy_code(r, n, 0, DLY_RD_DQS)));
        end
        $display("nibble %0d: read DQS moved by%s over the ranks", n, text);
        for (int r = 1; r < num_ranks; r++)
          if (move[r] != move[0])
            misses.push_back($sformatf("nibble %0d: read DQS moved by %0d on rank 0 and %0d on rank %0d",
                                       n, move[0], move[r], r));
      end
      for (int s = 0; s < num_subch; s++) if (s != victim) check_untouched(s, 0);
      report_misses(fence ? "tracking fenced inside a batch" : "tracking disabled inside a batch");
    endtask

    // N15: a reset after write Vref 2D has trained the DRAM Vref of every rank, with no
    // sweep in progress. The reset cleanup writes no Vref, so the DRAM keeps the trained
    // value and the PHY every host Vref it held.
    task test_vref_reset_dram();
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned base[MaxRanks][MaxBits];
      int trained[MaxRanks];
      int host_vref[MaxRanks][MaxNibbles];
      int unsigned mrws;
      int unsigned host_writes;
      monitor.cycle_budget = 3000000;
      // a trained Vref away from the table default
      begin_wr_vref_run(victim);
      foreach (none[d]) none[d] = 0;
      fork
        group_watch();
      join_none

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      read_codes(victim, SlotWrDq, BitsPerNibble, base);
      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_VREF), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 2000000);
      ticks(200);
      for (int r = 0; r < num_ranks; r++) begin
        check_wr_vref(victim, r, base[r]);
        trained[r] = plants[victim].mr[r][vref_address];
      end
      report_misses("write Vref 2D before the reset");
      if (vif.phymstr_req[victim] || vif.phymstr_ack[victim])
        tb_fail("a window is open at the reset");

      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          host_vref[r][n] = plants[victim].phy_code(r, n, 0, DLY_HOST_VREF);
      pulse_reset(urange(4, 12));
      ticks(3);
      mrws = vref_mrw_count;
      host_writes = host_vref_writes;
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      $display("cleanup after reset: %0d Vref MRWs, %0d host Vref writes", vref_mrw_count - mrws,
               host_vref_writes - host_writes);
      if (vref_mrw_count != mrws || host_vref_writes != host_writes)
        misses.push_back($sformatf("the cleanup after reset sent %0d Vref MRWs and %0d host Vref writes",
                                   vref_mrw_count - mrws, host_vref_writes - host_writes));
      for (int r = 0; r < num_ranks; r++) begin
        $display("rank %0d: DRAM Vref %0d after the cleanup, trained %0d", r,
                 plants[victim].mr[r][vref_address], trained[r]);
        if (int'(plants[victim].mr[r][vref_address]) != trained[r])
          misses.push_back($sformatf("rank %0d: DRAM Vref %0d after the reset cleanup, trained %0d",
                                     r, plants[victim].mr[r][vref_address], trained[r]));
        for (int n = 0; n < num_nibbles; n++)
          if (plants[victim].phy_code(r, n, 0, DLY_HOST_VREF) != host_vref[r][n])
            misses.push_back($sformatf("rank %0d nibble %0d: host Vref %0d after the reset cleanup, %0d before the reset",
                                       r, n, plants[victim].phy_code(r, n, 0, DLY_HOST_VREF),
                                       host_vref[r][n]));
      end
      report_misses("DRAM Vref after a reset with no sweep cut");
    endtask

    // Finish a reset that a watch has asserted: held past the release timeout, so the
    // controller drops its acknowledge in time
    task finish_split_reset(string what);
      longint start;
      start = loop_cycle;
      while (!pair_fired || vif.rst_n) begin
        tick();
        if (loop_cycle - start > 3000000) tb_fail($sformatf("the reset trigger in %s never matched", what));
      end
      pair_armed = 1'b0;
      reset_cycles_seen = 0;
      ticks(210);
      dly_ready_force = 0;
      vif.rst_n <= 1'b1;
      for (int s = 0; s < MaxSubch; s++) jobs_expected[s] = 0;
      if (reset_error != "") tb_fail(reset_error);
      ticks(3);
    endtask

    // Gate pair and leveling pair of every nibble of rank 0 in the PHY
    task phy_pairs(int unsigned subch, output int codes[MaxNibbles][7]);
      for (int n = 0; n < num_nibbles; n++) begin
        codes[n][0] = plants[subch].phy_code(0, n, 0, DLY_GATE_COARSE);
        codes[n][1] = plants[subch].phy_code(0, n, 0, DLY_GATE_FINE);
        codes[n][2] = plants[subch].phy_code(0, n, 0, DLY_WR_DQS);
        for (int b = 0; b < BitsPerNibble; b++)
          codes[n][3 + b] = plants[subch].phy_code(0, n, b, DLY_WR_DQ);
      end
    endtask

    // Tables and page again after the reset, then the cleanup windows. They write no gate
    // or leveling code, and no field is committed.
    task restart_after_split(int unsigned subch, string what);
      int at_reset[MaxNibbles][7];
      int cleaned[MaxNibbles][7];
      int unsigned writes[NumFields];
      logic [31:0] data;
      phy_pairs(subch, at_reset);
      writes = field_writes;
      program_train_tables();
      enable_pages(MaxSubch'(1 << subch), 32'h1);
      phy_pairs(subch, cleaned);
      $display("%s: cleanup after reset wrote %0d gate coarse, %0d gate fine, %0d write DQS and %0d write DQ codes",
               what, field_writes[DLY_GATE_COARSE] - writes[DLY_GATE_COARSE],
               field_writes[DLY_GATE_FINE] - writes[DLY_GATE_FINE],
               field_writes[DLY_WR_DQS] - writes[DLY_WR_DQS],
               field_writes[DLY_WR_DQ] - writes[DLY_WR_DQ]);
      foreach (ResetPairFields[i])
        if (field_writes[ResetPairFields[i]] != writes[ResetPairFields[i]])
          misses.push_back($sformatf("%s: the cleanup after reset wrote %0d %s codes", what,
                                     field_writes[ResetPairFields[i]] - writes[ResetPairFields[i]],
                                     ResetPairFields[i].name()));
      for (int n = 0; n < num_nibbles; n++)
        for (int i = 0; i < 7; i++)
          if (at_reset[n][i] != cleaned[n][i])
            misses.push_back($sformatf("%s: nibble %0d code %0d of its pairs %0d after the reset, %0d after the cleanup",
                                       what, n, i, at_reset[n][i], cleaned[n][i]));
      for (int n = 0; n < num_nibbles; n++)
        foreach (ResetPairSlots[i]) begin
          apb.read(shadow_addr(subch, 0, n, ResetPairSlots[i]), data);
          if (data[8])
            misses.push_back($sformatf("%s: nibble %0d shadow slot %0d committed 0x%03h after reset",
                                       what, n, ResetPairSlots[i], data[8:0]));
        end
      report_misses($sformatf("cleanup after a reset inside %s", what));
    endtask

    // Gate, leveling and write centering in one job, then every pair whole in the PHY
    // and the shadow, against the model
    task retrain_pairs(int unsigned subch, int unsigned jobs_before, string what);
      int unsigned no_nibbles[MaxNibbles];
      int unsigned none[MaxBits];
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      foreach (none[d]) none[d] = 0;
      train.clear();
      submit_kinds(subch, NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_RD_GATE) |
                                    (1 << KIND_WR_CENTER)), MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << subch), jobs_before + 1, 1500000);
      ticks(200);
      check_gate(subch, 0, '0, no_nibbles, no_nibbles, 1'b1);
      check_wl(subch, 0, '0, no_nibbles);
      check_dq(DLY_WR_DQ, subch, 0, '0, none);
      check_pair_shadow(subch, DLY_GATE_COARSE, SlotGateCoarse, DLY_GATE_FINE, SlotGateFine, 1,
                        $sformatf("gate after the retrain %s", what));
      check_pair_shadow(subch, DLY_WR_DQS, SlotWrDqs, DLY_WR_DQ, SlotWrDq, BitsPerNibble,
                        $sformatf("leveling after the retrain %s", what));
      report_misses($sformatf("retrain after a reset inside %s", what));
    endtask

    // A reset between the two halves of a read gate pair, then of a write leveling pair.
    // The pair record is reset with everything else, so the PHY keeps the split pair
    // through the cleanup, and the retrain firmware runs before traffic makes it whole.
    task test_reset_pair_split();
      int unsigned victim;
      int unsigned split;
      int unsigned no_nibbles[MaxNibbles];
      int unsigned old_fine[MaxRanks][MaxNibbles];
      int unsigned old_coarse[MaxRanks][MaxNibbles];
      int unsigned old_dqs[MaxRanks][MaxNibbles];
      int unsigned old_dq[MaxRanks][MaxBits];
      monitor.cycle_budget = 4000000;
      train_start();
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      if (num_nibbles < 4) tb_fail("the test needs four nibbles");
      split = urange(1, num_nibbles - 2);
      pair_armed = 1'b0;
      pair_fired = 1'b0;
      pair_reset = 1'b1;
      fork
        pair_watch();
        group_watch();
      join_none

      // trained pairs on clean edges whose fine parts differ, as in the lost-window case.
      // The split nibble's fine part lies past N/2, so its final coarse code is c1 - 1 while
      // the fine stage's last steps leave c1 in the PHY, and the split pair shows.
      plants[victim].gate_noise = 1'b0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[victim].gate_edge[r][n] = (int'(urange(setup.hyst + 2, num_codes - setup.hyst - 3))) *
                                           int'(num_codes) +
                                           ((n == int'(split)) ? int'(num_codes / 2) + 4 : 3 + 5 * n);
      make_wl_plant(victim);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      retrain_pairs(victim, 0, "before the resets");
      read_gate_codes(victim, old_coarse, old_fine);

      // gate: the reset lands after the first of the final pair writes of nibble split
      for (int n = 0; n < num_nibbles; n++)
        plants[victim].gate_edge[0][n] = plants[victim].gate_edge[0][n] + int'(num_codes) + 2;
      train.clear();
      pair_trigger.delete();
      pair_fired = 1'b0;
      fork
        arm_gate_trigger(victim, split);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_RD_GATE), MaxRanks'(1));
      finish_split_reset("the gate commit");
      $display("gate: reset at cycle %0d after the first write of the final pair of nibble %0d, PHY pair (%0d, %0d), committed (%0d, %0d), old (%0d, %0d)",
               pair_fire_cycle, split, plants[victim].phy_code(0, split, 0, DLY_GATE_COARSE),
               plants[victim].phy_code(0, split, 0, DLY_GATE_FINE), pair_expect_first,
               pair_expect_second, old_coarse[0][split], old_fine[0][split]);
      // the half written first is new and the other holds what the PHY had before the
      // pair, a sweep step's scratch code or the restored old pair
      begin
        int expect_coarse;
        int expect_fine;
        string first;
        expect_coarse = (pair_first_field == int'(DLY_GATE_COARSE)) ? pair_expect_first :
                        pair_phy_before[0];
        expect_fine = (pair_first_field == int'(DLY_GATE_FINE)) ? pair_expect_second :
                      pair_phy_before[1];
        first = (pair_first_field == int'(DLY_GATE_FINE)) ? "fine" : "coarse";
        $display("gate: the %s code written first, PHY pair before the commit (%0d, %0d), split pair (%0d, %0d)",
                 first, pair_phy_before[0], pair_phy_before[1], expect_coarse, expect_fine);
        if (expect_coarse == pair_expect_first && expect_fine == pair_expect_second)
          misses.push_back($sformatf("gate nibble %0d: the PHY held the new pair's other half before the commit, so the reset shows no split",
                                     split));
        if (plants[victim].phy_code(0, split, 0, DLY_GATE_COARSE) != expect_coarse ||
            plants[victim].phy_code(0, split, 0, DLY_GATE_FINE) != expect_fine)
          misses.push_back($sformatf("gate nibble %0d: PHY pair (%0d, %0d) after the reset, expected the split pair (%0d, %0d)",
                                     split, plants[victim].phy_code(0, split, 0, DLY_GATE_COARSE),
                                     plants[victim].phy_code(0, split, 0, DLY_GATE_FINE),
                                     expect_coarse, expect_fine));
      end
      restart_after_split(victim, "the gate commit");
      retrain_pairs(victim, 0, "after the gate reset");

      // leveling: the reset lands after the write DQS commit of nibble split, before its
      // write DQ follow-up
      read_nibble_codes(victim, SlotWrDqs, old_dqs);
      read_codes(victim, SlotWrDq, BitsPerNibble, old_dq);
      for (int n = 0; n < num_nibbles; n++) begin
        plants[victim].wl_edge[0][n] = (plants[victim].wl_edge[0][n] + 4) % int'(num_codes);
        for (int b = 0; b < BitsPerNibble; b++)
          plants[victim].wr_eye_center[0][n * BitsPerNibble + b] =
              (plants[victim].wr_eye_center[0][n * BitsPerNibble + b] + 4) % int'(num_codes);
      end
      train.clear();
      pair_trigger.delete();
      pair_fired = 1'b0;
      fork
        arm_level_trigger(victim, split, old_dqs[0][split], old_dq[0][split * BitsPerNibble],
                          1'b1);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_WR_LEVEL), MaxRanks'(1));
      finish_split_reset("the leveling commit");
      $display("leveling: reset at cycle %0d after write DQS %0d of nibble %0d (old %0d), PHY write DQS %0d, write DQ %0d %0d %0d %0d (old bit 0 %0d)",
               pair_fire_cycle, pair_expect_first, split, old_dqs[0][split],
               plants[victim].phy_code(0, split, 0, DLY_WR_DQS),
               plants[victim].phy_code(0, split, 0, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 1, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 2, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 3, DLY_WR_DQ), old_dq[0][split * BitsPerNibble]);
      if (plants[victim].phy_code(0, split, 0, DLY_WR_DQS) != pair_expect_first)
        misses.push_back($sformatf("leveling nibble %0d: PHY write DQS %0d after the reset, committed %0d",
                                   split, plants[victim].phy_code(0, split, 0, DLY_WR_DQS),
                                   pair_expect_first));
      for (int b = 0; b < BitsPerNibble; b++)
        if (plants[victim].phy_code(0, split, b, DLY_WR_DQ) != pair_phy_before[3 + b])
          misses.push_back($sformatf("leveling nibble %0d: PHY write DQ bit %0d %0d after the reset, %0d before the pair",
                                     split, b, plants[victim].phy_code(0, split, b, DLY_WR_DQ),
                                     pair_phy_before[3 + b]));
      restart_after_split(victim, "the leveling commit");
      retrain_pairs(victim, 0, "after the leveling reset");
      for (int s = 0; s < num_subch; s++) if (s != victim) check_untouched(s, 0);
    endtask

    function string carried_text(int unsigned s);
      string text;
      text = "";
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          if (rank_carried[s][n][r]) text = {text, $sformatf(" rank %0d nibble %0d,", r, n)};
      if (rank_other_writes[s] != 0)
        text = {text, $sformatf(" %0d writes of other fields,", rank_other_writes[s])};
      return (text == "") ? "nothing" : text.substr(1, text.len() - 2);
    endfunction

    function void rank_error(string what);
      rank_errors++;
      if (rank_first_error == "") rank_first_error = $sformatf("cycle %0d: %s", now, what);
    endfunction

    // One read DQS tracking write. Every rank is committed and nothing commits again, so
    // each move must reach rank 0, rank 1 and so on, in this window or a later one, with
    // the same amount on every rank. A move out of order counts once.
    function void rank_note(int unsigned s, int unsigned rank, int unsigned nibble, int move);
      int unsigned expected;
      expected = 0;
      while (rank_landed[s][nibble][expected]) expected++;
      if (rank != expected) begin
        if (rank_landed[s][nibble][rank]) begin
          rank_error($sformatf("subch %0d nibble %0d: read DQS move reached rank %0d again before rank %0d, rank %0d moved in the window of cycle %0d",
                               s, nibble, rank, expected, rank, rank_window_of[s][nibble][rank]));
          rank_landed[s][nibble] = '0;
          rank_out_of_order[s][nibble] = 1'b0;
        end else if (!rank_out_of_order[s][nibble]) begin
          rank_error($sformatf("subch %0d nibble %0d: read DQS move reached rank %0d before rank %0d, in the window of cycle %0d",
                               s, nibble, rank, expected, rank_window_start[s]));
        end
        rank_out_of_order[s][nibble] = 1'b1;
      end
      if (rank_landed[s][nibble] == '0) begin
        rank_amount[s][nibble] = move;
      end else if (move != rank_amount[s][nibble]) begin
        int unsigned first;
        first = 0;
        while (!rank_landed[s][nibble][first]) first++;
        rank_error($sformatf("subch %0d nibble %0d: read DQS move of %0d on rank %0d, %0d on rank %0d",
                             s, nibble, move, rank, rank_amount[s][nibble], first));
      end
      rank_landed[s][nibble][rank] = 1'b1;
      rank_window_of[s][nibble][rank] = rank_window_start[s];
      if (rank_landed[s][nibble] == MaxRanks'((1 << num_ranks) - 1)) begin
        string windows;
        bit split;
        rank_moves++;
        split = 1'b0;
        windows = "";
        for (int r = 0; r < num_ranks; r++) begin
          if (rank_window_of[s][nibble][r] != rank_window_of[s][nibble][0]) split = 1'b1;
          windows = {windows, $sformatf(", rank %0d in the window of cycle %0d", r,
                                        rank_window_of[s][nibble][r])};
        end
        if (split) begin
          rank_split_moves++;
          if (rank_first_split == "")
            rank_first_split = $sformatf("subch %0d nibble %0d move of %0d%s", s, nibble,
                                         rank_amount[s][nibble], windows);
        end
        rank_landed[s][nibble] = '0;
        rank_out_of_order[s][nibble] = 1'b0;
      end
    endfunction

    // Each window after a page's first carries the moves of the moving nibbles on every
    // rank and nothing else, because the moves of one expiry share a window
    function void rank_window_closed(int unsigned s);
      bit whole;
      rank_windows[s]++;
      if (!rank_window_check || rank_windows[s] == 1) return;
      whole = rank_other_writes[s] == 0;
      for (int n = 0; n < num_nibbles; n++)
        if (rank_carried[s][n] != (rank_moving[n] ? MaxRanks'((1 << num_ranks) - 1) : '0))
          whole = 1'b0;
      if (!whole) begin
        rank_window_misses++;
        if (rank_first_miss == "")
          rank_first_miss = $sformatf("subch %0d: the PHY-update window of cycle %0d (window %0d of the page) carried %s, expected nibbles %0d and %0d on every rank",
                                      s, rank_window_start[s], rank_windows[s], carried_text(s), 0,
                                      RankOrderNibble);
      end
    endfunction

    // From the delay port and the PHY-update handshake only
    task rank_order_watch();
      forever begin
        @(posedge vif.clk);
        #2;
        if (!rank_watch_on || !vif.block_rst_n) continue;
        for (int s = 0; s < num_subch; s++) begin
          if (!rank_pages[s]) continue;
          if (vif.phyupd_req[s] && !rank_req_q[s]) begin
            rank_window_start[s] = now;
            rank_other_writes[s] = 0;
            for (int n = 0; n < MaxNibbles; n++) rank_carried[s][n] = '0;
          end
          if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s && vif.phyupd_req[s] &&
              vif.phyupd_ack[s]) begin
            int unsigned rank;
            int unsigned nibble;
            rank = vif.dly_write.rank;
            nibble = vif.dly_write.nibble;
            if (vif.dly_write.field != DLY_RD_DQS) begin
              rank_other_writes[s]++;
            end else begin
              rank_carried[s][nibble][rank] = 1'b1;
              rank_note(s, rank, nibble,
                        circ_diff(int'(vif.dly_write.code),
                                  plants[s].phy_code(rank, nibble, 0, DLY_RD_DQS), num_codes));
            end
          end
          if (!vif.phyupd_req[s] && rank_req_q[s]) rank_window_closed(s);
          rank_req_q[s] = vif.phyupd_req[s];
        end
      end
    endtask

    // Three pages tracking after a read Vref 2D job has committed read DQS on every rank.
    // Page 0 runs kp 245, ki 11, dead band 1, step limit 4 and an interval of 256, and every
    // page's detector gives fixed counts in every live cycle: 15 late on nibble 0, 12 late
    // and 3 early on nibble 8, and counts that net to zero elsewhere. The controller
    // acknowledges each update request one to six cycles after it rises, and the delay port
    // is always ready.
    task test_track_rank_order();
      logic [31:0] data;
      longint start;
      int unsigned windows_wanted;
      int unsigned total_windows;
      string failures[$];
      windows_wanted = RankOrderWindows;
      void'($value$plusargs("windows=%d", windows_wanted));
      if (num_subch < RankOrderPages || num_nibbles <= RankOrderNibble)
        tb_fail($sformatf("the test needs %0d subchannels and %0d nibbles", RankOrderPages,
                          RankOrderNibble + 1));
      monitor.cycle_budget = 3000000 + 2000 * longint'(windows_wanted);
      train_start();
      set_backpressure(100, 100);
      focus = 0;
      rank_pages = MaxSubch'((1 << RankOrderPages) - 1);
      for (int s = 0; s < num_subch; s++) begin
        if (!rank_pages[s]) continue;
        make_dqs_eyes(s);
        plants[s].drift_period = 0;
        make_vref_plant(s);
      end
      program_train_tables();
      program_vref_tables();

      // three rows around the best Vref keep the bring-up short at the largest build
      begin
        logic [63:0] rows;
        rows = step_vref(1'b0, 0, 8);
        rows[43:36] = 8'(VrefStart - VrefRowStep);
        rows[35:28] = 8'd3;
        write_step(KIND_RD_VREF, 4, rows);
      end
      enable_pages(rank_pages, 32'h1);

      // read DQS committed on every rank of every nibble, no job left queued
      start = now;
      for (int s = 0; s < num_subch; s++)
        if (rank_pages[s]) submit_kinds(s, NumKinds'(1 << KIND_RD_VREF), all_ranks());
      wait_jobs(rank_pages, 1, 2800000);
      $display("read Vref 2D done on %0d pages after %0d cycles", RankOrderPages, now - start);
      for (int s = 0; s < num_subch; s++) begin
        if (!rank_pages[s]) continue;
        read_field(s, PageStatus, data);
        if (data[StBusy] || data[StDirty] || data[13:8] != 0)
          tb_fail($sformatf("subch %0d status 0x%08h after the read Vref 2D job", s, data));
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) begin
            apb.read(shadow_addr(s, r, n, SlotRdDqs), data);
            if (!data[8])
              tb_fail($sformatf("subch %0d rank %0d nibble %0d read DQS not committed", s, r, n));
          end
      end

      // loop settings, counts and the controller
      set_loop(0, 245, 11, 1, 4, TrackIntervalMin);
      step_limit = 4;
      rank_moving = '0;
      rank_moving[0] = 1'b1;
      rank_moving[RankOrderNibble] = 1'b1;
      for (int s = 0; s < num_subch; s++) begin
        if (!rank_pages[s]) continue;
        plants[s].pd_fixed = 1'b1;
        for (int n = 0; n < num_nibbles; n++) begin
          plants[s].pd_fixed_early[n] = 4'((3 * n) % 16);
          plants[s].pd_fixed_late[n] = 4'((3 * n) % 16);
        end
        plants[s].pd_fixed_early[0] = 4'd0;
        plants[s].pd_fixed_late[0] = 4'd15;
        plants[s].pd_fixed_early[RankOrderNibble] = 4'd3;
        plants[s].pd_fixed_late[RankOrderNibble] = 4'd12;
        upd_mc[s].ack_min = 1;
        upd_mc[s].ack_max = 6;
        upd_mc[s].ack_from_rise = 1'b1;
      end

      // the watch sees every window from the tracking enable on, and this test gives the
      // verdict on the port monitor's rank-order count itself
      rank_moves = 0;
      rank_split_moves = 0;
      rank_errors = 0;
      rank_first_error = "";
      rank_first_split = "";
      rank_window_misses = 0;
      rank_first_miss = "";
      for (int s = 0; s < MaxSubch; s++) begin
        rank_req_q[s] = vif.phyupd_req[s];
        rank_windows[s] = 0;
        rank_window_start[s] = -1;
        rank_other_writes[s] = 0;
        for (int n = 0; n < MaxNibbles; n++) begin
          rank_landed[s][n] = '0;
          rank_out_of_order[s][n] = 1'b0;
          rank_carried[s][n] = '0;
        end
      end
      order_strict = 1'b0;
      rank_window_check = 1'b1;
      rank_watch_on = 1'b1;
      fork
        rank_order_watch();
      join_none
      tracking_on(rank_pages, 1'b0);

      start = now;
      while (rank_windows[0] < windows_wanted) begin
        tick();
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        if (now - start > 2000 * longint'(windows_wanted))
          tb_fail($sformatf("page 0 had %0d of %0d PHY-update windows after %0d cycles",
                            rank_windows[0], windows_wanted, now - start));
      end

      // tracking off: started moves still reach their later ranks
      rank_window_check = 1'b0;
      for (int s = 0; s < num_subch; s++)
        if (rank_pages[s]) apb.write(page_addr(s, PageCtrl), 32'h1);
      ticks(2000);
      rank_watch_on = 1'b0;

      total_windows = 0;
      for (int s = 0; s < num_subch; s++) total_windows += rank_windows[s];
      $display("RANK_ORDER pages=%0d ranks=%0d windows=%0d page0_windows=%0d moves=%0d split_moves=%0d order_violations=%0d monitor_violations=%0d window_misses=%0d cycles=%0d",
               RankOrderPages, num_ranks, total_windows, rank_windows[0], rank_moves,
               rank_split_moves, rank_errors, order_violations, rank_window_misses, now - start);
      if (rank_first_split != "") $display("first move split across windows: %s", rank_first_split);
      if (rank_errors != 0)
        failures.push_back($sformatf("%0d rank-order errors, first at %s", rank_errors,
                                     rank_first_error));
      if (order_violations != 0)
        failures.push_back($sformatf("port monitor: %0d read DQS moves out of rank order, first at %s",
                                     order_violations, first_order_violation));
      if (rank_window_misses != 0)
        failures.push_back($sformatf("%0d PHY-update windows without the moves of one expiry, first: %s",
                                     rank_window_misses, rank_first_miss));
      for (int s = 0; s < num_subch; s++) begin
        if (!rank_pages[s]) continue;
        for (int n = 0; n < num_nibbles; n++)
          if (rank_landed[s][n] != '0)
            failures.push_back($sformatf("subch %0d nibble %0d: a read DQS move reached ranks %b and no more",
                                         s, n, rank_landed[s][n]));
        read_field(s, PageError, data);
        if (data[17:0] != 0) failures.push_back($sformatf("subch %0d ERROR 0x%05h", s, data[17:0]));
        if (rank_windows[s] < 2)
          failures.push_back($sformatf("subch %0d: %0d PHY-update windows", s, rank_windows[s]));
      end
      order_strict = 1'b1;
      if (failures.size() != 0) begin
        foreach (failures[i]) $display("  %s", failures[i]);
        tb_fail($sformatf("%0d checks failed, first: %s", failures.size(), failures[0]));
      end
    endtask

    task run(string name);
      case (name)
        "track_ramp", "track_window_pd", "track_retrain_wins", "track_refused",
        "track_fence", "reset_alone", "reset_mid_slice", "reset_mid_batch", "reset_mid_apb",
        "reset_mstr_ack", "reset_upd_ack", "reset_mstr_ack_rise", "reset_upd_ack_rise",
        "track_write_drift", "track_retrain_drift", "reset_pair_split", "vref_reset_dram",
        "track_disable_batch", "track_fence_batch", "track_upd_drop", "reset_between_edges",
        "track_retrain_ramp", "track_rank_order": begin
          start_observers();
          fork
            loop_watch();
          join_none
          case (name)
            "track_ramp": test_track_ramp();
            "track_retrain_ramp": test_track_retrain_ramp();
            "track_window_pd": test_track_window_pd();
            "track_retrain_wins": test_track_retrain_wins();
            "track_refused": test_track_refused();
            "track_fence": test_track_fence();
            "track_upd_drop": test_track_upd_drop();
            "track_write_drift": test_track_write_drift();
            "track_retrain_drift": test_track_retrain_drift();
            "reset_alone": test_reset_alone();
            "reset_mid_slice": test_reset_mid_slice();
            "reset_mid_batch": test_reset_mid_batch();
            "reset_mid_apb": test_reset_mid_apb();
            "reset_between_edges": test_reset_between_edges();
            "reset_pair_split": test_reset_pair_split();
            "vref_reset_dram": test_vref_reset_dram();
            "track_rank_order": test_track_rank_order();
            "track_disable_batch": test_track_batch_cut(1'b0);
            "track_fence_batch": test_track_batch_cut(1'b1);
            default: begin
              monitor.cycle_budget = BringUpCycles + 200000;
              ack_across_reset(name == "reset_upd_ack" || name == "reset_upd_ack_rise",
                               name == "reset_mstr_ack_rise" || name == "reset_upd_ack_rise");
            end
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
