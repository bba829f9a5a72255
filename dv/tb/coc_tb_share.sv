// Engine sharing per share, wait bounds and setting rules

package coc_tb_share_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_train_pkg::*;
  import coc_tb_track_pkg::*;

  // Readings of the specification made here. A different candidate's request rises two
  // cycles after the old acknowledge falls, so a handoff to a subchannel that has been
  // waiting (with no update request of its own) takes exactly that. When the candidate
  // cannot raise its request, the one granted instead is announced from the next cycle,
  // so such a handoff takes one cycle more. Which handoff is which is known only when a
  // subchannel with a job has its update window open at the fall, and only then is the
  // longer figure allowed. A job counts as waiting from its submit, or from the fall of
  // its own acknowledge, to its next request rise.
  localparam int unsigned HandoffCycles = 2;
  localparam int unsigned SubstituteHandoffCycles = 3;
  localparam int unsigned HoldCycles = 24000;
  localparam int unsigned DriftWait = 600;

  // Slice cut under a port stall: budget left at the slice, stall, and where it starts
  localparam int unsigned CutBudget = 600;
  localparam int unsigned CutWindow = 8192;
  localparam int unsigned CutHold = 3000;
  localparam int unsigned CutInto = 200;
  localparam int unsigned StopCases = 6;
  localparam longint StopLimit = 300000;

  // Settings that the Scheduling section's rules read
  typedef struct {
    bit engine_enable;
    int unsigned quantum_unit;
    int unsigned slice_min;
    int unsigned release_allow;
    bit enable[MaxSubch];
    int unsigned weight[MaxSubch];
    int unsigned slice_max[MaxSubch];
    int unsigned ack_timeout[MaxSubch];
    int unsigned release_timeout[MaxSubch];
    int unsigned response_window[MaxSubch];
  } share_settings_t;

  localparam longint WaitTarget = 40000;
  localparam int unsigned StFairnessUnmet = 7;
  localparam longint FairSlack = 13107;

  // Grant rule: for every enabled page, one visit of every other enabled page
  function automatic longint grant_bound_of(share_settings_t cfg, int unsigned subch,
                                            int unsigned subchs);
    longint bound;
    bound = 0;
    for (int j = 0; j < subchs; j++)
      if (cfg.enable[j] && j != subch)
        bound += longint'(cfg.slice_max[j]) + cfg.release_timeout[j] + cfg.response_window[j] +
                 64;
    return bound;
  endfunction

  function automatic string grant_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++)
      if (cfg.enable[s] && grant_bound_of(cfg, s, subchs) > WaitTarget)
        return $sformatf("grant bound of subch %0d is %0d cycles", s,
                         grant_bound_of(cfg, s, subchs));
    return "";
  endfunction

  // No-progress rule: quantum and slice maximum cover acknowledge, minimum slice and allowance,
  // and the clamped quantum covers acknowledge, minimum slice and the 16-cycle overrun margin
  function automatic string progress_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++) begin
      longint needed;
      longint quantum;
      if (!cfg.enable[s]) continue;
      needed = longint'(cfg.ack_timeout[s]) + cfg.slice_min + cfg.release_allow;
      quantum = longint'(cfg.weight[s]) * cfg.quantum_unit;
      if (quantum < needed || cfg.slice_max[s] < needed)
        return $sformatf("subch %0d quantum %0d and slice maximum %0d against %0d", s, quantum,
                         cfg.slice_max[s], needed);
      // one credit must lift the deficit left by any slice to a limit past the acknowledge
      if (quantum > cfg.slice_max[s]) quantum = cfg.slice_max[s];
      if (quantum < longint'(cfg.ack_timeout[s]) + cfg.slice_min + 16)
        return $sformatf("subch %0d clamped quantum %0d below acknowledge timeout %0d, slice_min %0d and 16",
                         s, quantum, cfg.ack_timeout[s], cfg.slice_min);
    end
    return "";
  endfunction

  function automatic longint swing_of(share_settings_t cfg, int unsigned s);
    return longint'(cfg.slice_min) + 32;
  endfunction

  // Time of a visit charged to nobody: the release and the handoff
  function automatic longint uncharged_of(share_settings_t cfg, int unsigned s);
    return longint'(cfg.release_timeout[s]) + cfg.response_window[s] + 8;
  endfunction

  // Fairness rule, page by page; the flag of a page is set when it fails
  function automatic bit fairness_unmet(share_settings_t cfg, int unsigned s, int unsigned subchs);
    longint round;
    longint swings;
    longint uncharged;
    longint quantum;
    if (!cfg.enable[s]) return 1'b0;
    round = 0;
    swings = 0;
    uncharged = 0;
    // a clamped quantum takes its slice maximum each round
    for (int j = 0; j < subchs; j++)
      if (cfg.enable[j]) begin
        quantum = longint'(cfg.weight[j]) * cfg.quantum_unit;
        if (quantum > cfg.slice_max[j]) quantum = cfg.slice_max[j];
        round += quantum + uncharged_of(cfg, j);
        swings += swing_of(cfg, j);
        uncharged += uncharged_of(cfg, j);
      end
    quantum = longint'(cfg.weight[s]) * cfg.quantum_unit;
    if (quantum + swing_of(cfg, s) > cfg.slice_max[s]) return 1'b1;
    return (round - quantum) * (quantum + 2 * swing_of(cfg, s)) +
           quantum * (swings - swing_of(cfg, s) + uncharged) > FairSlack * quantum;
  endfunction

  class tb_share_tests extends tb_track_tests;
    // waits and handoffs seen at the pins
    bit share_watch_on;
    longint share_wait_from[MaxSubch];
    longint share_largest_wait[MaxSubch];
    longint share_ack_fall;
    bit share_fall_sub;
    int unsigned share_last_owner;
    longint share_worst_handoff;
    int unsigned share_handoffs;
    longint share_worst_sub_handoff;
    int unsigned share_sub_handoffs;
    bit share_req_q[MaxSubch];
    bit share_ack_q[MaxSubch];
    int unsigned share_rises[MaxSubch];
    logic [MaxSubch-1:0] share_skip;
    bit share_trace;
    longint share_rise_at[MaxSubch];
    longint share_fall_at[MaxSubch];
    longint ack_latency_min;
    longint ack_latency_max;
    longint release_latency_min;
    longint release_latency_max;
    bit [1:0] share_upd_q[MaxSubch];

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      share_watch_on = 1'b0;
      apb_watch_on = 1'b0;
      apb_waits = 0;
      share_trace = $test$plusargs("share_trace");
    endfunction

    function void share_clear();
      for (int s = 0; s < MaxSubch; s++) begin
        share_wait_from[s] = -1;
        share_largest_wait[s] = 0;
        share_req_q[s] = vif.phymstr_req[s];
        share_ack_q[s] = vif.phymstr_ack[s];
        share_rises[s] = 0;
        share_rise_at[s] = -1;
        share_fall_at[s] = -1;
      end
      share_ack_fall = -1;
      ack_latency_min = 1 << 30;
      ack_latency_max = -1;
      release_latency_min = 1 << 30;
      release_latency_max = -1;
      share_last_owner = 0;
      share_worst_handoff = 0;
      share_handoffs = 0;
      share_worst_sub_handoff = 0;
      share_sub_handoffs = 0;
    endfunction

    // Job waits and handoff gaps, from the model's count of jobs in hand
    function void share_sample();
      bit others_waiting;
      others_waiting = 1'b0;
      for (int s = 0; s < num_subch; s++) begin
        bit req;
        bit ack;
        req = vif.phymstr_req[s];
        ack = vif.phymstr_ack[s];
        // controller latencies: acknowledge rise after the request rise, fall after its fall
        if (req && !share_req_q[s]) share_rise_at[s] = now;
        if (!req && share_req_q[s]) share_fall_at[s] = now;
        if (ack && !share_ack_q[s] && req && share_rise_at[s] >= 0) begin
          if (now - share_rise_at[s] < ack_latency_min) ack_latency_min = now - share_rise_at[s];
          if (now - share_rise_at[s] > ack_latency_max) ack_latency_max = now - share_rise_at[s];
        end
        if (!ack && share_ack_q[s] && !req && share_fall_at[s] >= 0) begin
          if (now - share_fall_at[s] < release_latency_min)
            release_latency_min = now - share_fall_at[s];
          if (now - share_fall_at[s] > release_latency_max)
            release_latency_max = now - share_fall_at[s];
        end
        if (req && !share_req_q[s]) begin
          share_rises[s]++;
          if (share_wait_from[s] >= 0 && !share_skip[s] &&
              now - share_wait_from[s] > share_largest_wait[s])
            share_largest_wait[s] = now - share_wait_from[s];
          share_wait_from[s] = -1;
          if (share_ack_fall >= 0 && s != share_last_owner) begin
            if (share_fall_sub) begin
              share_sub_handoffs++;
              if (now - share_ack_fall > SubstituteHandoffCycles)
                $display("stand-in handoff at cycle %0d to subch %0d after %0d cycles", now, s,
                         now - share_ack_fall);
              if (now - share_ack_fall > share_worst_sub_handoff)
                share_worst_sub_handoff = now - share_ack_fall;
            end else begin
              share_handoffs++;
              if (now - share_ack_fall > HandoffCycles)
                $display("handoff at cycle %0d to subch %0d after %0d cycles", now, s,
                         now - share_ack_fall);
              if (now - share_ack_fall > share_worst_handoff)
                share_worst_handoff = now - share_ack_fall;
            end
          end
          share_ack_fall = -1;
          share_last_owner = s;
        end
        if (grant_check.outstanding[s] == 0) share_wait_from[s] = -1;
        else if (!req && !ack && share_wait_from[s] < 0) share_wait_from[s] = now;
        if (!ack && share_ack_q[s] && !req) begin
          // a handoff counts only when someone else has been waiting since before the fall
          share_ack_fall = -1;
          share_fall_sub = 1'b0;
          for (int k = 0; k < num_subch; k++) begin
            if (k != s && !share_skip[k] && share_wait_from[k] >= 0 &&
                now - share_wait_from[k] > 8)
              share_ack_fall = now;
            if (grant_check.outstanding[k] > 0 && vif.phyupd_req[k] && vif.phyupd_ack[k])
              share_fall_sub = 1'b1;
          end
        end
        if (share_trace && (req != share_req_q[s] || ack != share_ack_q[s] ||
                            vif.phyupd_req[s] != share_upd_q[s][0] ||
                            vif.phyupd_ack[s] != share_upd_q[s][1]))
          $display("pins: cycle %0d subch %0d mstr %b%b upd %b%b irq %b", now, s, req, ack,
                   vif.phyupd_req[s], vif.phyupd_ack[s], vif.irq[s]);
        share_upd_q[s] = {vif.phyupd_ack[s], vif.phyupd_req[s]};
        share_req_q[s] = req;
        share_ack_q[s] = ack;
      end
    endfunction

    // Runs after the observer, so that the grant model has judged a rise first
    task share_watch();
      forever begin
        @(posedge vif.clk);
        #2;
        if (share_watch_on && vif.rst_n) share_sample();
      end
    endtask

    task submit_kind(int unsigned subch, train_kind_e kind, logic [MaxRanks-1:0] ranks);
      apb.write(page_addr(subch, PageJobInitial), {20'h0, ranks, 1'b0, 7'(1 << kind)});
    endtask

    // Write-drift table with a long wait and no delay write: start, wait, read, stop
    task program_quiet_drift_table(int unsigned wait_cycles);
      int unsigned free_index[$];
      int unsigned entry;
      for (int i = 24; i < 32; i++) if (i != setup.exit_index) free_index.push_back(i);
      apb.write(mr_addr(free_index[0]), {16'h0, 8'h01, 8'd251});
      apb.write(mr_addr(free_index[1]), {16'h0, 8'h00, 8'd252});
      apb.write(mr_addr(free_index[2]), {16'h0, 8'h00, 8'd251});
      entry = 0;
      write_step(KIND_WR_DRIFT, entry++, step_mrw(free_index[0], setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_wait(wait_cycles));
      write_step(KIND_WR_DRIFT, entry++, step_mrr(free_index[1], MRR_TO_NONE, setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_epilogue());
      write_step(KIND_WR_DRIFT, entry++, step_mrw(free_index[2], setup.tmrd));
      write_step(KIND_WR_DRIFT, entry++, step_end());
    endtask

    // Resubmit every finished job of the pages in `pages` for `cycles` cycles
    task keep_busy(logic [MaxSubch-1:0] pages, train_kind_e kind, longint cycles);
      logic [31:0] data;
      longint stop;
      stop = now + cycles;
      while (now < stop) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < num_subch; s++)
          if (data[s] && pages[s]) begin
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            submit_kind(s, kind, MaxRanks'(1));
          end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(16);
      end
    endtask

    // The candidate's PHY-update window held open by delay-port backpressure while the
    // others keep the engine busy with jobs that write no delay
    task test_grant_upd_held();
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] others;
      int unsigned victim;
      longint grant_bound;
      longint start;
      longint held_from;
      longint ready_at;
      longint victim_rise;
      int unsigned slice_max;

      monitor.cycle_budget = 600000;
      choose_addresses();
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      pages = MaxSubch'((1 << num_subch) - 1);
      others = pages & ~(MaxSubch'(1) << victim);
      if (num_subch < 3) tb_fail("the test needs at least three subchannels");
      slice_max = 2048;
      start_run(0);
      grant_check_start();

      // read DQS trained on the victim, so that its tracking can move; the others
      // run write-drift jobs with no delay write
      make_dqs_eyes(victim);
      program_tables(DLY_RD_DQS);
      program_quiet_drift_table(DriftWait);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), slice_max);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageTrackGain), {16'h0, 8'd0, 8'd64});
        apb.write(page_addr(s, PageTrackCtrl), {16'd256, 8'h00, 4'd1, 4'd0});
        apb.write(page_addr(s, PageCtrl), (s == victim) ? 32'h3 : 32'h1);
      end
      grant_bound = longint'(num_subch - 1) * (slice_max + 200 + 8 + 64);
      apb.write(GlbCtrl, 32'h1);
      wait_clean(pages, 60000);
      grant_check.active = 1'b1;
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 1, 300000);
      apb.write(page_addr(victim, PageIrqStatus), 32'h2);

      // the victim's phase detector aims far off, so every interval asks for a move
      plants[victim].drift_period = 0;
      for (int n = 0; n < num_nibbles; n++)
        plants[victim].pd_target[n] = plants[victim].phy_code(0, n, 0, DLY_RD_DQS) + 40;

      // the others keep the engine busy
      share_skip = '0;
      share_skip[victim] = 1'b1;
      share_clear();
      share_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) if (others[s]) submit_kind(s, KIND_WR_DRIFT, 1);
      keep_busy(others, KIND_WR_DRIFT, 8000);

      // hold the port as soon as a victim window opens, then give it a job
      start = now;
      while (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim])) begin
        tick();
        if (now - start > 20000) tb_fail("no PHY-update window of the victim in 20000 cycles");
      end
      dly_ready_force = 1;
      held_from = now;
      submit(victim, MaxRanks'(1));
      share_clear();
      keep_busy(others, KIND_WR_DRIFT, HoldCycles);
      if (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim]))
        tb_fail("the victim's update window closed while the port was held");
      if (share_rises[victim] != 0) tb_fail("victim granted while its update window was open");
      for (int s = 0; s < num_subch; s++)
        if (others[s] && share_rises[s] < 3)
          tb_fail($sformatf("subch %0d granted %0d times in %0d cycles with the victim's window held",
                            s, share_rises[s], HoldCycles));
      $display("HELD victim=%0d held_cycles=%0d substitutes=%0d worst_handoff=%0d handoffs=%0d worst_substitute_handoff=%0d substitute_handoffs=%0d",
               victim, now - held_from, grant_check.substitutes, share_worst_handoff,
               share_handoffs, share_worst_sub_handoff, share_sub_handoffs);

      // release: the victim's batch drains and its turn comes at the next free engine
      dly_ready_force = 0;
      start = now;
      while (vif.phyupd_req[victim] || vif.phyupd_ack[victim]) begin
        tick();
        if (now - start > 2000) tb_fail("victim's update window still open 2000 cycles after the release");
      end
      ready_at = now;
      while (!vif.phymstr_req[victim]) begin
        tick();
        if (now - ready_at > grant_bound)
          tb_fail($sformatf("victim not granted %0d cycles after its window closed, bound %0d",
                            now - ready_at, grant_bound));
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      end
      victim_rise = now;
      ticks(2000);

      $display("GRANT_HELD victim_wait=%0d bound=%0d worst_other_wait=%0d worst_handoff=%0d handoff_bound=%0d worst_substitute_handoff=%0d substitute_handoff_bound=%0d",
               victim_rise - ready_at, grant_bound, largest_other_wait(), share_worst_handoff,
               HandoffCycles, share_worst_sub_handoff, SubstituteHandoffCycles);
      grant_check.report("held");
      if (largest_other_wait() > grant_bound)
        tb_fail($sformatf("a subchannel with budget left waited %0d cycles, bound %0d",
                          largest_other_wait(), grant_bound));
      if (share_worst_handoff > HandoffCycles)
        tb_fail($sformatf("the engine stayed free %0d cycles with a subchannel waiting",
                          share_worst_handoff));
      if (share_worst_sub_handoff > SubstituteHandoffCycles)
        tb_fail($sformatf("a handoff past the held candidate took %0d cycles, expected %0d",
                          share_worst_sub_handoff, SubstituteHandoffCycles));
      if (grant_check.substitutes == 0)
        tb_fail("no grant passed over the held candidate");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      share_watch_on = 1'b0;
    endtask

    function longint largest_other_wait();
      longint worst;
      worst = 0;
      for (int s = 0; s < num_subch; s++)
        if (!share_skip[s] && share_largest_wait[s] > worst) worst = share_largest_wait[s];
      return worst;
    endfunction

    // Eight subchannels retraining without a break at the given weights and quantum
    // unit, every share against its weight's share over sliding 262,144-cycle windows
    task test_share(string label, int unsigned weights[MaxSubch], int unsigned unit,
                    int unsigned slice_min = 294);
      share_settings_t cfg;
      logic [31:0] data;
      longint start;
      longint end_cycle;
      tb_tests base;
      // the fairness observer's job flags, hidden here by the budget test's own
      base = this;
      monitor.cycle_budget = 60000 + 200000 + FairWindow + FairExtra + 200000;
      choose_addresses();
      set_backpressure(100, 90);
      focus = 0;
      start_run(0);
      grant_check_start();
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);

      // the register defaults apart from the quantum unit and, where a test needs it, the
      // minimum slice, which covers a code step at this data timeout either way
      cfg.engine_enable = 1'b1;
      cfg.quantum_unit = unit;
      cfg.slice_min = slice_min;
      cfg.release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = s < num_subch;
        cfg.weight[s] = weights[s];
        cfg.slice_max[s] = 4096;
        cfg.ack_timeout[s] = 200;
        cfg.release_timeout[s] = 32;
        cfg.response_window[s] = 8;
        fair_weight[s] = weights[s];
      end
      for (int s = 0; s < num_subch; s++)
        if (fairness_unmet(cfg, s, num_subch))
          tb_fail($sformatf("%s: subch %0d settings outside the fairness rule", label, s));
      if (progress_rule_issue(cfg, num_subch) != "" || grant_rule_issue(cfg, num_subch) != "")
        tb_fail($sformatf("%s: settings outside the rules: %s%s", label,
                          progress_rule_issue(cfg, num_subch), grant_rule_issue(cfg, num_subch)));
      apb.write(GlbQuantum, unit);
      apb.write(GlbSliceMin, cfg.slice_min);
      apb.write(GlbReleaseAllow, cfg.release_allow);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageWeight), weights[s]);
        apb.write(page_addr(s, PageSliceMax), 32'd4096);
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'd32, 4'h0, 12'd200});
        apb.write(page_addr(s, PageDataTimeout), 32'd24);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "engine enable inside the setting rules");
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);
      grant_check.active = 1'b1;

      occupancy = new[FairWindow];
      fair_head = 0;
      fair_samples = 0;
      worst_share_error = 0.0;
      largest_wait = 0;
      for (int s = 0; s < MaxSubch; s++) begin
        worst_rel_error[s] = 0.0;
        worst_rel_cycle[s] = -1;
        share_cycles[s] = 0;
        base.job_active[s] = 1'b0;
        base.wait_start[s] = -1;
      end
      // a second job waits in every queue, so that no page is ever without work
      for (int s = 0; s < num_subch; s++) begin
        submit(s, MaxRanks'(1));
        submit(s, MaxRanks'(1));
        base.job_active[s] = 1'b1;
        base.wait_start[s] = now;
      end

      // shares count once every subchannel has had a slice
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
      while (now < end_cycle) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < num_subch; s++) begin
          if (data[s]) begin
            base.job_active[s] = 1'b0;
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            submit(s, MaxRanks'(1));
            base.job_active[s] = 1'b1;
            base.wait_start[s] = now;
          end
        end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(32);
      end
      fair_on = 1'b0;
      $display("FAIR_RUN %s unit=%0d slice_min=%0d release_timeout=%0d", label, unit,
               cfg.slice_min, cfg.release_timeout[0]);
      report_fairness(start);
    endtask

    // Even pages run read-centering jobs of many slices, so that the wait between two
    // slices of one job is measured, and odd pages write-drift jobs of one slice each,
    // which end within the run
    task submit_wait_job(int unsigned subch);
      if (subch % 2 == 0) submit(subch, MaxRanks'(1));
      else submit_kind(subch, KIND_WR_DRIFT, 1);
    endtask

    // Every active job's wait for the engine at the worst settings the grant rule
    // accepts, with every controller acknowledging one cycle before its timeout and
    // releasing one cycle before the release timeout
    task test_wait_worst();
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      longint start;
      longint worst;
      int unsigned worst_subch;
      int unsigned timeout;
      int unsigned slice_max;
      int unsigned jobs_before[MaxSubch];
      int unsigned jobs_done[MaxSubch];

      monitor.cycle_budget = 500000;
      choose_addresses();
      set_backpressure(100, 100);
      focus = 0;
      pages = MaxSubch'((1 << num_subch) - 1);
      timeout = 2000;
      start_run(0);
      grant_check_start();

      // the largest slice maximum that keeps every grant bound within the wait target
      cfg.engine_enable = 1'b1;
      cfg.quantum_unit = 0;
      cfg.slice_min = 294;
      cfg.release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = s < num_subch;
        cfg.weight[s] = 1;
        cfg.ack_timeout[s] = timeout;
        cfg.release_timeout[s] = timeout;
        cfg.response_window[s] = 8;
      end
      slice_max = SliceMaxCycles;
      if (num_subch > 1)
        slice_max = int'(WaitTarget / (num_subch - 1)) - timeout - 8 - 64;
      if (slice_max > SliceMaxCycles) slice_max = SliceMaxCycles;
      cfg.quantum_unit = slice_max;
      for (int s = 0; s < MaxSubch; s++) cfg.slice_max[s] = slice_max;
      if (grant_rule_issue(cfg, num_subch) != "" || progress_rule_issue(cfg, num_subch) != "")
        tb_fail($sformatf("settings outside the rules: %s%s", grant_rule_issue(cfg, num_subch),
                          progress_rule_issue(cfg, num_subch)));

      // controllers at the edge of both timeouts
      for (int s = 0; s < num_subch; s++) begin
        make_plain_eyes(s);
        mstr_mc[s].mode = MC_DELAY;
        mstr_mc[s].delay_cycles = timeout - 2;
        mstr_mc[s].release_min = timeout - 2;
        mstr_mc[s].release_max = timeout - 2;
      end
      program_tables(DLY_RD_DQ);
      program_quiet_drift_table(DriftWait);
      apb.write(GlbQuantum, cfg.quantum_unit);
      apb.write(GlbSliceMin, cfg.slice_min);
      apb.write(GlbReleaseAllow, cfg.release_allow);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageWeight), 32'd1);
        apb.write(page_addr(s, PageSliceMax), slice_max);
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'(timeout), 4'h0, 12'(timeout)});
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "engine enable at the worst accepted settings");
      wait_clean(pages, 200000);
      grant_check.active = 1'b1;
      grant_check.defer = 1'b1;
      for (int s = 0; s < num_subch; s++) jobs_before[s] = 0;

      share_skip = '0;
      share_clear();
      share_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) submit_wait_job(s);

      // six wait targets of continuous retraining; the controller's answer is timed once
      start = now;
      while (now - start < 6 * WaitTarget) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < num_subch; s++)
          if (data[s]) begin
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            submit_wait_job(s);
          end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(16);
      end
      share_watch_on = 1'b0;

      worst = 0;
      worst_subch = 0;
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageJobCount, data);
        jobs_done[s] = data[15:0] - jobs_before[s];
        $display("JOB_WAIT_SUBCH subch=%0d largest=%0d slices=%0d jobs_done=%0d", s,
                 share_largest_wait[s], share_rises[s], jobs_done[s]);
        if (share_largest_wait[s] > worst) begin
          worst = share_largest_wait[s];
          worst_subch = s;
        end
      end
      $display("JOB_WAIT_WORST largest=%0d subch=%0d bound=%0d slice_max=%0d ack_latency=%0d..%0d release_latency=%0d..%0d grant_bound=%0d",
               worst, worst_subch, WaitTarget, slice_max, ack_latency_min, ack_latency_max,
               release_latency_min, release_latency_max, grant_bound_of(cfg, 0, num_subch));
      grant_check.report("wait");
      // the acknowledge comes in the last cycle before the request would time out, and
      // falls in the last cycle before the release timeout would fence
      if (ack_latency_min != timeout - 1 || ack_latency_max != timeout - 1 ||
          release_latency_min != timeout - 1 || release_latency_max != timeout - 1)
        tb_fail($sformatf("controller answered after %0d..%0d and released after %0d..%0d cycles, intended %0d",
                          ack_latency_min, ack_latency_max, release_latency_min,
                          release_latency_max, timeout - 1));
      for (int s = 0; s < num_subch; s++)
        if (share_rises[s] < 4) tb_fail($sformatf("subch %0d had %0d slices", s, share_rises[s]));
      if (worst > WaitTarget)
        tb_fail($sformatf("subch %0d job waited %0d cycles for the engine", worst_subch, worst));
      for (int s = 1; s < num_subch; s += 2)
        if (jobs_done[s] == 0)
          tb_fail($sformatf("subch %0d finished no job in %0d cycles", s, 6 * WaitTarget));
      if (grant_check.deferred != 0)
        tb_fail($sformatf("%0d disagreements with the grant model, first: %s",
                          grant_check.deferred, grant_check.first_deferred));
    endtask

    // Budget per window and request time of one subchannel, for each budget-window
    // origin the grant model keeps
    int unsigned cut_subch;
    bit cut_watch_on;
    longint cut_used[BudgetPhases];
    longint cut_window[BudgetPhases];
    longint cut_worst[BudgetPhases];
    longint cut_rise;
    longint cut_longest;
    longint cut_over_limit;
    bit cut_req_q;

    task cut_watch();
      forever begin
        @(posedge vif.clk);
        #2;
        if (!(cut_watch_on && vif.rst_n)) continue;
        if (vif.phymstr_req[cut_subch] || vif.phymstr_ack[cut_subch]) begin
          for (int p = 0; p < BudgetPhases; p++) begin
            longint w;
            w = (now - run_origin - p) / longint'(CutWindow);
            if (w != cut_window[p]) begin
              cut_window[p] = w;
              cut_used[p] = 0;
            end
            cut_used[p]++;
            if (cut_used[p] > cut_worst[p]) cut_worst[p] = cut_used[p];
          end
        end
        if (vif.phymstr_req[cut_subch] && !cut_req_q) cut_rise = now;
        if (!vif.phymstr_req[cut_subch] && cut_req_q) begin
          if (now - cut_rise > cut_longest) cut_longest = now - cut_rise;
          if (now - cut_rise > grant_check.limit_high[cut_subch]) cut_over_limit++;
        end
        cut_req_q = vif.phymstr_req[cut_subch];
      end
    endtask

    function longint cut_budget_worst();
      longint best;
      best = cut_worst[0];
      for (int p = 1; p < BudgetPhases; p++) if (cut_worst[p] < best) best = cut_worst[p];
      return best;
    endfunction

    // Resubmit the finished jobs of the pages in `pages`
    task resubmit_done(logic [MaxSubch-1:0] pages, train_kind_e kind = KIND_RD_CENTER);
      logic [31:0] data;
      apb.read(GlbIrqSummary, data);
      for (int s = 0; s < num_subch; s++)
        if (data[s] && pages[s]) begin
          apb.write(page_addr(s, PageIrqStatus), 32'h2);
          submit_kind(s, kind, MaxRanks'(1));
        end
    endtask

    // The PHY holds cmd_ready_i (or dly_ready_i) low for 3,000 cycles from the middle of
    // a slice that had 600 cycles of budget left. The slice is cut at its limit, the
    // budget holds, the next window is a cleanup that leaves the committed codes in the
    // PHY, and every grant of the others follows the model.
    task test_slice_cut(bit hold_delay);
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] others;
      logic [31:0] data;
      longint start;
      longint held_from;
      longint cut_fall;
      longint slice_rise;
      int unsigned victim;
      int unsigned rises;
      int unsigned scratch_left;
      bit left_in_training;
      int unsigned limit;
      string port;

      monitor.cycle_budget = 600000;
      port = hold_delay ? "dly_ready" : "cmd_ready";
      choose_addresses();
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      pages = MaxSubch'((1 << num_subch) - 1);
      others = pages & ~(MaxSubch'(1) << victim);
      start_run(0);
      grant_check_start();
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
      apb.write(GlbBudgetWindow, CutWindow);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "engine enable at the register defaults");
      wait_clean(pages, 60000);
      grant_check.active = 1'b1;

      // a first job commits every read DQ code of rank 0 of the victim
      submit(victim, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      apb.write(page_addr(victim, PageIrqStatus), 32'h2);
      for (int d = 0; d < num_bits; d++) begin
        apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
        if (!data[8]) tb_fail($sformatf("dq %0d not committed by the first job", d));
        committed[d] = data[7:0];
      end

      // every slice of the victim now starts with 600 cycles of budget left
      apb.write(page_addr(victim, PageBudget), CutBudget);
      cut_subch = victim;
      foreach (cut_used[p]) begin
        cut_used[p] = 0;
        cut_window[p] = -1;
        cut_worst[p] = 0;
      end
      cut_longest = 0;
      cut_over_limit = 0;
      cut_req_q = vif.phymstr_req[victim];
      cut_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) if (others[s]) submit(s, MaxRanks'(1));
      submit(victim, MaxRanks'(1));

      // the stall starts in the middle of the victim's second slice of the job
      rises = mstr_rise_count[victim];
      start = now;
      while (mstr_rise_count[victim] < rises + 2 || !vif.phymstr_ack[victim]) begin
        tick();
        if (now - start > 100000) tb_fail("no second slice of the victim's job");
      end
      // A command stall inside a code step is a data timeout by design (Compare
      // datapath), so the command port stalls from the epilogue's first command on, and
      // the delay port in the middle of the slice.
      if (hold_delay) begin
        while (now - cut_rise < CutInto) tick();
      end else begin
        while (!(vif.cmd_valid && vif.cmd.subch == victim && vif.cmd.kind == CMD_PRE)) begin
          tick();
          if (!vif.phymstr_req[victim]) tb_fail("the victim's slice ended before its epilogue");
        end
      end
      if (!(vif.phymstr_req[victim] && vif.phymstr_ack[victim]))
        tb_fail("the victim's slice ended before the stall");
      limit = grant_check.limit_high[victim];
      if (limit != CutBudget - 64)
        tb_fail($sformatf("the victim's slice has limit %0d, not its budget less the allowance",
                          limit));
      if (hold_delay) dly_ready_force = 1;
      else cmd_ready_force = 1;
      held_from = now;
      slice_rise = cut_rise;
      $display("%s held low at cycle %0d, %0d cycles into a slice of subch %0d with limit %0d",
               port, now, now - cut_rise, victim, limit);
      cut_fall = -1;
      scratch_left = 0;
      left_in_training = 1'b0;
      while (now - held_from < CutHold || cut_fall < 0) begin
        tick();
        if (now - held_from == CutHold) begin
          if (hold_delay) dly_ready_force = 0;
          else cmd_ready_force = 0;
        end
        if (cut_fall < 0 && !vif.phymstr_req[victim]) begin
          cut_fall = now;
          left_in_training = plants[victim].in_training(0);
          for (int d = 0; d < num_bits; d++)
            if (plants[victim].phy_code(0, d / BitsPerNibble, d % BitsPerNibble, DLY_RD_DQ) !=
                int'(committed[d]))
              scratch_left++;
        end
        if (now - held_from > CutHold + SliceMaxCycles)
          tb_fail("the victim's request still high a slice maximum after the stall");
      end
      $display("SLICE_CUT_FALL port=%s request_high=%0d limit=%0d scratch_codes=%0d training_mode=%0d",
               port, cut_fall - slice_rise, limit, scratch_left, left_in_training);
      if (cut_fall - slice_rise > limit)
        tb_fail($sformatf("request high %0d cycles with %s low, limit %0d", cut_fall - slice_rise,
                          port, limit));
      read_field(victim, PageStatus, data);
      if (!data[StDirty]) tb_fail($sformatf("subch %0d not dirty after a cut slice, status 0x%08h",
                                            victim, data));

      // the next window of the victim is its cleanup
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
      while (!window_closed) begin
        resubmit_done(others);
        ticks(16);
        if (now - start > 60000) tb_fail("no window of the victim after the stall");
      end
      for (int d = 0; d < num_bits; d++) begin
        apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
        if (window_end_code[d] != int'(data[7:0]) || data[7:0] != committed[d])
          tb_fail($sformatf("dq %0d after the cleanup window: PHY %0d, shadow %0d, committed %0d",
                            d, window_end_code[d], data[7:0], committed[d]));
      end
      if (window_in_training) tb_fail("DRAM left in read training mode after the cleanup window");

      // the job goes on to its end with the budget back
      cut_watch_on = 1'b0;
      apb.write(page_addr(victim, PageBudget), 32'd65536);
      start = now;
      do begin
        resubmit_done(others);
        ticks(64);
        read_field(victim, PageJobCount, data);
        if (now - start > 200000) tb_fail("the victim's job did not end after the cut");
      end while (data[15:0] < 2);

      $display("SLICE_CUT port=%s subch=%0d limit=%0d request_high=%0d stall_to_fall=%0d scratch_codes=%0d longest_request=%0d over_model_limit=%0d budget=%0d worst_window_use=%0d",
               port, victim, limit, cut_fall - slice_rise, cut_fall - held_from, scratch_left,
               cut_longest, cut_over_limit, CutBudget, cut_budget_worst());
      grant_check.report("cut");
      if (cut_over_limit != 0)
        tb_fail($sformatf("%0d requests of subch %0d high past their limit", cut_over_limit,
                          victim));
      if (cut_budget_worst() > CutBudget)
        tb_fail($sformatf("subch %0d used %0d cycles of a budget window, budget %0d", victim,
                          cut_budget_worst(), CutBudget));
      if (scratch_left == 0 && !left_in_training)
        tb_fail("the cut left no scratch code and no training mode, nothing to clean");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // A candidate's update window open at the turn before its own: the visit in progress
    // outlasts the batch stop and the release, so the candidate is granted at its turn
    int unsigned stop_subch;
    bit stop_watch_on;
    int unsigned stop_last_other;
    longint stop_other_rise;
    bit stop_open_at_rise;
    longint stop_upd_fall;
    longint stop_ack_fall;
    int unsigned stop_cases;
    longint stop_worst_fall;
    longint stop_worst_close;
    int unsigned stop_long_stand_ins;
    longint stop_pred_fall;
    bit stop_pred_long;
    longint stop_upd_open;
    longint stop_windows[$];

    // Batch stop bound of the Tracking section plus the default release timeout of 32
    function longint stop_settle();
      return 2 * (longint'(num_nibbles) * (num_ranks - 1) + 1) + num_ranks + 9 + 32;
    endfunction

    task stop_watch();
      bit req_q[MaxSubch];
      bit upd_req_q;
      bit upd_ack_q;
      foreach (req_q[s]) req_q[s] = 1'b0;
      upd_req_q = 1'b0;
      upd_ack_q = 1'b0;
      forever begin
        @(posedge vif.clk);
        #2;
        if (!(stop_watch_on && vif.rst_n)) continue;
        for (int s = 0; s < num_subch; s++) begin
          if (vif.phymstr_req[s] && !req_q[s]) begin
            // a stand-in in place of the victim after a visit that outlasted its batch stop
            if (s != stop_subch && stop_pred_long && grant_check.last_substitute)
              stop_long_stand_ins++;
            stop_pred_long = 1'b0;
            if (s != stop_subch) begin
              // the victim may be announced from this grant on
              stop_last_other = s;
              stop_other_rise = now;
              stop_open_at_rise = vif.phyupd_req[stop_subch] && vif.phyupd_ack[stop_subch];
              stop_upd_fall = -1;
              stop_ack_fall = -1;
            end else begin
              if (stop_open_at_rise && stop_other_rise >= 0) begin
                stop_cases++;
                if (stop_upd_fall - stop_other_rise > stop_worst_fall)
                  stop_worst_fall = stop_upd_fall - stop_other_rise;
                if (stop_ack_fall - stop_other_rise > stop_worst_close)
                  stop_worst_close = stop_ack_fall - stop_other_rise;
              end
              stop_open_at_rise = 1'b0;
              stop_other_rise = -1;
            end
          end
          // The batch stop and the release take at most stop_settle() cycles of the visit. We
          // take the announcement to come with the grant of the turn before the victim's,
          // and allow as much again for it.
          if (!vif.phymstr_req[s] && req_q[s] && s != stop_subch && s == stop_last_other &&
              (s + 1) % num_subch == stop_subch && stop_other_rise >= 0)
            stop_pred_long = now - stop_other_rise > 2 * stop_settle();
          req_q[s] = vif.phymstr_req[s];
        end
        if (!vif.phyupd_req[stop_subch] && upd_req_q && stop_upd_fall < 0) stop_upd_fall = now;
        if (!vif.phyupd_ack[stop_subch] && upd_ack_q && !vif.phyupd_req[stop_subch] &&
            stop_ack_fall < 0)
          stop_ack_fall = now;
        if (vif.phyupd_req[stop_subch] && vif.phyupd_ack[stop_subch] && !(upd_req_q && upd_ack_q))
          stop_upd_open = now;
        if (!(vif.phyupd_req[stop_subch] && vif.phyupd_ack[stop_subch]) && upd_req_q && upd_ack_q)
          stop_windows.push_back(stop_upd_open);
        upd_req_q = vif.phyupd_req[stop_subch];
        upd_ack_q = vif.phyupd_ack[stop_subch];
      end
    endtask

    task test_batch_stop();
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      run_record rec;
      int unsigned victim;
      int unsigned split_moves;
      int unsigned tracking_writes;
      longint grant_bound;

      monitor.cycle_budget = 600000;
      choose_addresses();
      set_backpressure(100, 90);
      victim = pick_victim();
      focus = victim;
      pages = MaxSubch'((1 << num_subch) - 1);
      if (num_subch < 3) tb_fail("the test needs at least three subchannels");
      start_run(0);
      grant_check_start();

      // read DQS trained on the victim, so that its tracking can move; every page runs
      // write-drift jobs with no delay write, one slice each
      make_dqs_eyes(victim);
      program_tables(DLY_RD_DQS);
      program_quiet_drift_table(DriftWait);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd2048);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageTrackGain), {16'h0, 8'd0, 8'd64});
        apb.write(page_addr(s, PageTrackCtrl), {16'd256, 8'h00, 4'd1, 4'd0});
        apb.write(page_addr(s, PageCtrl), (s == victim) ? 32'h3 : 32'h1);
      end
      cfg.engine_enable = 1'b1;
      cfg.quantum_unit = 140;
      cfg.slice_min = 294;
      cfg.release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = s < num_subch;
        cfg.weight[s] = 4;
        cfg.slice_max[s] = 2048;
        cfg.ack_timeout[s] = 200;
        cfg.release_timeout[s] = 32;
        cfg.response_window[s] = 8;
      end
      grant_bound = grant_bound_of(cfg, victim, num_subch);
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, "engine enable at the register defaults");
      wait_clean(pages, 60000);
      grant_check.active = 1'b1;
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 1, 300000);
      apb.write(page_addr(victim, PageIrqStatus), 32'h2);

      // the victim's phase detector always reports late, so every interval asks for a move
      plants[victim].drift_period = 0;
      plants[victim].pd_force = PD_LATE;

      stop_subch = victim;
      stop_last_other = victim;
      stop_other_rise = -1;
      stop_open_at_rise = 1'b0;
      stop_cases = 0;
      stop_worst_fall = 0;
      stop_worst_close = 0;
      stop_long_stand_ins = 0;
      stop_pred_long = 1'b0;
      stop_windows.delete();
      rec = new();
      record = rec;
      share_skip = '0;
      share_clear();
      share_watch_on = 1'b1;
      stop_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) submit_kind(s, KIND_WR_DRIFT, 1);
      keep_busy(pages, KIND_WR_DRIFT, 4000);

      // run until the victim's window has been open at the turn before its own often enough
      begin
        longint start;
        start = now;
        while (stop_cases < StopCases && now - start < StopLimit) begin
          resubmit_done(pages, KIND_WR_DRIFT);
          if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
          ticks(16);
        end
      end
      keep_busy(pages, KIND_WR_DRIFT, 2000);
      stop_watch_on = 1'b0;
      share_watch_on = 1'b0;
      record = null;

      // every read DQS move of one update window reaches every rank of its nibble
      split_moves = 0;
      tracking_writes = 0;
      foreach (stop_windows[w]) begin
        int unsigned ranks_of[MaxNibbles];
        longint close_at;
        close_at = (w + 1 < stop_windows.size()) ? stop_windows[w + 1] : now;
        foreach (ranks_of[n]) ranks_of[n] = 0;
        foreach (rec.writes[victim][i]) begin
          port_write_t write;
          write = rec.writes[victim][i];
          if (!write.tracking || write.field != DLY_RD_DQS) continue;
          if (write.cycle < stop_windows[w] || write.cycle >= close_at) continue;
          ranks_of[write.nibble]++;
          tracking_writes++;
        end
        for (int n = 0; n < num_nibbles; n++)
          if (ranks_of[n] != 0 && ranks_of[n] != num_ranks) split_moves++;
      end

      $display("BATCH_STOP victim=%0d cases=%0d worst_request_fall=%0d worst_window_close=%0d settle_bound=%0d stand_ins_after_long_visits=%0d substitutes=%0d update_windows=%0d tracking_writes=%0d split_moves=%0d",
               victim, stop_cases, stop_worst_fall, stop_worst_close, stop_settle(),
               stop_long_stand_ins, grant_check.substitutes, stop_windows.size(),
               tracking_writes, split_moves);
      $display("BATCH_STOP_WAIT victim_wait=%0d worst_other_wait=%0d grant_bound=%0d",
               share_largest_wait[victim], largest_other_wait(), grant_bound);
      grant_check.report("stop");
      if (stop_cases < StopCases)
        tb_fail($sformatf("the victim's update window was open at the turn before its own %0d times",
                          stop_cases));
      if (stop_long_stand_ins != 0)
        tb_fail($sformatf("%0d stand-in grants in the victim's turn after a visit longer than twice the batch stop and release",
                          stop_long_stand_ins));
      if (split_moves != 0)
        tb_fail($sformatf("%0d read DQS moves written to only some ranks of their nibble",
                          split_moves));
      if (largest_other_wait() > grant_bound)
        tb_fail($sformatf("a job waited %0d cycles for the engine, grant bound %0d",
                          largest_other_wait(), grant_bound));
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // Registers read by the setting rules, with their clamps and read masks
    function automatic logic [31:0] rules_reg_value(share_settings_t cfg, int kind,
                                                    int unsigned subch);
      case (kind)
        0: return {31'h0, cfg.engine_enable};
        1: return 32'(cfg.quantum_unit);
        2: return 32'(cfg.slice_min);
        3: return 32'(cfg.release_allow);
        4: return {31'h0, cfg.enable[subch]};
        5: return 32'(cfg.weight[subch]);
        6: return 32'(cfg.slice_max[subch]);
        7: return {4'h0, 12'(cfg.release_timeout[subch]), 4'h0, 12'(cfg.ack_timeout[subch])};
        default: return {8'(cfg.response_window[subch]), 8'd32, 4'h0, 12'd200};
      endcase
    endfunction

    function automatic logic [15:0] rules_reg_addr(int kind, int unsigned subch);
      case (kind)
        0: return GlbCtrl;
        1: return GlbQuantum;
        2: return GlbSliceMin;
        3: return GlbReleaseAllow;
        4: return page_addr(subch, PageCtrl);
        5: return page_addr(subch, PageWeight);
        6: return page_addr(subch, PageSliceMax);
        7: return page_addr(subch, PageMstrTimeout);
        default: return page_addr(subch, PageUpdTimeout);
      endcase
    endfunction

    function automatic logic [31:0] rules_reg_mask(int kind);
      case (kind)
        0, 4: return 32'h0000_0001;
        1, 2: return 32'h0000_0FFF;
        3: return 32'h0000_03FF;
        5: return 32'h0000_00FF;
        6: return 32'h0000_1FFF;
        7: return 32'h0FFF_0FFF;
        default: return 32'hFF00_0000;
      endcase
    endfunction

    // One write of a register kind: the settings after it, clamps applied
    function automatic share_settings_t rules_apply(share_settings_t cfg, int kind,
                                                    int unsigned subch, logic [31:0] data);
      share_settings_t next;
      next = cfg;
      case (kind)
        0: next.engine_enable = data[0];
        1: next.quantum_unit = data[11:0];
        2: next.slice_min = data[11:0];
        3: next.release_allow = data[9:0];
        4: next.enable[subch] = data[0];
        5: next.weight[subch] = data[7:0];
        6: next.slice_max[subch] = (data[12:0] > SliceMaxCycles) ? SliceMaxCycles : data[12:0];
        7: begin
          next.ack_timeout[subch] = (data[11:0] > 2000) ? 2000 : data[11:0];
          next.release_timeout[subch] = (data[27:16] > 2000) ? 2000 : data[27:16];
        end
        default: next.response_window[subch] = data[31:24];
      endcase
      return next;
    endfunction

    // A value for one register kind, drawn near the edges of both rules
    function automatic logic [31:0] rules_draw(share_settings_t cfg, int kind, int unsigned subch);
      int unsigned needed;
      needed = cfg.ack_timeout[subch] + cfg.slice_min + cfg.release_allow;
      case (kind)
        0: return 32'(urange(0, 3) != 0);
        1: return 32'(urange(0, 1) ? (needed + 3) / 4 - urange(0, 1) : urange(60, 1200));
        2: return 32'(urange(0, 1) ? urange(64, 300) : urange(300, 2000));
        3: return 32'(urange(16, 400));
        4: return 32'(urange(0, 3) != 0);
        5: return 32'(urange(0, 4) == 0 ? urange(0, 1) : urange(2, 12));
        6: return 32'(urange(0, 2) == 0 ? needed - urange(0, 1) : urange(2500, 5000));
        7: return {4'h0, 12'(urange(100, 2300)), 4'h0, 12'(urange(100, 2300))};
        default: return {8'(urange(0, 255)), 8'd32, 4'h0, 12'd200};
      endcase
    endfunction

    function automatic string kind_name(int kind);
      case (kind)
        0: return "CTRL";
        1: return "QUANTUM";
        2: return "SLICE_MIN";
        3: return "RELEASE_ALLOW";
        4: return "page CTRL";
        5: return "WEIGHT";
        6: return "SLICE_MAX";
        7: return "MSTR_TIMEOUT";
        default: return "UPD_TIMEOUT";
      endcase
    endfunction

    // A checked write against the rules: refused with pslverr and nothing changed
    // exactly when the engine is left enabled with a rule broken
    function automatic string answer_text(bit refused);
      string text;
      text = refused ? "refused" : "accepted";
      return text;
    endfunction

    // After a wrong answer the settings follow what the design did, so that one fault
    // is reported once and the run goes on
    task rules_write(ref share_settings_t cfg, input int kind, input int unsigned subch,
                     input logic [31:0] data, input string label, ref int unsigned refused,
                     ref int unsigned accepted, ref string issue);
      share_settings_t next;
      logic [31:0] unused;
      logic [31:0] back;
      bit error;
      bit expect_refuse;
      string why;
      next = rules_apply(cfg, kind, subch, data);
      why = grant_rule_issue(next, num_subch);
      if (progress_rule_issue(next, num_subch) != "")
        why = (why == "") ? progress_rule_issue(next, num_subch) :
                            {why, ", ", progress_rule_issue(next, num_subch)};
      expect_refuse = next.engine_enable && why != "";
      apb.access(1'b1, rules_reg_addr(kind, subch), data, 4'hF, unused, error);
      if (error != expect_refuse) begin
        string miss;
        miss = $sformatf("%s: %s write 0x%08h to subch %0d %s where the rules say %s (%s)",
                         label, kind_name(kind), data, subch, answer_text(error),
                         answer_text(expect_refuse),
                         (why == "") ? "rules met" : why);
        rule_misses++;
        if (rule_misses <= 10) $display("RULES_MISS %s", miss);
        if (issue == "") issue = miss;
      end
      if (!error) cfg = next;
      if (expect_refuse) refused++;
      else accepted++;
      apb.read(rules_reg_addr(kind, subch), back);
      if ((back & rules_reg_mask(kind)) != (rules_reg_value(cfg, kind, subch) & rules_reg_mask(kind)) &&
          issue == "")
        issue = $sformatf("%s: %s of subch %0d reads 0x%08h after a write of 0x%08h, expected 0x%08h",
                          label, kind_name(kind), subch, back, data,
                          rules_reg_value(cfg, kind, subch) & rules_reg_mask(kind));
    endtask

    // Every page's fairness flag against the rule, once the flag has had time to follow
    task rules_flags(share_settings_t cfg, string label, ref int unsigned flags_set,
                     ref string issue);
      logic [31:0] data;
      ticks(2 * num_subch + 6);
      for (int s = 0; s < num_subch; s++) begin
        bit expected;
        expected = fairness_unmet(cfg, s, num_subch);
        read_field(s, PageStatus, data);
        if (data[StFairnessUnmet]) flags_set++;
        if (data[StFairnessUnmet] != expected) begin
          flag_misses++;
          if (issue == "")
            issue = $sformatf("%s: subch %0d STATUS.fairness_unmet %0d, the fairness rule says %0d",
                              label, s, data[StFairnessUnmet], expected);
        end
      end
    endtask

    int unsigned rule_misses;
    int unsigned flag_misses;

    task test_setting_rules();
      share_settings_t cfg;
      string issue;
      int unsigned refused;
      int unsigned accepted;
      int unsigned flags_set;
      int unsigned steps;
      int unsigned last;
      monitor.cycle_budget = 2000000;
      choose_addresses();
      set_backpressure(100, 100);
      focus = 0;
      start_run(0);
      issue = "";
      refused = 0;
      accepted = 0;
      flags_set = 0;
      rule_misses = 0;
      flag_misses = 0;
      last = num_subch - 1;

      // known settings with the engine off, where nothing is refused
      cfg.engine_enable = 1'b0;
      cfg.quantum_unit = 128;
      cfg.slice_min = 128;
      cfg.release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = 1'b0;
        cfg.weight[s] = 4;
        cfg.slice_max[s] = 4096;
        cfg.ack_timeout[s] = 200;
        cfg.release_timeout[s] = 200;
        cfg.response_window[s] = 8;
      end
      for (int k = 1; k <= 3; k++)
        rules_write(cfg, k, 0, rules_reg_value(cfg, k, 0), "setup", refused, accepted, issue);
      for (int s = 0; s < num_subch; s++) begin
        cfg.enable[s] = 1'b1;
        for (int k = 4; k <= 8; k++)
          rules_write(cfg, k, s, rules_reg_value(cfg, k, s), "setup", refused, accepted, issue);
      end
      rules_flags(cfg, "defaults", flags_set, issue);

      // directed: no-progress rule at the enable, one page at a time
      rules_write(cfg, 5, last, 0, "weight 0", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable with weight 0", refused, accepted, issue);
      rules_write(cfg, 5, last, 4, "weight back", refused, accepted, issue);
      rules_write(cfg, 6, 0, 200 + 128 + 64 - 1, "slice maximum one short", refused, accepted,
                  issue);
      rules_write(cfg, 0, 0, 1, "enable with a short slice maximum", refused, accepted, issue);
      rules_write(cfg, 4, 0, 0, "page off", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable with the short page off", refused, accepted, issue);
      rules_write(cfg, 4, 0, 1, "short page on while enabled", refused, accepted, issue);
      rules_write(cfg, 0, 0, 0, "engine off", refused, accepted, issue);
      rules_write(cfg, 6, 0, 200 + 128 + 64, "slice maximum at the sum", refused, accepted,
                  issue);
      rules_write(cfg, 4, 0, 1, "page on", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable at the sum", refused, accepted, issue);

      // directed: grant rule while enabled, release timeouts raised one page at a time
      rules_write(cfg, 6, 0, 4096, "slice maximum back", refused, accepted, issue);
      for (int s = 0; s < num_subch; s++)
        rules_write(cfg, 7, s, {4'h0, 12'd2000, 4'h0, 12'd200}, "release timeout 2000",
                    refused, accepted, issue);
      rules_write(cfg, 8, 0, {8'd255, 8'd32, 4'h0, 12'd200}, "response window 255", refused,
                  accepted, issue);
      rules_write(cfg, 4, last, 0, "a page off", refused, accepted, issue);
      rules_write(cfg, 7, last, {4'h0, 12'd2000, 4'h0, 12'd200}, "release timeout 2000",
                  refused, accepted, issue);
      rules_write(cfg, 4, last, 1, "the page back on", refused, accepted, issue);
      rules_write(cfg, 0, 0, 0, "engine off", refused, accepted, issue);
      rules_write(cfg, 4, last, 1, "the page back on, engine off", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable past the grant bound", refused, accepted, issue);
      rules_flags(cfg, "long timeouts", flags_set, issue);

      // random writes near both edges, the engine mostly enabled
      for (steps = 0; steps < 400; steps++) begin
        int kind;
        int unsigned subch;
        kind = int'(urange(0, 8));
        subch = urange(0, num_subch - 1);
        if (kind == 0 && urange(0, 1) == 0) kind = 6;
        rules_write(cfg, kind, subch, rules_draw(cfg, kind, subch),
                    $sformatf("random write %0d", steps), refused, accepted, issue);
        if (steps % 8 == 7) rules_flags(cfg, $sformatf("after random write %0d", steps),
                                        flags_set, issue);
      end

      $display("RULES writes=%0d expected_refused=%0d expected_accepted=%0d wrong_answers=%0d fairness_flags_set=%0d wrong_flags=%0d",
               refused + accepted, refused, accepted, rule_misses, flags_set, flag_misses);
      if (issue != "") tb_fail(issue);
      if (refused < 20 || accepted < 20)
        tb_fail($sformatf("only %0d refused and %0d accepted writes", refused, accepted));
      if (flags_set == 0) tb_fail("no fairness flag seen set");
    endtask

    // Wait states of every APB access, seen at the falling edge where they are stable
    bit apb_watch_on;
    int unsigned apb_waits;
    int unsigned table_reads;
    int unsigned table_writes;
    int unsigned table_delayed;
    int unsigned table_worst;
    int unsigned table_read_min;
    int unsigned table_hist[12];

    task apb_watch();
      forever begin
        @(negedge apb.vif.clk);
        if (!(apb_watch_on && apb.vif.psel && apb.vif.penable)) begin
          apb_waits = 0;
          continue;
        end
        if (!apb.vif.pready) begin
          apb_waits++;
          continue;
        end
        if (apb.vif.paddr[15:11] == 5'b00100) begin
          if (apb.vif.pwrite) table_writes++;
          else begin
            table_reads++;
            if (apb_waits < table_read_min) table_read_min = apb_waits;
          end
          if (apb_waits > 2) table_delayed++;
          if (apb_waits > table_worst) table_worst = apb_waits;
          table_hist[(apb_waits > 11) ? 11 : apb_waits]++;
        end
        apb_waits = 0;
      end
    endtask

    // Step-table reads and writes back to back while the sequencer walks a long table
    // in short slices on every subchannel
    task test_table_apb_wait();
      logic [31:0] data;
      longint stop;
      int unsigned entry;
      int unsigned bound;
      monitor.cycle_budget = 400000;
      choose_addresses();
      set_backpressure(100, 100);
      focus = 0;
      bound = 10;
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);

      // a prologue of waits read one entry a cycle, then the usual sweep
      for (int kind = 0; kind < NumKinds; kind++) write_step(kind, 0, step_end());
      entry = 0;
      apb.write(mr_addr(setup.rtm_index), {16'h0, 8'h01, rtm_address});
      apb.write(mr_addr(setup.exit_index), {16'h0, 8'h00, rtm_address});
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.rtm_index, 0));
      for (int i = 0; i < 20; i++) write_step(KIND_RD_CENTER, entry++, step_wait(0));
      write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                   setup.trcd));
      write_step(KIND_RD_CENTER, entry++, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, setup.hyst,
                                                     setup.threshold, setup.bursts,
                                                     setup.burst_gap, setup.settle,
                                                     setup.pattern));
      write_step(KIND_RD_CENTER, entry++, step_epilogue());
      for (int i = 0; i < 4; i++) write_step(KIND_RD_CENTER, entry++, step_wait(0));
      write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.exit_index, 0));
      write_step(KIND_RD_CENTER, entry++, step_end());

      // short slices, so that table walks come often
      apb.write(GlbQuantum, 32'd128);
      apb.write(GlbSliceMin, 32'd128);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageWeight), 32'd4);
        apb.write(page_addr(s, PageSliceMax), 32'd600);
        apb.write(page_addr(s, PageDataTimeout), 32'd24);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      apb.write(GlbCtrl, 32'h1);
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);
      for (int s = 0; s < num_subch; s++) submit(s, MaxRanks'(1));

      table_reads = 0;
      table_writes = 0;
      table_delayed = 0;
      table_worst = 0;
      table_read_min = 1 << 30;
      foreach (table_hist[i]) table_hist[i] = 0;
      apb_watch_on = 1'b1;
      stop = now + 60000;
      while (now < stop) begin
        logic [31:0] unused;
        bit error;
        int unsigned kind;
        kind = urange(0, 9) == 0 ? urange(0, 7) : KIND_RD_CENTER;
        apb.access(1'b0, step_addr(kind, urange(0, 31)) + 16'(4 * urange(0, 1)), 32'h0, 4'h0,
                   unused, error);
        if (error) tb_fail("pslverr on a step-table read");
        // a write is refused while the engine is busy, and waits all the same
        if (urange(0, 15) == 0)
          apb.access(1'b1, step_addr(KIND_WR_DRIFT, 31), 32'h0, 4'hF, unused, error);
        if (urange(0, 63) == 0) begin
          apb.read(GlbIrqSummary, data);
          for (int s = 0; s < num_subch; s++)
            if (data[s]) begin
              apb.write(page_addr(s, PageIrqStatus), 32'h2);
              submit(s, MaxRanks'(1));
            end
        end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      end
      apb_watch_on = 1'b0;

      $display("TABLE_WAIT reads=%0d writes=%0d delayed=%0d worst=%0d bound=%0d read_min=%0d",
               table_reads, table_writes, table_delayed, table_worst, bound, table_read_min);
      $display("TABLE_WAIT_HIST %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", table_hist[0],
               table_hist[1], table_hist[2], table_hist[3], table_hist[4], table_hist[5],
               table_hist[6], table_hist[7], table_hist[8], table_hist[9], table_hist[10],
               table_hist[11]);
      if (table_worst > bound)
        tb_fail($sformatf("a step-table access took %0d wait states, bound %0d", table_worst,
                          bound));
      if (table_read_min < 2)
        tb_fail($sformatf("a step-table read took %0d wait states, at least 2 expected",
                          table_read_min));
      if (table_delayed == 0) tb_fail("no step-table access waited for the sequencer");
    endtask

    task run(string name);
      int unsigned weights[MaxSubch];
      case (name)
        "table_apb_wait": begin
          fork
            monitor.run();
            observer();
            apb_watch();
          join_none
          test_table_apb_wait();
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "setting_rules": begin
          fork
            monitor.run();
            observer();
          join_none
          test_setting_rules();
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "wait_worst": begin
          fork
            monitor.run();
            observer();
            share_watch();
          join_none
          test_wait_worst();
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "share_equal", "share_unequal", "share_spread": begin
          fork
            monitor.run();
            observer();
          join_none
          case (name)
            // the longest round the fairness rule accepts at equal weights
            "share_equal": begin
              foreach (weights[s]) weights[s] = 4;
              test_share(name, weights, 184);
            end
            // Three weight levels, each share inside the rule. At the reset SLICE_MIN of
            // 294 the no-progress rule needs a unit of 112 at weight 5, where the fairness
            // rule fails, so the minimum slice is lowered to 128.
            "share_unequal": begin
              foreach (weights[s]) weights[s] = (s % 4 == 0) ? 7 : ((s % 2 == 0) ? 6 : 5);
              test_share(name, weights, 79, 128);
            end
            // the widest spread the fairness rule accepts at the register defaults
            default: begin
              foreach (weights[s]) weights[s] = (s == 0) ? 60 : 31;
              test_share(name, weights, 18);
            end
          endcase
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "slice_cut_cmd", "slice_cut_dly": begin
          fork
            monitor.run();
            observer();
            cut_watch();
          join_none
          test_slice_cut(name == "slice_cut_dly");
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "batch_stop": begin
          fork
            monitor.run();
            observer();
            share_watch();
            stop_watch();
          join_none
          test_batch_stop();
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        "grant_upd_held": begin
          fork
            monitor.run();
            observer();
            share_watch();
          join_none
          case (name)
            default: test_grant_upd_held();
          endcase
          if (fences.error != "") tb_fail(fences.error);
          if (observe_error != "") tb_fail(observe_error);
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
