// Fencing, recovery, crossed grants and engine sharing across subchannels

package coc_tb_tests_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;

  // Tracking runs
  localparam int unsigned DriftPeriod = 10000;
  localparam int unsigned TrackInterval = 1024;
  localparam int unsigned BringUpCycles = 160000;
  localparam int unsigned MeasureCycles = 240000;

  // Fairness targets of the requirements
  localparam int unsigned FairWindow = 262144;
  localparam int unsigned FairExtra = 32768;
  localparam int unsigned WaitBound = 40000;

  // Each share of engine cycles within 5% of its weight's share, relative to that share
  localparam real FairTolerance = 0.05;

  typedef enum int {
    FAULT_NONE,
    FAULT_MSTR_STUCK_LOW,
    FAULT_MSTR_STUCK_HIGH,
    FAULT_UPD_STUCK_LOW,
    FAULT_UPD_STUCK_HIGH,
    FAULT_UPD_REFUSED_LONG
  } fault_e;

  class tb_tests extends tb_env;
    fence_model fences;
    run_record record;
    longint now;

    // observation of one subchannel in directed cases
    int unsigned focus;
    bit in_window_write_error;
    string observe_error;
    longint upd_fall_cycle;
    longint upd_ack_rise_cycle;
    int unsigned crossed_writes;
    longint mstr_rise_count[MaxSubch];
    longint last_ack_high;
    bit mstr_req_q[MaxSubch];
    bit mstr_ack_q[MaxSubch];
    bit upd_req_q[MaxSubch];
    bit upd_ack_q[MaxSubch];

    // cleanup after recovery
    bit watch_cleanup;
    int unsigned committed[MaxBits];
    bit restored[MaxBits];
    int unsigned restored_count;
    int unsigned cleanup_bad_writes;
    string cleanup_error;

    // PHY state at the end of the first window after recovery
    bit window_closed;
    int window_end_code[MaxBits];
    bit window_in_training;

    // engine sharing
    bit fair_on;
    int unsigned fair_weight[MaxSubch];
    byte unsigned occupancy[];
    int unsigned fair_head;
    longint fair_samples;
    int unsigned share_cycles[MaxSubch];
    real worst_share_error;
    longint worst_share_cycle;
    int unsigned worst_share_subch;
    real worst_rel_error[MaxSubch];
    longint worst_rel_cycle[MaxSubch];
    bit job_active[MaxSubch];
    longint wait_start[MaxSubch];
    longint largest_wait;
    int unsigned largest_wait_subch;

    // addresses chosen once per test, reused by every run
    byte unsigned rtm_address;
    byte unsigned pattern_low_address;
    byte unsigned pattern_high_address;
    longint run_origin;

    // long refusal
    int unsigned refused_error;
    bit refused_moves_held;
    longint regrant_cycle;
    longint retrain_first_wait;

    // command capture of the focus subchannel, with the window each one fell in
    bit capture_cmds;
    cmd_t captured_cmds[$];
    longint captured_cycles[$];
    longint captured_windows[$];

    // codes committed by an earlier job, per subchannel, rank and DQ
    int unsigned old_code[MaxSubch][MaxRanks][MaxBits];

    // grants against the transaction-level model, when a test starts one
    grant_model grant_check;

    // tracking steps
    int unsigned step_limit;
    int unsigned step_violations;
    string first_step_violation;

    // Rank order of read DQS tracking moves per subchannel and nibble: the ranks the move in
    // progress has reached, the ranks known to be committed because a tracking write reached
    // them since reset, and the ranks that a sequencer read DQS write may have committed
    // since the nibble's last tracking write, or since the previous move ended
    bit order_strict;
    int unsigned order_violations;
    string first_order_violation;
    logic [MaxRanks-1:0] order_landed[MaxSubch][MaxNibbles];
    logic [MaxRanks-1:0] order_known[MaxSubch][MaxNibbles];
    logic [MaxRanks-1:0] order_seq_writes[MaxSubch][MaxNibbles];
    logic [MaxRanks-1:0] order_excused[MaxSubch][MaxNibbles];
    longint order_last_write[MaxSubch][MaxNibbles];

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      fences = new(subchs);
      record = null;
      grant_check = null;
      now = 0;
      focus = 0;
      fair_on = 1'b0;
      fair_keep_full = 1'b0;
      foreach (fair_kinds[s]) fair_kinds[s] = NumKinds'(1 << KIND_RD_CENTER);
      watch_cleanup = 1'b0;
      capture_cmds = 1'b0;
      step_limit = 1;
      order_strict = 1'b1;
      clear_observations();
    endfunction

    function void clear_observations();
      observe_error = "";
      upd_fall_cycle = -1;
      upd_ack_rise_cycle = -1;
      crossed_writes = 0;
      last_ack_high = -1;
      step_violations = 0;
      first_step_violation = "";
      order_violations = 0;
      first_order_violation = "";
      clear_order();
      for (int s = 0; s < MaxSubch; s++) begin
        mstr_rise_count[s] = 0;
        mstr_req_q[s] = 1'b0;
        mstr_ack_q[s] = 1'b0;
        upd_req_q[s] = 1'b0;
        upd_ack_q[s] = 1'b0;
      end
    endfunction

    // A reset clears every pending move and every committed flag
    function void clear_order();
      foreach (order_landed[s, n]) begin
        order_landed[s][n] = '0;
        order_known[s][n] = '0;
        order_seq_writes[s][n] = '0;
        order_excused[s][n] = '0;
        order_last_write[s][n] = -1;
      end
    endfunction

    // A read DQS tracking write to a rank at or below one the move in progress has reached
    // starts the next move, because no rank takes a move twice. Below the rank written, a
    // new move must have reached every rank known to be committed, and a move in progress
    // every such rank above its last one. A rank is let off when a sequencer read DQS write
    // to it since the previous move could have been a commit, which drops its share or
    // keeps it out of the move. Ranks never reached by tracking are let off too, because
    // the ports do not show when they were committed. The check therefore misses a first
    // move that skips such a rank, and a lower rank that lands late passes as the start of
    // the next move, so only the higher rank that went first is reported.
    function void order_note(int unsigned s, port_write_t write);
      int unsigned rank;
      int unsigned nibble;
      int highest;
      bit new_move;
      logic [MaxRanks-1:0] reached;
      logic [MaxRanks-1:0] owed;
      rank = write.rank;
      nibble = write.nibble;
      if (write.field != DLY_RD_DQS || rank >= num_ranks || nibble >= num_nibbles) return;
      if (!write.tracking) begin
        order_seq_writes[s][nibble][rank] = 1'b1;
        return;
      end

      highest = -1;
      for (int r = 0; r < num_ranks; r++) if (order_landed[s][nibble][r]) highest = r;
      new_move = int'(rank) <= highest || highest < 0;
      reached = order_landed[s][nibble];
      if (new_move) begin
        order_excused[s][nibble] = order_seq_writes[s][nibble];
        order_landed[s][nibble] = '0;
      end else begin
        order_excused[s][nibble] |= order_seq_writes[s][nibble];
      end
      owed = '0;
      for (int r = highest + 1; r < int'(rank); r++) owed[r] = 1'b1;
      if (new_move) for (int r = 0; r < int'(rank); r++) owed[r] = 1'b1;
      owed &= order_known[s][nibble] & ~order_excused[s][nibble];
      if (owed != '0) begin
        int lower;
        lower = 0;
        while (!owed[lower]) lower++;
        order_violations++;
        if (first_order_violation == "")
          first_order_violation = $sformatf(
              "cycle %0d: subch %0d nibble %0d read DQS tracking move reached rank %0d before rank %0d (last tracking write of the nibble at cycle %0d, to ranks %b)",
              now, s, nibble, rank, lower, order_last_write[s][nibble], reached);
      end
      order_landed[s][nibble][rank] = 1'b1;
      order_known[s][nibble][rank] = 1'b1;
      order_seq_writes[s][nibble] = '0;
      order_last_write[s][nibble] = now;
    endfunction

    // Test steps run two time units past the edge, after the observer at one
    // Subchannel under test, drawn from the seed unless +victim= names it
    function int unsigned pick_victim();
      int unsigned chosen;
      chosen = urange(0, num_subch - 1);
      if ($value$plusargs("victim=%d", chosen)) chosen = chosen % num_subch;
      return chosen;
    endfunction

    // Backpressure, overridden by +cmd_ready_pct= and +dly_ready_pct= when given
    function void set_backpressure(int unsigned cmd_pct, int unsigned dly_pct);
      cmd_ready_pct = cmd_pct;
      dly_ready_pct = dly_pct;
      void'($value$plusargs("cmd_ready_pct=%d", cmd_ready_pct));
      void'($value$plusargs("dly_ready_pct=%d", dly_ready_pct));
      $display("backpressure: command ready %0d%%, delay ready %0d%%", cmd_ready_pct,
               dly_ready_pct);
    endfunction

    task tick();
      @(posedge vif.clk);
      #2;
    endtask

    task ticks(int unsigned count);
      repeat (count) tick();
    endtask

    function void complain(string what);
      if (observe_error == "") observe_error = $sformatf("cycle %0d: %s", now, what);
    endfunction

    function void observe_write();
      port_write_t write;
      int unsigned s;
      int unsigned bit_index;
      s = vif.dly_write.subch;
      if (s >= num_subch) return;
      write.cycle = now;
      write.rank = vif.dly_write.rank;
      write.nibble = vif.dly_write.nibble;
      write.bit_sel = vif.dly_write.bit_sel;
      write.field = vif.dly_write.field;
      write.code = vif.dly_write.code;
      write.tracking = vif.phyupd_req[s] && vif.phyupd_ack[s];
      if (!(vif.phyupd_req[s] && vif.phyupd_ack[s]) && !(vif.phymstr_req[s] && vif.phymstr_ack[s]))
        complain($sformatf("delay write of subch %0d outside its windows", s));
      if (s == focus && !vif.phyupd_req[s] && vif.phyupd_ack[s]) crossed_writes++;

      // step limit of tracking, against the code the PHY holds before this write
      if (write.tracking && write.field == DLY_RD_DQS && plants[s] != null) begin
        int previous;
        previous = plants[s].phy_code(write.rank, write.nibble, 0, DLY_RD_DQS);
        if (circ_dist(int'(write.code), previous, num_codes) > int'(step_limit)) begin
          step_violations++;
          if (first_step_violation == "")
            first_step_violation = $sformatf(
                "cycle %0d: subch %0d rank %0d nibble %0d read DQS moved from %0d to %0d",
                now, s, write.rank, write.nibble, previous, write.code);
        end
      end

      // the cleanup restores every read DQ code of the dirty rank to its committed value
      if (watch_cleanup && s == focus && write.rank == 0 && write.field == DLY_RD_DQ) begin
        int unsigned dq;
        dq = write.nibble * BitsPerNibble + write.bit_sel;
        if (!restored[dq]) begin
          if (write.code != committed[dq]) begin
            cleanup_bad_writes++;
            if (cleanup_error == "")
              cleanup_error = $sformatf("cycle %0d: first read DQ write of dq %0d after recovery carries %0d, committed %0d",
                                        now, dq, write.code, committed[dq]);
          end
          restored[dq] = 1'b1;
          restored_count++;
        end
      end

      order_note(s, write);
      if (record != null) record.add(s, write);
    endfunction

    function void observe_sharing();
      byte unsigned mask;
      mask = 0;
      for (int s = 0; s < num_subch; s++) begin
        bit busy_engine;
        // a share counts the cycles charged to the deficit, the request alone
        busy_engine = vif.phymstr_req[s];
        if (busy_engine) mask |= byte'(1 << s);

        // waits of active jobs, to the first slice and between slices
        if (job_active[s]) begin
          if (vif.phymstr_req[s] && !mstr_req_q[s]) begin
            if (wait_start[s] >= 0 && now - wait_start[s] > largest_wait) begin
              largest_wait = now - wait_start[s];
              largest_wait_subch = s;
            end
            wait_start[s] = -1;
          end
          if (!vif.phymstr_ack[s] && mstr_ack_q[s] && !vif.phymstr_req[s]) wait_start[s] = now;
        end
      end

      // sliding window of engine occupancy
      if (fair_samples >= FairWindow) begin
        byte unsigned old;
        old = occupancy[fair_head];
        for (int s = 0; s < num_subch; s++) if (old[s]) share_cycles[s]--;
      end
      occupancy[fair_head] = mask;
      for (int s = 0; s < num_subch; s++) if (mask[s]) share_cycles[s]++;
      fair_head = (fair_head + 1) % FairWindow;
      fair_samples++;
      if (fair_samples >= FairWindow) begin
        int unsigned total;
        total = 0;
        for (int s = 0; s < num_subch; s++) total += share_cycles[s];
        if (total != 0) begin
          for (int s = 0; s < num_subch; s++) begin
            real error;
            error = (real'(share_cycles[s]) / real'(total) - fair_share(s)) / fair_share(s);
            if (error < 0) error = -error;
            if (error > worst_rel_error[s]) begin
              worst_rel_error[s] = error;
              worst_rel_cycle[s] = now;
            end
            if (error > worst_share_error) begin
              worst_share_error = error;
              worst_share_cycle = now;
              worst_share_subch = s;
            end
          end
        end
      end
    endfunction

    // Each subchannel's weight share of the engine
    function real fair_share(int s);
      int unsigned sum;
      sum = 0;
      for (int k = 0; k < num_subch; k++) sum += fair_weight[k];
      return real'(fair_weight[s]) / real'(sum);
    endfunction

    function void observe();
      now++;
      if (!vif.block_rst_n) begin
        clear_order();
        return;
      end
      fences.sample(now, vif.phymstr_req, vif.phymstr_ack, vif.phyupd_req, vif.phyupd_ack,
                    vif.fenced);
      if (vif.dly_valid && vif.dly_ready) observe_write();
      if (capture_cmds && vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == focus) begin
        captured_cmds.push_back(vif.cmd);
        captured_cycles.push_back(now);
        captured_windows.push_back(mstr_rise_count[focus]);
      end
      for (int s = 0; s < num_subch; s++)
        if (vif.phymstr_req[s] && !mstr_req_q[s]) mstr_rise_count[s]++;
      if (!vif.phyupd_req[focus] && upd_req_q[focus]) upd_fall_cycle = now;
      if (vif.phyupd_ack[focus] && !upd_ack_q[focus]) upd_ack_rise_cycle = now;
      if (vif.phymstr_ack[focus] || vif.phyupd_ack[focus]) last_ack_high = now;
      if (fair_on) observe_sharing();
      if (grant_check != null) begin
        grant_check.note_ports(vif.phymstr_req, vif.phymstr_ack, vif.phyupd_req, vif.phyupd_ack,
                               vif.cmd_valid, vif.cmd_ready, vif.cmd.subch, vif.dly_valid,
                               vif.dly_ready, vif.dly_write.subch);
        grant_check.sample(now, vif.block_rst_n, vif.phymstr_req, vif.phymstr_ack, vif.phyupd_req,
                           vif.phyupd_ack, vif.fenced, vif.irq);
        if (grant_check.error != "") tb_fail(grant_check.error);
      end
      for (int s = 0; s < num_subch; s++) begin
        mstr_req_q[s] = vif.phymstr_req[s];
        mstr_ack_q[s] = vif.phymstr_ack[s];
        upd_req_q[s] = vif.phyupd_req[s];
        upd_ack_q[s] = vif.phyupd_ack[s];
      end
    endfunction

    task observer();
      forever begin
        @(posedge vif.clk);
        #1;
        observe();
        if (fences.error != "") tb_fail(fences.error);
        if (observe_error != "") tb_fail(observe_error);
        if (step_violations != 0) tb_fail(first_step_violation);
        if (order_strict && order_violations != 0) tb_fail(first_order_violation);
      end
    endtask

    // Fresh plants and controllers with streams drawn from the seed alone, so that a
    // second run of a test repeats the first one cycle for cycle until a fault differs
    task start_run(int unsigned run_index);
      apb.idle();
      vif.rst_n <= 1'b0;

      // controllers finish what the last run left open before their streams restart
      for (int s = 0; s < MaxSubch; s++) begin
        mstr_mc[s].mode = MC_GOOD;
        upd_mc[s].mode = MC_GOOD;
      end
      ticks(64);
      for (int s = 0; s < MaxSubch; s++) begin
        plants[s] = new(s, num_ranks, num_nibbles, num_codes);
        plants[s].rng.reseed(test_seed * 131 + s * 7 + 1);
        plants[s].read_latency = 12;
        plants[s].rtm_addr = rtm_address;
        plants[s].rtm_mask = 8'h01;
        plants[s].pattern_low_addr = pattern_low_address;
        plants[s].pattern_high_addr = pattern_high_address;
        plants[s].settle_cycles = setup.settle;
        plants[s].trcd_cycles = setup.trcd;
        mstr_mc[s] = new();
        mstr_mc[s].rng.reseed(test_seed * 257 + s * 2 + 11);
        upd_mc[s] = new();
        upd_mc[s].rng.reseed(test_seed * 257 + s * 2 + 12);
      end
      backpressure_rng.reseed(test_seed * 17 + 5);
      dly_ready_force = 0;
      cmd_ready_force = 0;
      fences.clear();
      clear_observations();
      record = null;
      ticks(8);
      vif.rst_n <= 1'b1;
      tick();
      run_origin = now;
      wait_init_done();
    endtask

    // A fresh run around one victim subchannel, with fixed backpressure
    task begin_victim_run(int unsigned cmd_pct, int unsigned dly_pct, output int unsigned victim);
      choose_addresses();
      set_backpressure(cmd_pct, dly_pct);
      victim = pick_victim();
      focus = victim;
      start_run(0);
    endtask

    task choose_addresses();
      choose_rd_setup();
      setup.bursts = 2;
      setup.burst_gap = 2;
      setup.settle = 2;
      setup.trcd = 8;
      setup.trp = 4;
      setup.tmrd = 4;
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      rtm_address = plants[0].rtm_addr;
      pattern_low_address = plants[0].pattern_low_addr;
      pattern_high_address = plants[0].pattern_high_addr;
    endtask

    task program_tables(dly_field_e field);
      program_rd_tables(field);
    endtask

    // Eyes of one nibble share a center, so that a read DQS sweep finds all four bits,
    // and the phase detector aims at the same center
    function void make_dqs_eyes(int unsigned subch);
      for (int n = 0; n < num_nibbles; n++) begin
        int center;
        center = int'(plants[subch].rng.range(0, num_codes - 1));
        for (int r = 0; r < num_ranks; r++)
          for (int b = 0; b < BitsPerNibble; b++)
            set_eye(subch, r, n * BitsPerNibble + b, center, int'(ui_codes / 4), 1'b0);
        plants[subch].pd_target[n] = center;
        plants[subch].drift_sign[n] = plants[subch].rng.percent(50) ? 1 : -1;
        plants[subch].drift_offset[n] = plants[subch].rng.range(0, DriftPeriod - 1);
      end
      plants[subch].drift_period = DriftPeriod;
      plants[subch].drift_origin = plants[subch].cycle;
      plants[subch].pd_model = 1'b1;
    endfunction

    task submit(int unsigned subch, logic [MaxRanks-1:0] ranks);
      apb.write(page_addr(subch, PageJobInitial), {20'h0, ranks, 1'b0, 7'(1 << KIND_RD_CENTER)});
    endtask

    task read_field(int unsigned subch, logic [15:0] offset, output logic [31:0] data);
      apb.read(page_addr(subch, offset), data);
    endtask

    task wait_clean(logic [MaxSubch-1:0] pages, int unsigned limit);
      logic [31:0] data;
      longint start;
      start = now;
      for (int s = 0; s < num_subch; s++) begin
        if (pages[s]) begin
          do begin
            ticks(32);
            read_field(s, PageStatus, data);
            if (now - start > limit)
              tb_fail($sformatf("subch %0d still dirty %0d cycles after the engine enable", s,
                                limit));
          end while (data[StDirty]);
        end
      end
    endtask

    task wait_jobs(logic [MaxSubch-1:0] pages, int unsigned count, int unsigned limit);
      logic [31:0] data;
      longint start;
      start = now;
      for (int s = 0; s < num_subch; s++) begin
        if (pages[s]) begin
          do begin
            ticks(64);
            read_field(s, PageJobCount, data);
            if (vif.fenced[s]) tb_fail($sformatf("subch %0d fenced during bring-up", s));
            if (now - start > limit)
              tb_fail($sformatf("subch %0d has %0d of %0d jobs done after %0d cycles", s,
                                data[15:0], count, limit));
          end while (data[15:0] < count);
        end
      end
    endtask

    // Every page tracking, every read DQS committed on every rank
    task tracking_bring_up(logic [MaxSubch-1:0] pages, int unsigned ack_timeout,
                           int unsigned release_timeout, int unsigned upd_timeout);
      for (int s = 0; s < num_subch; s++) if (pages[s]) make_dqs_eyes(s);
      program_tables(DLY_RD_DQS);
      // the quantum must cover the acknowledge timeout, the reset SLICE_MIN and the allowance
      apb.write(GlbQuantum, (ack_timeout + 294 + 64 + 3) / 4);
      for (int s = 0; s < num_subch; s++) begin
        // within the grant rule with both PHY-master timeouts at 2,000
        apb.write(page_addr(s, PageSliceMax), 32'd3072);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'(release_timeout), 4'h0,
                                                 12'(ack_timeout)});
        apb.write(page_addr(s, PageUpdTimeout), {8'd8, 8'd32, 4'h0, 12'(upd_timeout)});
        apb.write(page_addr(s, PageTrackGain), {16'h0, 8'd0, 8'd16});
        apb.write(page_addr(s, PageTrackCtrl), {16'(TrackInterval), 8'h00, 4'd1, 4'd0});
        apb.write(page_addr(s, PageCtrl), pages[s] ? 32'h3 : 32'h0);
      end
      enable_engine();
      wait_clean(pages, 60000);
      for (int s = 0; s < num_subch; s++)
        if (pages[s]) submit(s, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(pages, 1, BringUpCycles);
    endtask

    // Refusals withdrawn by the controller model just before and just after each
    // REFUSAL_COUNT read, because a withdrawal can land while the read is in flight
    int unsigned withdrawn_at_read[MaxSubch][2];
    // Port monitor and observer of a top-level case, and their verdict at its end
    task start_observers();
      fork
        monitor.run();
        observer();
      join_none
    endtask

    function void check_observers();
      if (fences.error != "") tb_fail(fences.error);
      if (observe_error != "") tb_fail(observe_error);
      if (order_violations != 0)
        tb_fail($sformatf("%0d read DQS tracking moves out of rank order, first: %s",
                          order_violations, first_order_violation));
    endfunction

    // A held PHY-master acknowledge dropped at the next edge, and the fence it must raise
    task drop_mstr_ack(int unsigned subch);
      longint start;
      fences.predict(subch, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      mstr_mc[subch].drop_now = 1'b1;
      start = now;
      while (!vif.fenced[subch]) begin
        tick();
        if (now - start > FenceBound) tb_fail("no fence after the acknowledge fell early");
      end
    endtask

    // A job submitted and its window dropped a few hundred cycles into its given slice
    task drop_in_slice(int unsigned subch, int unsigned slice, string job,
                       output int unsigned rises);
      longint start;
      rises = mstr_rise_count[subch];
      submit(subch, MaxRanks'(1));
      start = now;
      while (mstr_rise_count[subch] < rises + slice || !vif.phymstr_ack[subch]) begin
        tick();
        if (now - start > 100000) tb_fail($sformatf("no slice %0d of the %s job", slice, job));
      end
      ticks(urange(150, 400));
      if (!(vif.phymstr_req[subch] && vif.phymstr_ack[subch]))
        tb_fail("window ended before the acknowledge could be dropped");
      drop_mstr_ack(subch);
    endtask

    // The recover write, and the fence cleared within its bound
    task recover(int unsigned subch, logic [31:0] ctrl = 32'h101);
      longint start;
      apb.write(page_addr(subch, PageCtrl), ctrl);
      start = now;
      while (vif.fenced[subch]) begin
        tick();
        if (now - start > 4000) tb_fail("fence not cleared after recovery");
      end
    endtask

    // One page enabled with the engine, the others off, and its first window done
    task enable_one_page(int unsigned subch, int unsigned slice_max, int unsigned data_timeout,
                         int unsigned recover_time);
      for (int s = 0; s < num_subch; s++) begin
        if (s == subch) begin
          apb.write(page_addr(s, PageSliceMax), slice_max);
          apb.write(page_addr(s, PageDataTimeout), data_timeout);
          apb.write(page_addr(s, PageRecoverTime), recover_time);
          apb.write(page_addr(s, PageCtrl), 32'h1);
        end else begin
          apb.write(page_addr(s, PageCtrl), 32'h0);
        end
      end
      enable_engine();
      wait_clean(MaxSubch'(1 << subch), 60000);
    endtask

    task read_counts(run_record rec, bit after);
      logic [31:0] data;
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageStatus, data);
        if (after) rec.status_after[s] = data;
        else rec.status_before[s] = data;
        read_field(s, PageUpdateCount, data);
        if (after) rec.update_count[s] = data[15:0] - rec.update_count[s];
        else rec.update_count[s] = data[15:0];
        withdrawn_at_read[s][0] = upd_mc[s].withdrawn;
        read_field(s, PageRefusalCount, data);
        withdrawn_at_read[s][1] = upd_mc[s].withdrawn;
        if (after) rec.refusal_count[s] = data[15:0] - rec.refusal_count[s];
        else rec.refusal_count[s] = data[15:0];
      end
    endtask

    function int worst_dqs_error(int unsigned subch);
      int worst;
      worst = 0;
      for (int n = 0; n < num_nibbles; n++) begin
        int error;
        error = plants[subch].dqs_error(n);
        if (error < 0) error = -error;
        if (error > worst) worst = error;
      end
      return worst;
    endfunction

    task check_fence(int unsigned subch, err_cause_e cause);
      logic [31:0] data;
      longint latency;
      latency = fences.latency(subch);
      if (latency < 0) tb_fail($sformatf("subch %0d never fenced", subch));
      $display("subch %0d fenced %0d cycles after %s (allowance %0d)", subch, latency,
               fences.reference[subch].name(), fences.allowance[subch]);
      if (latency > FenceBound)
        tb_fail($sformatf("fence %0d cycles after the missed change, bound %0d", latency,
                          FenceBound));
      read_field(subch, PageStatus, data);
      if (!data[StFenced]) tb_fail($sformatf("page status 0x%08h without the fence bit", data));
      read_field(subch, PageError, data);
      if (!data[cause])
        tb_fail($sformatf("page error 0x%08h, expected cause %s", data, cause.name()));
      read_field(subch, PageErrorInfo, data);
      if (data[3:0] != 4'(cause))
        tb_fail($sformatf("error info cause %0d, expected %s", data[3:0], cause.name()));
      read_field(subch, PageFenceCount, data);
      if (data[15:0] != 16'd1) tb_fail($sformatf("fence count %0d, expected 1", data[15:0]));
    endtask

    // One run of an isolation test. The fault hits subchannel victim a quarter into the
    // measurement, and the run keeps what every subchannel did.
    task isolation_run(fault_e fault, int unsigned victim, run_record rec);
      int unsigned release_timeout;
      int unsigned ack_timeout;
      int unsigned upd_timeout;
      ack_timeout = 2000;
      release_timeout = 2000;
      upd_timeout = (fault == FAULT_UPD_REFUSED_LONG) ? 2000 : 200;
      start_run(0);
      tracking_bring_up(MaxSubch'((1 << num_subch) - 1), ack_timeout, release_timeout,
                        upd_timeout);
      if (now - run_origin > BringUpCycles)
        tb_fail($sformatf("bring-up took %0d cycles, the runs align at %0d", now - run_origin,
                          BringUpCycles));
      while (now - run_origin < BringUpCycles) tick();
      $display("%s run: bring-up done, worst read DQS error %0d steps on subch 0",
               fault.name(), worst_dqs_error(0));
      for (int n = 0; n < num_nibbles; n++) begin
        logic [31:0] data;
        apb.read(shadow_addr(0, 0, n, 8), data);
        $display("  nibble %0d: target %0d drift %0d, PHY read DQS %0d, shadow 0x%03h", n,
                 plants[0].pd_target[n], plants[0].drift(n),
                 plants[0].phy_code(0, n, 0, DLY_RD_DQS), data[8:0]);
      end

      rec.start_cycle = now;
      read_counts(rec, 1'b0);
      record = rec;
      while (now - rec.start_cycle < MeasureCycles / 4) tick();

      case (fault)
        FAULT_MSTR_STUCK_LOW: begin
          mstr_mc[victim].mode = MC_STICK_LOW;
          fences.predict(victim, ERR_MSTR_ACK_TIMEOUT, REF_MSTR_RISE, ack_timeout);
        end
        FAULT_MSTR_STUCK_HIGH: begin
          mstr_mc[victim].mode = MC_STICK_HIGH;
          fences.predict(victim, ERR_MSTR_ACK_STUCK, REF_MSTR_FALL, release_timeout);
        end
        FAULT_UPD_STUCK_HIGH: begin
          upd_mc[victim].mode = MC_STICK_HIGH;
          fences.predict(victim, ERR_UPD_ACK_STUCK, REF_UPD_FALL, release_timeout);
        end
        FAULT_UPD_STUCK_LOW, FAULT_UPD_REFUSED_LONG: upd_mc[victim].mode = MC_STICK_LOW;
        default: ;
      endcase

      // a retrain on the victim in every run, so that only the fault differs
      upd_mc[victim].clear_counts();
      submit(victim, MaxRanks'(1));
      if (fault == FAULT_UPD_REFUSED_LONG || fault == FAULT_NONE) begin
        longint start;
        longint rises;
        rises = mstr_rise_count[victim];
        start = now;
        while (mstr_rise_count[victim] == rises && now - start < 4000) tick();
        retrain_first_wait = now - start;
      end

      if (fault == FAULT_UPD_REFUSED_LONG) begin
        while (now - rec.start_cycle < MeasureCycles / 2) tick();
        refused_moves_held = 1'b1;
        for (int i = 0; i < rec.writes[victim].size(); i++)
          if (rec.writes[victim][i].tracking && rec.writes[victim][i].cycle >
              rec.start_cycle + MeasureCycles / 4 + 64)
            refused_moves_held = 1'b0;
        refused_error = worst_dqs_error(victim);
        upd_mc[victim].mode = MC_GOOD;
        regrant_cycle = now;
      end

      while (now - rec.start_cycle < MeasureCycles) tick();
      record = null;
      read_counts(rec, 1'b1);
    endtask

    task test_isolation(fault_e fault);
      run_record clean;
      run_record faulty;
      int unsigned victim;
      int unsigned withdrawn;
      string verdict_text;
      monitor.cycle_budget = 2 * (BringUpCycles + MeasureCycles) + 200000;
      set_backpressure(90, 90);
      victim = pick_victim();
      focus = victim;
      choose_addresses();
      $display("victim subch %0d, fault %s", victim, fault.name());

      clean = new();
      isolation_run(FAULT_NONE, victim, clean);
      faulty = new();
      isolation_run(fault, victim, faulty);
      withdrawn = upd_mc[victim].withdrawn;

      $display("subch  clean tracking writes  faulty  clean UPDATE_COUNT  faulty  refusals");
      for (int s = 0; s < num_subch; s++)
        $display("%5d  %21d  %6d  %18d  %6d  %8d", s, clean.tracking_writes[s],
                 faulty.tracking_writes[s], clean.update_count[s], faulty.update_count[s],
                 faulty.refusal_count[s]);

      // the others
      for (int s = 0; s < num_subch; s++) begin
        if (s != victim) begin
          verdict_text = faulty.compare(clean, s, num_ranks, num_nibbles);
          if (verdict_text != "") tb_fail(verdict_text);
          if (vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
          if (worst_dqs_error(s) > 2)
            tb_fail($sformatf("subch %0d read DQS %0d steps off at the end", s,
                              worst_dqs_error(s)));
        end
      end

      // the victim
      case (fault)
        FAULT_MSTR_STUCK_LOW: check_fence(victim, ERR_MSTR_ACK_TIMEOUT);
        FAULT_MSTR_STUCK_HIGH: check_fence(victim, ERR_MSTR_ACK_STUCK);
        FAULT_UPD_STUCK_HIGH: check_fence(victim, ERR_UPD_ACK_STUCK);
        default: begin
          logic [31:0] data;
          if (vif.fenced[victim]) tb_fail("refused updates fenced the subchannel");
          read_field(victim, PageFenceCount, data);
          if (data[15:0] != 0) tb_fail($sformatf("fence count %0d after refusals", data[15:0]));
          $display("victim: %0d update requests withdrawn, %0d refusals counted", withdrawn,
                   faulty.refusal_count[victim]);
          if (withdrawn == 0) tb_fail("no update request was refused");
          if (faulty.refusal_count[victim] < withdrawn_at_read[victim][0] ||
              faulty.refusal_count[victim] > withdrawn_at_read[victim][1])
            tb_fail($sformatf("%0d refusals counted for %0d to %0d withdrawn requests",
                              faulty.refusal_count[victim], withdrawn_at_read[victim][0],
                              withdrawn_at_read[victim][1]));
        end
      endcase

      if (fault == FAULT_UPD_STUCK_LOW) begin
        int unsigned late;
        late = 0;
        foreach (faulty.writes[victim][i])
          if (faulty.writes[victim][i].tracking &&
              faulty.writes[victim][i].cycle > faulty.start_cycle + MeasureCycles / 4 + 64)
            late++;
        if (late != 0) tb_fail($sformatf("%0d tracking writes while every window was refused",
                                         late));
      end

      if (fault == FAULT_UPD_REFUSED_LONG) begin
        int unsigned after;
        after = 0;
        foreach (faulty.writes[victim][i])
          if (faulty.writes[victim][i].tracking && faulty.writes[victim][i].cycle > regrant_cycle)
            after++;
        $display("victim: read DQS %0d steps off when windows came back, %0d after, %0d tracking writes since, first slice of the retrain %0d cycles after its submit",
                 refused_error, worst_dqs_error(victim), after, retrain_first_wait);
        if (!refused_moves_held) tb_fail("tracking writes while windows were refused");
        if (refused_error < 2) tb_fail("refused stretch too short to build up a lag");
        if (worst_dqs_error(victim) > 2)
          tb_fail($sformatf("read DQS still %0d steps off after the windows came back",
                            worst_dqs_error(victim)));
        if (retrain_first_wait > 1000)
          tb_fail($sformatf("retrain waited %0d cycles for its first slice behind refused updates",
                            retrain_first_wait));
      end
    endtask

    // Recovery after the acknowledge falls in the middle of a read-centering sweep
    task test_recover(bit with_job);
      logic [31:0] data;
      longint start;
      longint cleared;
      int unsigned victim;
      int unsigned rises;
      int unsigned scratch_left;
      int unsigned recover_time;
      monitor.cycle_budget = 600000;
      choose_addresses();
      set_backpressure(urange(60, 95), urange(60, 95));
      victim = pick_victim();
      focus = victim;
      recover_time = urange(32, 128);
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageRecoverTime), recover_time);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);

      // a first job commits every read DQ code of rank 0
      submit(victim, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      for (int d = 0; d < num_bits; d++) begin
        apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
        if (!data[8]) tb_fail($sformatf("dq %0d not committed by the first job", d));
        committed[d] = data[7:0];
      end

      // the second one loses its window in its third slice
      drop_in_slice(victim, 3, "second", rises);
      check_fence(victim, ERR_MSTR_ACK_DROP);
      read_field(victim, PageStatus, data);
      if (!data[StDirty]) tb_fail($sformatf("dirty record cleared by the fence, status 0x%08h",
                                            data));
      scratch_left = 0;
      for (int d = 0; d < num_bits; d++)
        if (plants[victim].phy_code(0, d / BitsPerNibble, d % BitsPerNibble, DLY_RD_DQ) !=
            int'(committed[d]))
          scratch_left++;
      $display("fenced with %0d scratch codes in the PHY, training mode %0d", scratch_left,
               plants[victim].in_training(0));
      if (scratch_left == 0) tb_fail("the lost window left no scratch code, nothing to clean");

      // firmware recovers while the controller still misbehaves
      mstr_mc[victim].chaos_pct = 30;
      upd_mc[victim].chaos_pct = 30;
      mstr_mc[victim].mode = MC_CHAOS;
      upd_mc[victim].mode = MC_CHAOS;
      apb.write(page_addr(victim, PageCtrl), 32'h101);
      ticks(urange(1000, 3000));
      if (!vif.fenced[victim]) tb_fail("fence cleared while the acknowledges still toggled");
      mstr_mc[victim].mode = MC_GOOD;
      upd_mc[victim].mode = MC_GOOD;
      for (int d = 0; d < num_bits; d++) restored[d] = 1'b0;
      restored_count = 0;
      cleanup_bad_writes = 0;
      cleanup_error = "";
      watch_cleanup = 1'b1;
      start = now;
      while (vif.fenced[victim]) begin
        tick();
        if (now - start > 4000) tb_fail("fence not cleared after the acknowledges settled");
      end
      cleared = now;
      $display("fence cleared %0d cycles after the last acknowledge high, recover time %0d",
               cleared - last_ack_high, recover_time);
      if (cleared - last_ack_high < recover_time)
        tb_fail($sformatf("fence cleared %0d cycles after the last acknowledge, recover time %0d",
                          cleared - last_ack_high, recover_time));
      if (with_job) submit(victim, MaxRanks'(1));

      // recovery is not complete before the cleanup; the first window cleans by itself
      rises = mstr_rise_count[victim];
      window_closed = 1'b0;
      fork
        begin
          while (!(mstr_rise_count[victim] > rises && !vif.phymstr_req[victim] &&
                   !vif.phymstr_ack[victim]))
            tick();
          for (int d = 0; d < num_bits; d++)
            window_end_code[d] = plants[victim].phy_code(0, d / BitsPerNibble,
                                                         d % BitsPerNibble, DLY_RD_DQ);
          window_in_training = plants[victim].in_training(0);
          window_closed = 1'b1;
        end
      join_none
      start = now;
      forever begin
        read_field(victim, PageStatus, data);
        if (!data[StDirty] && !data[StFenced] && restored_count < num_bits)
          tb_fail($sformatf("status 0x%08h reports recovery with %0d of %0d codes restored",
                            data, restored_count, num_bits));
        if (window_closed) break;
        if (now - start > 60000) tb_fail("no PHY-master window after recovery");
      end
      watch_cleanup = 1'b0;
      if (cleanup_error != "") tb_fail(cleanup_error);
      if (restored_count < num_bits)
        tb_fail($sformatf("first window after recovery restored %0d of %0d read DQ codes",
                          restored_count, num_bits));
      for (int d = 0; d < num_bits; d++) begin
        int phy;
        phy = window_end_code[d];
        apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
        if (phy != int'(data[7:0]) || data[7:0] != committed[d])
          tb_fail($sformatf("dq %0d: PHY holds %0d, shadow %0d, committed %0d", d, phy,
                            data[7:0], committed[d]));
      end
      if (window_in_training) tb_fail("DRAM left in read training mode by the cleanup window");
      read_field(victim, PageStatus, data);
      $display("cleanup window done %0d cycles after the fence cleared, status 0x%08h",
               now - cleared, data);

      if (with_job) begin
        wait_jobs(MaxSubch'(1 << victim), 2, 200000);
      end else begin
        rises = mstr_rise_count[victim];
        ticks(20000);
        if (mstr_rise_count[victim] != rises)
          tb_fail("PHY-master windows after the cleanup with no job");
      end
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced])
        tb_fail($sformatf("status 0x%08h at the end", data));
    endtask

    // Late update acknowledges after a withdrawal: inside the response window they are
    // crossed grants, past it they fence
    task test_crossed_grant();
      logic [31:0] data;
      logic [31:0] refusals;
      int unsigned victim;
      int unsigned delays[$];
      int unsigned response_window;
      monitor.cycle_budget = 900000;
      response_window = 8;
      begin_victim_run(90, 90, victim);
      tracking_bring_up(MaxSubch'(1 << victim), 200, 200, 200);
      delays = '{0, 1, 2, response_window + 2};
      foreach (delays[i]) begin
        longint start;
        int unsigned withdrawn;
        int unsigned writes;
        read_field(victim, PageRefusalCount, refusals);
        upd_mc[victim].clear_counts();
        upd_mc[victim].late_delay = delays[i];
        upd_mc[victim].late_hold = 4;
        upd_mc[victim].mode = MC_LATE;
        crossed_writes = 0;
        if (delays[i] > response_window)
          fences.predict(victim, ERR_ACK_UNEXPECTED, REF_UPD_ACK_RISE, 0);
        start = now;
        while (upd_mc[victim].crossed == 0) begin
          tick();
          if (now - start > 200000) tb_fail("no update request to refuse");
        end
        ticks(12);
        upd_mc[victim].mode = MC_GOOD;
        withdrawn = upd_mc[victim].withdrawn;
        $display("acknowledge %0d cycles after the withdrawal: request fell at %0d, acknowledge rose at %0d",
                 delays[i], upd_fall_cycle, upd_ack_rise_cycle);
        if (upd_ack_rise_cycle - upd_fall_cycle != delays[i])
          tb_fail($sformatf("controller model put the acknowledge %0d cycles after the withdrawal, wanted %0d",
                            upd_ack_rise_cycle - upd_fall_cycle, delays[i]));
        if (crossed_writes != 0)
          tb_fail($sformatf("%0d delay writes during a crossed grant", crossed_writes));
        if (delays[i] <= response_window) begin
          ticks(64);
          if (vif.fenced[victim]) tb_fail($sformatf("fenced by a crossed grant at T+%0d",
                                                    delays[i]));
          read_field(victim, PageRefusalCount, data);
          $display("  %0d withdrawn, refusal count %0d to %0d", withdrawn, refusals[15:0],
                   data[15:0]);
          if (data[15:0] != refusals[15:0] + 16'(withdrawn))
            tb_fail($sformatf("refusal count moved by %0d for %0d withdrawals",
                              data[15:0] - refusals[15:0], withdrawn));
        end else begin
          start = now;
          while (!vif.fenced[victim]) begin
            tick();
            if (now - start > FenceBound) tb_fail("acknowledge past the response window did not fence");
          end
          check_fence(victim, ERR_ACK_UNEXPECTED);
        end
      end
    endtask

    // Ready low at the port while the acknowledge falls under a waiting write
    task test_backpressure_r11();
      longint start;
      int unsigned victim;
      int unsigned held;
      int unsigned writes_before;
      monitor.cycle_budget = 400000;
      begin_victim_run(90, 80, victim);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);
      apb.write(page_addr(victim, PageCtrl), 32'h1);
      enable_engine();
      wait_clean(MaxSubch'(1 << victim), 60000);
      submit(victim, MaxRanks'(1));

      // a sequencer write of the victim waiting at the port in its second slice
      start = now;
      while (!(mstr_rise_count[victim] >= 2 && vif.phymstr_ack[victim] && vif.dly_valid &&
               vif.dly_write.subch == victim)) begin
        tick();
        if (now - start > 100000) tb_fail("no delay write in a second slice");
      end
      dly_ready_force = 1;
      held = urange(2, 6);
      ticks(held);
      if (!vif.dly_valid) tb_fail("delay write gone while ready was low");
      writes_before = plants[victim].delay_writes;

      // acknowledge low and ready high in the same cycle
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      mstr_mc[victim].drop_now = 1'b1;
      dly_ready_force = 2;
      tick();
      if (vif.phymstr_ack[victim]) tb_fail("acknowledge did not fall");
      if (!vif.dly_ready) tb_fail("ready did not rise with the acknowledge fall");
      if (vif.dly_valid && vif.dly_write.subch == victim)
        tb_fail("delay valid high in the cycle the acknowledge fell");
      ticks(4);
      dly_ready_force = 0;
      if (plants[victim].delay_writes != writes_before)
        tb_fail($sformatf("%0d delay writes reached the PHY after the acknowledge fell",
                          plants[victim].delay_writes - writes_before));
      start = now;
      while (!vif.fenced[victim]) begin
        tick();
        if (now - start > FenceBound) tb_fail("no fence for the early fall");
      end
      check_fence(victim, ERR_MSTR_ACK_DROP);
      ticks(2000);
      $display("write held %0d cycles with ready low, dropped with the window", held);
    endtask

    // All eight retraining at once, at equal weights or at weights 2,1,1,1,1,1,1,1.
    // Both runs meet the fairness rule: quantum unit 128 (equal) or 400 (the widest
    // unequal set of its form), a minimum slice of 128 and a data timeout that keeps a
    // code step within that minimum.
    task test_fairness(bit weighted = 1'b0);
      longint start;
      monitor.cycle_budget = 60000 + 200000 + FairWindow + FairExtra + 200000;
      plain_share_start();
      for (int s = 0; s < MaxSubch; s++) fair_weight[s] = weighted ? ((s == 0) ? 2 : 1) : 4;
      apb.write(GlbQuantum, weighted ? 32'd400 : 32'd128);
      apb.write(GlbSliceMin, 32'd128);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageWeight), fair_weight[s]);
        apb.write(page_addr(s, PageDataTimeout), 32'd24);
      end
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);
      grant_check.active = 1'b1;
      measure_shares(1, start);
      report_fairness(start);
    endtask

    // Plain read-centering eyes and tables on every page, with the grant model started.
    // The short data timeout of these runs needs every read command taken at once.
    task plain_share_start();
      choose_addresses();
      set_backpressure(100, 90);
      focus = 0;
      start_run(0);
      grant_check_start();
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
    endtask

    // Jobs kept in hand while the shares are measured: a kind mask per page, run on rank 0
    logic [NumKinds-1:0] fair_kinds[MaxSubch];
    bit fair_keep_full;

    task fair_submit(int unsigned subch);
      apb.write(page_addr(subch, PageJobInitial), {20'h0, 4'h1, 1'b0, 7'(fair_kinds[subch])});
    endtask

    // Every page retraining without a break while the shares are measured over sliding
    // windows, from the cycle every page has had a slice (`start`) for FairExtra windows.
    // Each page starts with `depth` jobs, and each finished job is replaced at once. With
    // fair_keep_full set, every poll tops the initial queue up to two entries instead, so
    // that a page whose jobs end inside a slice always has the next one queued.
    task measure_shares(int unsigned depth, output longint start);
      logic [31:0] data;
      logic [31:0] status;
      longint end_cycle;
      occupancy = new[FairWindow];
      fair_head = 0;
      fair_samples = 0;
      worst_share_error = 0.0;
      largest_wait = 0;
      for (int s = 0; s < MaxSubch; s++) begin
        worst_rel_error[s] = 0.0;
        worst_rel_cycle[s] = -1;
        share_cycles[s] = 0;
        job_active[s] = 1'b0;
        wait_start[s] = -1;
      end
      for (int s = 0; s < num_subch; s++) begin
        repeat (depth) fair_submit(s);
        job_active[s] = 1'b1;
        wait_start[s] = now;
      end

      // every subchannel has had its first slice before the shares count
      start = now;
      while (1) begin
        bit all_started;
        all_started = 1'b1;
        for (int s = 0; s < num_subch; s++) if (mstr_rise_count[s] == 0) all_started = 1'b0;
        if (all_started) break;
        tick();
        if (now - start > 100000) tb_fail("not every subchannel got a slice");
      end
      fair_on = 1'b1;
      start = now;
      end_cycle = now + FairWindow + FairExtra;

      // replace each job as it completes
      while (now < end_cycle) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < num_subch; s++) begin
          if (data[s]) begin
            job_active[s] = 1'b0;
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            if (!fair_keep_full) fair_submit(s);
            job_active[s] = 1'b1;
            wait_start[s] = now;
          end
          if (fair_keep_full) begin
            read_field(s, PageStatus, status);
            for (int level = int'(status[9:8]); level < 2; level++) fair_submit(s);
          end
        end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(32);
      end
      fair_on = 1'b0;
    endtask

    // Model of grants, fed the APB writes at the falling edge, where a completing
    // access still shows pready
    task grant_check_start();
      grant_check = new(num_subch);
      grant_check.num_nibbles = num_nibbles;
      grant_check.reset_release = run_origin;
      grant_check.trace = $test$plusargs("grant_trace");
      fork
        forever begin
          @(negedge apb.vif.clk);
          grant_check.on_apb(apb.vif.psel, apb.vif.penable, apb.vif.pwrite, apb.vif.paddr,
                             apb.vif.pwdata, apb.vif.pstrb, apb.vif.pready, apb.vif.pslverr);
        end
      join_none
    endtask

    // Shares relative to each weight's share, waits and grants, one line per figure
    task report_fairness(longint start);
      logic [31:0] data;
      $display("shares measured over %0d cycles (%0d windows of %0d cycles, one a cycle)",
               now - start, FairExtra + 1, FairWindow);
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageJobCount, data);
        $display("FAIR_SHARE subch=%0d weight=%0d target=%0.4f worst_rel_error=%0.4f window_end=%0d jobs=%0d last_window_cycles=%0d",
                 s, fair_weight[s], fair_share(s), worst_rel_error[s],
                 worst_rel_cycle[s] - start, data[15:0], share_cycles[s]);
      end
      $display("FAIR_WORST rel_error=%0.4f subch=%0d window_end=%0d tolerance=%0.2f",
               worst_share_error, worst_share_subch, worst_share_cycle - start, FairTolerance);
      $display("JOB_WAIT largest=%0d subch=%0d bound=%0d", largest_wait, largest_wait_subch,
               WaitBound);
      if (grant_check != null) grant_check.report("fairness");
      if (worst_share_error > FairTolerance)
        tb_fail($sformatf("share of subch %0d off its weight's share by %0.4f of that share",
                          worst_share_subch, worst_share_error));
      if (largest_wait > WaitBound)
        tb_fail($sformatf("subch %0d job waited %0d cycles for the engine", largest_wait_subch,
                          largest_wait));
    endtask

    // An engine enable with an enabled page whose quantum is too short is refused
    task test_enable_refused();
      logic [31:0] data;
      int unsigned needed;
      int unsigned rises;
      monitor.cycle_budget = 200000;
      focus = 0;
      choose_addresses();
      start_run(0);
      apb.write(GlbReleaseAllow, 32'd64);
      apb.write(GlbSliceMin, 32'd256);
      apb.write(GlbPortStall, 32'd16);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'd200, 4'h0, 12'd200});
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      // acknowledge timeout, minimum slice and the overrun margin of 16 + PORT_STALL
      needed = 200 + 256 + 16 + 16;

      // weight 4 at a unit one short, then at the limit
      apb.write(GlbQuantum, (needed + 3) / 4 - 1);
      rises = mstr_rise_count[0];
      apb.expect_error(1'b1, GlbCtrl, 32'h1, 4'hF);
      apb.check(GlbCtrl, 32'h1, 32'h0, "CTRL after a refused enable");
      ticks(2000);
      for (int s = 0; s < num_subch; s++)
        if (mstr_rise_count[s] != 0) tb_fail($sformatf("subch %0d requested after a refused enable",
                                                       s));

      // a short quantum on one page alone is enough, on a disabled page it is not
      apb.write(GlbQuantum, 32'd256);
      apb.write(page_addr(num_subch - 1, PageWeight), 32'd1);
      apb.expect_error(1'b1, GlbCtrl, 32'h1, 4'hF);
      apb.check(GlbCtrl, 32'h1, 32'h0, "CTRL after a refused enable");
      apb.write(page_addr(num_subch - 1, PageCtrl), 32'h0);
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "CTRL after an accepted enable");
      apb.write(GlbCtrl, 32'h0);
      apb.write(page_addr(num_subch - 1, PageWeight), 32'd4);
      apb.write(page_addr(num_subch - 1, PageCtrl), 32'h1);

      // a unit that makes the quantum exactly the sum is accepted
      apb.write(GlbQuantum, needed / 4);
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "CTRL with the quantum at the sum");
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // Write-drift table: start the oscillator, read both count bytes, stop it
    task program_drift_table();
      int unsigned free_index[$];
      int unsigned stop_index;
      int unsigned entry;
      tables_begin();
      for (int i = 24; i < 32; i++) if (i != setup.exit_index) free_index.push_back(i);
      osc_index = free_index[0];
      osc_low_index = free_index[1];
      osc_high_index = free_index[2];
      stop_index = free_index[3];
      osc_addr = 8'd251;
      osc_low_addr = 8'd252;
      osc_high_addr = 8'd253;
      for (int s = 0; s < num_subch; s++)
        for (int r = 0; r < num_ranks; r++) begin
          plants[s].mr[r][osc_low_addr] = 8'(plants[s].rng.next());
          plants[s].mr[r][osc_high_addr] = 8'(plants[s].rng.next());
        end
      apb.write(mr_addr(osc_index), {16'h0, 8'h01, osc_addr});
      apb.write(mr_addr(osc_low_index), {16'h0, 8'h00, osc_low_addr});
      apb.write(mr_addr(osc_high_index), {16'h0, 8'h00, osc_high_addr});
      apb.write(mr_addr(stop_index), {16'h0, 8'h00, osc_addr});
      entry = 0;
      write_step(KIND_WR_DRIFT, entry++, step_mrw(osc_index, setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_mrr(osc_low_index, MRR_TO_OSC_LOW, setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_mrr(osc_high_index, MRR_TO_OSC_HIGH, setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_epilogue());
      write_step(KIND_WR_DRIFT, entry++, step_mrw(stop_index, setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_end());
      drift_table = 1'b1;
      tables_end();
    endtask

    // Read DQ of one rank: kept bits hold the earlier commit, the others the model's center
    task check_commits(int unsigned subch, int unsigned rank, logic [MaxBits-1:0] kept);
      logic [31:0] data;
      for (int d = 0; d < num_bits; d++) begin
        int unsigned nibble;
        int unsigned bit_index;
        int unsigned expected;
        int phy;
        nibble = d / BitsPerNibble;
        bit_index = d % BitsPerNibble;
        apb.read(shadow_addr(subch, rank, nibble, bit_index), data);
        phy = plants[subch].phy_code(rank, nibble, bit_index, DLY_RD_DQ);
        if (kept[d]) begin
          expected = old_code[subch][rank][d];
        end else begin
          eye_t eye;
          string issue;
          eye = tlm.predict(subch, rank, d, issue);
          if (issue != "" || eye.empty) begin
            misses.push_back($sformatf("subch %0d rank %0d dq %0d: no model center, %s passes %s",
                                       subch, rank, d, issue, tlm.pass_string(subch, rank, d)));
            continue;
          end
          expected = eye.center;
        end
        if (data[7:0] != 8'(expected) || !data[8] || phy != int'(expected))
          misses.push_back($sformatf("subch %0d rank %0d dq %0d: shadow 0x%03h, PHY %0d, expected %0d (%s)",
                                     subch, rank, d, data[8:0], phy, expected,
                                     kept[d] ? "kept" : "committed"));
      end
    endtask

    task save_commits(int unsigned subch);
      logic [31:0] data;
      for (int r = 0; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++) begin
          apb.read(shadow_addr(subch, r, d / BitsPerNibble, d % BitsPerNibble), data);
          old_code[subch][r][d] = data[7:0];
        end
    endtask

    // Page registers of a subchannel that nothing should have touched
    task check_untouched(int unsigned subch, int unsigned jobs);
      logic [31:0] data;
      if (vif.fenced[subch]) tb_fail($sformatf("subch %0d fenced", subch));
      read_field(subch, PageError, data);
      if (data[17:0] != 0) tb_fail($sformatf("subch %0d ERROR 0x%05h", subch, data[17:0]));
      read_field(subch, PageErrorInfo, data);
      if (data[17:0] != 0) tb_fail($sformatf("subch %0d ERROR_INFO 0x%05h", subch, data[17:0]));
      read_field(subch, PageFenceCount, data);
      if (data[15:0] != 0) tb_fail($sformatf("subch %0d fence count %0d", subch, data[15:0]));
      read_field(subch, PageJobCount, data);
      if (data[15:0] != 16'(jobs))
        tb_fail($sformatf("subch %0d job count %0d, %0d jobs completed", subch, data[15:0], jobs));
      if (plants[subch].errors != 0)
        tb_fail($sformatf("plant of subch %0d: %s", subch, plants[subch].first_error));
    endtask

    // The expected first-error record of a failed sweep. For a dead lane we take the bit
    // field to be the first empty bit of the nibble, bit 0, since every bit is empty.
    function logic [17:0] expected_error_info(err_cause_e cause, train_kind_e kind,
                                              int unsigned rank, int unsigned nibble,
                                              int unsigned bit_index);
      logic [17:0] info;
      info = '0;
      info[3:0] = 4'(cause);
      info[6:4] = 3'(kind);
      info[9:8] = 2'(rank);
      info[15:12] = 4'(nibble);
      info[17:16] = (cause == ERR_DEAD_LANE) ? 2'd0 : 2'(bit_index);
      return info;
    endfunction

    // A read-centering job on a subchannel whose bit, or whole nibble, has no passing code,
    // beside a healthy job on the next subchannel
    task test_empty_eye(bit whole_nibble);
      logic [31:0] data;
      logic [MaxBits-1:0] kept;
      logic [MaxRanks-1:0] all_ranks;
      err_cause_e cause;
      run_record rec;
      longint start;
      longint latency;
      int unsigned victim;
      int unsigned bystander;
      int unsigned bad_nibble;
      int unsigned bad_bit;
      int unsigned shift;
      int unsigned late_writes;
      int unsigned other_rank_writes;
      monitor.cycle_budget = 900000;
      choose_addresses();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      bystander = (victim + 1) % num_subch;
      focus = victim;
      all_ranks = MaxRanks'((1 << num_ranks) - 1);
      cause = whole_nibble ? ERR_DEAD_LANE : ERR_EMPTY_EYE;
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h7);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);

      // a first job commits every code of every rank
      tlm.job_begin(victim);
      submit(victim, all_ranks);
      wait_jobs(MaxSubch'(1 << victim), 1, 300000);
      for (int r = 0; r < num_ranks; r++) check_commits(victim, r, '0);
      report_misses("first job");
      save_commits(victim);
      apb.write(page_addr(victim, PageIrqStatus), 32'h7);

      // rank 0 loses its bit or nibble, every other eye moves a few codes
      bad_nibble = urange(0, num_nibbles - 1);
      bad_bit = urange(0, BitsPerNibble - 1);
      shift = urange(2, 4);
      kept = '0;
      for (int r = 0; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++)
          plants[victim].eye_center[r][d] = (plants[victim].eye_center[r][d] + shift) %
                                            num_codes;
      for (int b = 0; b < BitsPerNibble; b++) begin
        if (whole_nibble || b == bad_bit) begin
          set_eye(victim, 0, bad_nibble * BitsPerNibble + b, 0, -1, 1'b0);
          kept[bad_nibble * BitsPerNibble + b] = 1'b1;
        end
      end
      $display("victim subch %0d rank 0 nibble %0d %s, eyes moved by %0d, bystander subch %0d",
               victim, bad_nibble,
               whole_nibble ? "dead" : $sformatf("bit %0d empty", bad_bit), shift, bystander);

      tlm.job_begin(victim);
      if (bystander != victim) tlm.job_begin(bystander);
      rec = new();
      record = rec;
      fences.predict(victim, cause, REF_MSTR_ACK_FALL, 0);
      submit(victim, all_ranks);
      if (bystander != victim) submit(bystander, all_ranks);
      start = now;
      while (!vif.fenced[victim]) begin
        tick();
        if (now - start > 300000) tb_fail("no fence within 300000 cycles of the second job");
      end
      latency = fences.latency(victim);
      $display("fenced %0d cycles after the acknowledge fell, %0d cycles after the submit",
               latency, now - start);
      if (latency < 1 || latency > 1 + FenceFlagLatency)
        tb_fail($sformatf("fence flag %0d cycles after the acknowledge fell, expected 1 to %0d",
                          latency, 1 + FenceFlagLatency));
      if (bystander != victim) wait_jobs(MaxSubch'(1 << bystander), 1, 300000);
      ticks(2000);
      record = null;

      // the victim's page
      check_fence(victim, cause);
      read_field(victim, PageError, data);
      if (data[17:0] != 18'(1 << cause))
        tb_fail($sformatf("ERROR 0x%05h, expected only cause %s", data[17:0], cause.name()));
      read_field(victim, PageErrorInfo, data);
      if (data[17:0] != expected_error_info(cause, KIND_RD_CENTER, 0, bad_nibble, bad_bit))
        tb_fail($sformatf("ERROR_INFO 0x%05h, expected 0x%05h", data[17:0],
                          expected_error_info(cause, KIND_RD_CENTER, 0, bad_nibble, bad_bit)));
      read_field(victim, PageIrqStatus, data);
      if (data[2:0] != 3'b101)
        tb_fail($sformatf("IRQ_STATUS 0x%0h after the failed job, expected fence and error only",
                          data[2:0]));
      if (!vif.irq[victim]) tb_fail("interrupt not raised for the fence");
      read_field(victim, PageJobCount, data);
      if (data[15:0] != 16'd1)
        tb_fail($sformatf("job count %0d, one job completed and one failed", data[15:0]));
      read_field(victim, PageStatus, data);
      if (data[StBusy] || data[StDirty])
        tb_fail($sformatf("status 0x%08h after restore and epilogue in the window", data));

      // the PHY and the DRAM after restore and epilogue, nothing after the fence
      if (plants[victim].in_training(0)) tb_fail("rank 0 left in read training mode");
      for (int b = 0; b < 32; b++)
        if (plants[victim].bank_open[0][b]) tb_fail($sformatf("bank %0d of rank 0 left open", b));
      late_writes = 0;
      other_rank_writes = 0;
      foreach (rec.writes[victim][i]) begin
        if (rec.writes[victim][i].cycle >= fences.fence_cycle[victim]) late_writes++;
        if (rec.writes[victim][i].rank != 0) other_rank_writes++;
      end
      if (late_writes != 0) tb_fail($sformatf("%0d delay writes after the fence", late_writes));
      if (other_rank_writes != 0)
        tb_fail($sformatf("%0d delay writes to later ranks after the job stopped on rank 0",
                          other_rank_writes));
      check_commits(victim, 0, kept);
      for (int r = 1; r < num_ranks; r++) check_commits(victim, r, '1);

      // everyone else
      if (bystander != victim) begin
        for (int r = 0; r < num_ranks; r++) check_commits(bystander, r, '0);
        check_untouched(bystander, 1);
      end
      for (int s = 0; s < num_subch; s++) begin
        if (s != victim && s != bystander) begin
          check_untouched(s, 0);
          read_field(s, PageIrqStatus, data);
          if (data[2:0] != 0) tb_fail($sformatf("subch %0d IRQ_STATUS 0x%0h", s, data[2:0]));
        end
      end
      report_misses(whole_nibble ? "dead nibble" : "empty eye");
    endtask

    // Training kind of a command of the read-centering or write-drift table, -1 for neither
    function int table_kind(cmd_t cmd);
      if (cmd.kind == CMD_ACT || cmd.kind == CMD_RD || cmd.kind == CMD_PRE) return KIND_RD_CENTER;
      if (cmd.kind == CMD_MRR) return KIND_WR_DRIFT;
      if (cmd.kind == CMD_MRW && cmd.mr_addr == osc_addr) return KIND_WR_DRIFT;
      if (cmd.kind == CMD_MRW && (cmd.mr_addr == rtm_address || cmd.mr_addr == pattern_low_address ||
                                  cmd.mr_addr == pattern_high_address))
        return KIND_RD_CENTER;
      return -1;
    endfunction

    function bit is_mrw(cmd_t cmd, byte unsigned address, byte unsigned value);
      return cmd.kind == CMD_MRW && cmd.mr_addr == address && cmd.mr_data == value;
    endfunction

    // One run of a kind on a rank inside one window must open with the prologue and
    // close with the epilogue
    function string segment_issue(int unsigned first, int unsigned last);
      cmd_t cmd[$];
      int kind;
      for (int i = first; i <= last; i++) cmd.push_back(captured_cmds[i]);
      kind = table_kind(cmd[0]);
      if (kind == KIND_RD_CENTER) begin
        if (cmd.size() < 6) return $sformatf("%0d commands", cmd.size());
        if (!is_mrw(cmd[0], rtm_address, 8'h01) ||
            !is_mrw(cmd[1], pattern_low_address, setup.pattern[7:0]) ||
            !is_mrw(cmd[2], pattern_high_address, setup.pattern[15:8]) ||
            cmd[3].kind != CMD_ACT || cmd[3].bank != 5'(setup.bank) ||
            cmd[3].row != 18'(setup.row))
          return "does not open with the read-centering prologue";
        if (!(cmd[cmd.size() - 2].kind == CMD_PRE && cmd[cmd.size() - 2].all_banks) ||
            !is_mrw(cmd[cmd.size() - 1], rtm_address, 8'h00))
          return "does not close with the read-centering epilogue";
        for (int i = 4; i < cmd.size() - 2; i++)
          if (cmd[i].kind != CMD_RD) return $sformatf("%s inside the sweep", cmd[i].kind.name());
      end else begin
        if (cmd.size() != 4 || !is_mrw(cmd[0], osc_addr, 8'h01) || cmd[1].kind != CMD_MRR ||
            cmd[1].mr_addr != osc_low_addr || cmd[2].kind != CMD_MRR ||
            cmd[2].mr_addr != osc_high_addr || !is_mrw(cmd[3], osc_addr, 8'h00))
          return $sformatf("%0d commands, not the write-drift table", cmd.size());
      end
      return "";
    endfunction

    // Write drift and read centering over every rank: kinds in their fixed order, ranks
    // ascending, and each kind's prologue and epilogue on each rank
    task test_kinds_order();
      logic [31:0] data;
      logic [MaxRanks-1:0] all_ranks;
      run_record rec;
      int unsigned victim;
      int unsigned first;
      int unsigned segments[NumKinds][MaxRanks];
      int previous_key;
      int last_write_rank;
      longint last_write_cycle;
      longint first_drift_cycle;
      monitor.cycle_budget = 700000;
      choose_addresses();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      all_ranks = MaxRanks'((1 << num_ranks) - 1);
      start_run(0);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      program_drift_table();
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);
      apb.write(page_addr(victim, PageDataTimeout), 32'd128);
      apb.write(page_addr(victim, PageIrqEnable), 32'h2);
      apb.write(page_addr(victim, PageCtrl), 32'h1);
      enable_engine();
      wait_clean(MaxSubch'(1 << victim), 60000);
      wait_first_windows(MaxSubch'(1 << victim), 60000);
      if (cleanup_issue(victim) != "") tb_fail(cleanup_issue(victim));

      tlm.job_begin(victim);
      rec = new();
      record = rec;
      captured_cmds.delete();
      captured_cycles.delete();
      captured_windows.delete();
      capture_cmds = 1'b1;
      apb.write(page_addr(victim, PageJobInitial),
                {20'h0, all_ranks, 1'b0, 7'((1 << KIND_RD_CENTER) | (1 << KIND_WR_DRIFT))});
      wait_jobs(MaxSubch'(1 << victim), 1, 400000);
      ticks(200);
      capture_cmds = 1'b0;
      record = null;
      $display("job done: %0d commands in %0d windows, %0d delay writes",
               captured_cmds.size(), mstr_rise_count[victim], rec.writes[victim].size());
      if (captured_cmds.size() == 0) tb_fail("no command captured");

      // segments and their order
      foreach (segments[k, r]) segments[k][r] = 0;
      previous_key = -1;
      first = 0;
      for (int i = 0; i < captured_cmds.size(); i++) begin
        int kind;
        int key;
        kind = table_kind(captured_cmds[i]);
        if (kind < 0)
          tb_fail($sformatf("cycle %0d: %s MR 0x%02h belongs to no programmed table",
                            captured_cycles[i], captured_cmds[i].kind.name(),
                            captured_cmds[i].mr_addr));
        key = kind * MaxRanks + captured_cmds[i].rank;
        if (key < previous_key)
          tb_fail($sformatf("cycle %0d: %s of kind %0d rank %0d after kind %0d rank %0d",
                            captured_cycles[i], captured_cmds[i].kind.name(), kind,
                            captured_cmds[i].rank, previous_key / MaxRanks,
                            previous_key % MaxRanks));
        if (i == captured_cmds.size() - 1 || captured_windows[i + 1] != captured_windows[i] ||
            table_kind(captured_cmds[i + 1]) != kind ||
            captured_cmds[i + 1].rank != captured_cmds[i].rank) begin
          string issue;
          issue = segment_issue(first, i);
          if (issue != "")
            tb_fail($sformatf("window %0d, kind %0d rank %0d, cycles %0d to %0d: %s",
                              captured_windows[i], kind, captured_cmds[i].rank,
                              captured_cycles[first], captured_cycles[i], issue));
          segments[kind][captured_cmds[i].rank]++;
          first = i + 1;
        end
        previous_key = key;
      end
      for (int r = 0; r < num_ranks; r++) begin
        $display("rank %0d: %0d read-centering runs, %0d write-drift runs", r,
                 segments[KIND_RD_CENTER][r], segments[KIND_WR_DRIFT][r]);
        if (segments[KIND_RD_CENTER][r] == 0 || segments[KIND_WR_DRIFT][r] != 1)
          tb_fail($sformatf("rank %0d ran read centering %0d times and write drift %0d times",
                            r, segments[KIND_RD_CENTER][r], segments[KIND_WR_DRIFT][r]));
      end

      // delay writes: read DQ only, ranks ascending, all before the write-drift kind
      last_write_rank = 0;
      last_write_cycle = -1;
      foreach (rec.writes[victim][i]) begin
        port_write_t write;
        write = rec.writes[victim][i];
        if (write.field != DLY_RD_DQ)
          tb_fail($sformatf("cycle %0d: delay write of field %s", write.cycle, write.field.name()));
        if (int'(write.rank) < last_write_rank)
          tb_fail($sformatf("cycle %0d: delay write to rank %0d after one to rank %0d",
                            write.cycle, write.rank, last_write_rank));
        last_write_rank = write.rank;
        last_write_cycle = write.cycle;
      end
      first_drift_cycle = -1;
      foreach (captured_cmds[i])
        if (first_drift_cycle < 0 && table_kind(captured_cmds[i]) == KIND_WR_DRIFT)
          first_drift_cycle = captured_cycles[i];
      if (last_write_cycle > first_drift_cycle)
        tb_fail($sformatf("read DQ write at cycle %0d after write drift began at %0d",
                          last_write_cycle, first_drift_cycle));

      for (int r = 0; r < num_ranks; r++) check_commits(victim, r, '0);
      check_untouched(victim, 1);
      read_field(victim, PageStatus, data);
      if (data[StBusy] || data[StDirty] || !data[StTrained])
        tb_fail($sformatf("status 0x%08h after the job", data));
      report_misses("read centering inside a two-kind job");
    endtask

    // A controller that stops acknowledging, at an acknowledge timeout of 2, withdraws the
    // first window of a read centering job while its pass start is still under way. The
    // page must be fenced for the timeout with nothing transferred, and stay so quietly.
    task test_ack_lost_in_pass_start();
      logic [31:0] data;
      int unsigned victim;
      int unsigned rises;
      int unsigned transfers;
      longint start;
      monitor.cycle_budget = 100000;
      begin_victim_run(100, 100, victim);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);

      // the cleanup window after reset at the reset timeouts, then an acknowledge timeout
      // of 2 with a controller that never acknowledges
      enable_one_page(victim, 4096, 32, 16);
      mstr_mc[victim].mode = MC_STICK_LOW;
      apb.write(page_addr(victim, PageMstrTimeout), {4'h0, 12'd32, 4'h0, 12'd2});
      apb.check(page_addr(victim, PageMstrTimeout), 32'h0FFF_0FFF, {4'h0, 12'd32, 4'h0, 12'd2},
                "MSTR_TIMEOUT with the engine enabled");
      fences.predict(victim, ERR_MSTR_ACK_TIMEOUT, REF_MSTR_RISE, 2);
      rises = mstr_rise_count[victim];
      submit(victim, MaxRanks'(1));
      start = now;
      transfers = 0;
      while (!vif.fenced[victim] || now - start < 1000) begin
        tick();
        if ((vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == victim) ||
            (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == victim))
          transfers++;
        if (now - start > 4000) tb_fail("page not fenced with the acknowledge never given");
      end
      $display("ACK_LOST requests=%0d fence %0d cycles after the rise", mstr_rise_count[victim] - rises,
               fences.latency(victim));
      if (mstr_rise_count[victim] - rises != 1)
        tb_fail($sformatf("%0d requests before and after the fence", mstr_rise_count[victim] - rises));
      if (!vif.fenced[victim]) tb_fail("fence cleared without a recovery");
      if (vif.phymstr_req[victim] || vif.phyupd_req[victim])
        tb_fail("a request of the fenced page is up");
      if (transfers != 0)
        tb_fail($sformatf("%0d commands and delay writes of a page never granted", transfers));
      check_fence(victim, ERR_MSTR_ACK_TIMEOUT);
      read_field(victim, PageError, data);
      if (data[17:0] != 18'(1 << ERR_MSTR_ACK_TIMEOUT))
        tb_fail($sformatf("ERROR 0x%05h, expected the acknowledge timeout alone", data[17:0]));
    endtask

    task wait_first_windows(logic [MaxSubch-1:0] pages, int unsigned limit);
      longint start;
      start = now;
      for (int s = 0; s < num_subch; s++)
        if (pages[s])
          while (monitor.first_window[s] != 2) begin
            tick();
            if (now - start > limit)
              tb_fail($sformatf("subch %0d: no closed first window %0d cycles after the enable",
                                s, limit));
          end
    endtask

    // Program every page for the reset cases, tracking on
    task reset_case_setup();
      program_tables(DLY_RD_DQ);
      program_drift_table();
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageCtrl), 32'h3);
      end
    endtask

    // The first window after reset is the cleanup, with a job already queued, and again
    // after a reset in the middle of that job
    task test_reset_first_window();
      logic [31:0] data;
      logic [MaxSubch-1:0] all_pages;
      longint start;
      int unsigned victim;
      int unsigned rises;
      bit left_in_training;
      monitor.cycle_budget = 500000;
      choose_addresses();
      set_backpressure(90, 90);
      victim = pick_victim();
      focus = victim;
      all_pages = MaxSubch'((1 << num_subch) - 1);
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      reset_case_setup();
      submit(victim, MaxRanks'(1));
      enable_engine();
      wait_first_windows(all_pages, 60000);
      for (int s = 0; s < num_subch; s++)
        if (cleanup_issue(s) != "") tb_fail(cleanup_issue(s));
      $display("first windows after reset ran only exit entries, %0d commands on subch %0d",
               monitor.first_window_cmds[victim].size(), victim);

      // reset in the third window of the job
      rises = mstr_rise_count[victim];
      start = now;
      while (mstr_rise_count[victim] < rises + 3 || !vif.phymstr_ack[victim]) begin
        tick();
        if (now - start > 100000) tb_fail("no third window of the job");
      end
      ticks(urange(20, 200));
      left_in_training = plants[victim].in_training(0);
      $display("reset at cycle %0d inside a window, read training mode %0d", now,
               left_in_training);
      vif.rst_n <= 1'b0;
      ticks(urange(16, 40));
      vif.rst_n <= 1'b1;
      tick();
      wait_init_done();
      for (int s = 0; s < num_subch; s++) jobs_expected[s] = 0;
      check_quiet_pages("after a reset in the middle of a job");
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageStatus, data);
        if (!data[StDirty] || data[StFenced] || data[StBusy] || data[StTrained] || data[13:8] != 0)
          tb_fail($sformatf("subch %0d status 0x%08h after reset", s, data));
      end

      // tables are cleared by the reset, so firmware programs them again
      reset_case_setup();
      enable_engine();
      wait_first_windows(all_pages, 60000);
      for (int s = 0; s < num_subch; s++)
        if (cleanup_issue(s) != "") tb_fail(cleanup_issue(s));
      if (plants[victim].in_training(0)) tb_fail("rank 0 still in read training mode");
      for (int b = 0; b < 32; b++)
        if (plants[victim].bank_open[0][b])
          tb_fail($sformatf("bank %0d of rank 0 still open after the cleanup", b));
      ticks(2000);

      // a fresh job runs clean and is counted from zero
      tlm.job_begin(victim);
      submit(victim, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      check_commits(victim, 0, '0);
      check_untouched(victim, 1);
      for (int s = 0; s < num_subch; s++) if (s != victim) check_untouched(s, 0);
      report_misses("read centering after the reset");
    endtask

    // A cleanup after reset much longer than a slice runs one kind and rank at a time over
    // several windows, each inside the slice maximum, and the job queued behind it then runs
    task test_reset_cleanup_pieces();
      int unsigned pre_ranks[$];
      int unsigned windows;
      int unsigned victim;
      int unsigned exit_wait;
      int unsigned expected;
      longint rise;
      longint longest;
      longint start;
      logic [31:0] data;
      bit clean;
      monitor.cycle_budget = 600000;
      choose_addresses();
      victim = pick_victim();
      focus = victim;
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);

      // every other kind closes with a precharge and the exit MRW, 200 cycles each
      exit_wait = 200;
      for (int kind = 0; kind < NumKinds; kind++) begin
        if (kind == KIND_RD_CENTER) continue;
        write_step(kind, 0, step_epilogue());
        write_step(kind, 1, step_cmd(CMD_PRE, 1'b1, 0, 0, exit_wait));
        write_step(kind, 2, step_mrw(setup.exit_index, exit_wait));
        write_step(kind, 3, step_end());
      end
      apb.write(page_addr(victim, PageSliceMax), 32'd1024);
      apb.write(page_addr(victim, PageDataTimeout), 32'd128);
      apb.write(page_addr(victim, PageCtrl), 32'h3);
      tlm.job_begin(victim);
      submit(victim, MaxRanks'(1));
      enable_engine();

      // windows and precharges of the victim until its record is clean
      expected = NumKinds * num_ranks;
      windows = 0;
      longest = 0;
      rise = -1;
      clean = 1'b0;
      start = now;
      fork
        begin
          while (!clean) begin
            @(posedge vif.clk);
            #1;
            if (vif.phymstr_req[victim] && rise < 0) rise = now;
            if (!vif.phymstr_req[victim] && rise >= 0) begin
              windows++;
              if (now - rise > longest) longest = now - rise;
              rise = -1;
            end
            if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == victim &&
                pre_ranks.size() < expected) begin
              if (vif.cmd.kind == CMD_PRE) pre_ranks.push_back(vif.cmd.rank);
              else if (vif.cmd.kind != CMD_MRW)
                tb_fail($sformatf("cycle %0d: %s during the cleanup", now, vif.cmd.kind.name()));
            end
          end
        end
        begin
          wait_clean(MaxSubch'(1 << victim), 200000);
          clean = 1'b1;
        end
      join
      $display("cleanup of %0d pieces in %0d windows, longest %0d cycles, %0d cycles in all",
               pre_ranks.size(), windows, longest, now - start);
      if (pre_ranks.size() != expected)
        tb_fail($sformatf("%0d precharges in the cleanup, expected %0d", pre_ranks.size(),
                          expected));
      foreach (pre_ranks[i])
        if (pre_ranks[i] != i % num_ranks)
          tb_fail($sformatf("cleanup piece %0d on rank %0d, expected rank %0d", i, pre_ranks[i],
                            i % num_ranks));
      if (windows < 2) tb_fail($sformatf("cleanup ran in %0d windows", windows));
      if (longest > 1024) tb_fail($sformatf("cleanup window of %0d cycles", longest));

      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      check_commits(victim, 0, '0);
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced] || !data[StTrained])
        tb_fail($sformatf("status 0x%08h after the job", data));
      report_misses("read centering after a long cleanup");
    endtask

    task run(string name);
      case (name)
        "iso_mstr_stuck_low", "iso_mstr_stuck_high", "iso_upd_stuck_low", "iso_upd_stuck_high",
        "upd_refused_long", "recover_with_job", "recover_no_job", "crossed_grant",
        "backpressure_r11", "fairness_top", "fairness_weighted", "enable_refused", "empty_eye", "dead_nibble_rd",
        "kinds_order", "reset_first_window", "reset_cleanup_pieces", "ack_lost_in_pass_start": begin
          start_observers();
          case (name)
            "iso_mstr_stuck_low": test_isolation(FAULT_MSTR_STUCK_LOW);
            "iso_mstr_stuck_high": test_isolation(FAULT_MSTR_STUCK_HIGH);
            "iso_upd_stuck_low": test_isolation(FAULT_UPD_STUCK_LOW);
            "iso_upd_stuck_high": test_isolation(FAULT_UPD_STUCK_HIGH);
            "upd_refused_long": test_isolation(FAULT_UPD_REFUSED_LONG);
            "recover_with_job": test_recover(1'b1);
            "recover_no_job": test_recover(1'b0);
            "crossed_grant": test_crossed_grant();
            "backpressure_r11": test_backpressure_r11();
            "fairness_top": test_fairness();
            "fairness_weighted": test_fairness(1'b1);
            "empty_eye": test_empty_eye(1'b0);
            "dead_nibble_rd": test_empty_eye(1'b1);
            "kinds_order": test_kinds_order();
            "reset_first_window": test_reset_first_window();
            "reset_cleanup_pieces": test_reset_cleanup_pieces();
            "ack_lost_in_pass_start": test_ack_lost_in_pass_start();
            default: test_enable_refused();
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
