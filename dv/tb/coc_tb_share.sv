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

  // Slice cut under a port stall: budget window, stall, and where it starts
  localparam int unsigned CutWindow = 8192;
  localparam int unsigned CutHold = 3000;
  localparam int unsigned CutInto = 200;
  localparam int unsigned StopCases = 6;
  localparam longint StopLimit = 600000;
  localparam longint StopRedraw = 4096;

  // Random acknowledge drops: cycles in which pages get new jobs, the drain after them,
  // and the watchdog budget of the whole test, bring-up included. A drop is tried in at
  // most DropTries windows of the job it was drawn for.
  localparam longint DropRunCycles = 400000;
  localparam longint DropDrainCycles = 500000;
  localparam longint DropBudget = 1500000;
  localparam int unsigned DropTries = 6;
  localparam int unsigned DropMinimum = 3;

  // Where in a window of the victim its acknowledge falls: a number of cycles after the
  // rise, right after a read or write burst command of a code step, or while the data of
  // a mode-register read is still owed
  typedef enum int {
    DROP_OFFSET,
    DROP_BURST,
    DROP_MRR
  } drop_style_e;

  // Settings that the Scheduling section's rules read
  typedef struct {
    bit engine_enable;
    int unsigned quantum_unit;
    int unsigned slice_min;
    int unsigned release_allow;
    int unsigned port_stall;
    bit enable[MaxSubch];
    int unsigned weight[MaxSubch];
    int unsigned slice_max[MaxSubch];
    int unsigned ack_timeout[MaxSubch];
    int unsigned release_timeout[MaxSubch];
    int unsigned response_window[MaxSubch];
    int unsigned budget[MaxSubch];
    // costliest piece of the programmed tables with the exit, per page (table rule)
    longint work_max[MaxSubch];
  } share_settings_t;

  localparam longint WaitTarget = 40000;
  localparam int unsigned StFairnessUnmet = 7;

  // Overrun margin past the limit, and the slice maximum clamped so that the overrun
  // stays inside the ownership watchdog
  function automatic longint overrun_of(share_settings_t cfg);
    return 16 + longint'(cfg.port_stall);
  endfunction

  function automatic longint slice_max_of(share_settings_t cfg, int unsigned s);
    longint top;
    top = longint'(SliceMaxCycles) - overrun_of(cfg);
    return (cfg.slice_max[s] > top) ? top : longint'(cfg.slice_max[s]);
  endfunction

  // Grant rule: for every enabled page, one visit of every other enabled page
  function automatic longint grant_bound_of(share_settings_t cfg, int unsigned subch,
                                            int unsigned subchs);
    longint bound;
    bound = 0;
    for (int j = 0; j < subchs; j++)
      if (cfg.enable[j] && j != subch)
        bound += slice_max_of(cfg, j) + cfg.port_stall + cfg.release_timeout[j] +
                 cfg.response_window[j] + 64;
    return bound;
  endfunction

  function automatic string grant_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++)
      if (cfg.enable[s] && grant_bound_of(cfg, s, subchs) > WaitTarget)
        return $sformatf("grant bound of subch %0d is %0d cycles", s,
                         grant_bound_of(cfg, s, subchs));
    return "";
  endfunction

  // No-progress rule: one credit lifts the deficit left by any slice (at worst the
  // overrun margin below zero) to a limit past the acknowledge and a minimum slice
  function automatic string progress_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++) begin
      longint quantum;
      if (!cfg.enable[s]) continue;
      quantum = longint'(cfg.weight[s]) * cfg.quantum_unit;
      if (quantum > slice_max_of(cfg, s)) quantum = slice_max_of(cfg, s);
      if (quantum < longint'(cfg.ack_timeout[s]) + cfg.slice_min + overrun_of(cfg))
        return $sformatf("subch %0d clamped quantum %0d below acknowledge timeout %0d, slice_min %0d and overrun %0d",
                         s, quantum, cfg.ack_timeout[s], cfg.slice_min, overrun_of(cfg));
    end
    return "";
  endfunction

  // Table rule: the minimum slice holds the costliest piece of the tables with its exit
  function automatic string table_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++)
      if (cfg.enable[s] && cfg.work_max[s] > cfg.slice_min)
        return $sformatf("subch %0d costliest piece %0d above slice_min %0d", s,
                         cfg.work_max[s], cfg.slice_min);
    return "";
  endfunction

  // Budget rule: a page with its whole budget left is eligible
  function automatic longint budget_reserve_of(share_settings_t cfg, int unsigned s);
    longint release_part;
    release_part = (cfg.release_timeout[s] > cfg.release_allow) ? cfg.release_timeout[s] :
                   cfg.release_allow;
    return release_part + overrun_of(cfg);
  endfunction

  function automatic string budget_rule_issue(share_settings_t cfg, int unsigned subchs);
    for (int s = 0; s < subchs; s++)
      if (cfg.enable[s] &&
          cfg.budget[s] < budget_reserve_of(cfg, s) + cfg.ack_timeout[s] + cfg.slice_min)
        return $sformatf("subch %0d budget %0d below reserve %0d, acknowledge timeout %0d and slice_min %0d",
                         s, cfg.budget[s], budget_reserve_of(cfg, s), cfg.ack_timeout[s],
                         cfg.slice_min);
    return "";
  endfunction

  // Every refused rule, empty when all hold
  function automatic string refused_rules_issue(share_settings_t cfg, int unsigned subchs);
    string why;
    why = grant_rule_issue(cfg, subchs);
    if (progress_rule_issue(cfg, subchs) != "")
      why = (why == "") ? progress_rule_issue(cfg, subchs) :
                          {why, ", ", progress_rule_issue(cfg, subchs)};
    if (table_rule_issue(cfg, subchs) != "")
      why = (why == "") ? table_rule_issue(cfg, subchs) :
                          {why, ", ", table_rule_issue(cfg, subchs)};
    if (budget_rule_issue(cfg, subchs) != "")
      why = (why == "") ? budget_rule_issue(cfg, subchs) :
                          {why, ", ", budget_rule_issue(cfg, subchs)};
    return why;
  endfunction

  function automatic longint swing_of(share_settings_t cfg, int unsigned s);
    return longint'(cfg.slice_min) + 32 + cfg.port_stall;
  endfunction

  // Time of a visit charged to nobody: the release and the handoff
  function automatic longint uncharged_of(share_settings_t cfg, int unsigned s);
    return longint'(cfg.release_timeout[s]) + cfg.response_window[s] + 8;
  endfunction


  // Fairness rule, per enabled page s, with W the window:
  //   20 * R * B_s <= q_s * F, B_s = (Q - q_s)(q_s + e_s) + q_s(E - e_s), F = Q(W - 2H) - EH
  // B_s * R / (q_s * F) is the rule's bound on the share error of s relative to its
  // target share.
  function automatic void fairness_terms(share_settings_t cfg, int unsigned s, int unsigned subchs,
                                         output longint left, output longint right,
                                         output longint floor);
    longint quantum;
    longint total;
    longint swings;
    longint uncharged;
    longint round;
    total = 0;
    swings = 0;
    uncharged = 0;
    for (int j = 0; j < subchs; j++)
      if (cfg.enable[j]) begin
        total += longint'(cfg.weight[j]) * cfg.quantum_unit;
        swings += swing_of(cfg, j);
        uncharged += uncharged_of(cfg, j);
      end
    quantum = longint'(cfg.weight[s]) * cfg.quantum_unit;
    round = total + uncharged;
    floor = total * (longint'(FairWindow) - 2 * uncharged) - swings * uncharged;
    left = 20 * round * ((total - quantum) * (quantum + swing_of(cfg, s)) +
                         quantum * (swings - swing_of(cfg, s)));
    right = quantum * floor;
  endfunction

  // A page whose quantum and swing overrun its slice maximum puts every enabled page
  // outside the rule
  function automatic bit fairness_unmet(share_settings_t cfg, int unsigned s, int unsigned subchs);
    longint left;
    longint right;
    longint floor;
    if (!cfg.enable[s]) return 1'b0;
    for (int j = 0; j < subchs; j++)
      if (cfg.enable[j] &&
          longint'(cfg.weight[j]) * cfg.quantum_unit + swing_of(cfg, j) > slice_max_of(cfg, j))
        return 1'b1;
    fairness_terms(cfg, s, subchs, left, right, floor);
    return floor <= 0 || left > right;
  endfunction

  // The rule's bound as a fraction of the target share, 1.0 where nothing is bounded
  function automatic real fairness_bound(share_settings_t cfg, int unsigned s, int unsigned subchs);
    longint left;
    longint right;
    longint floor;
    fairness_terms(cfg, s, subchs, left, right, floor);
    if (right <= 0) return 1.0;
    return real'(left) / (20.0 * real'(right));
  endfunction

  // Example step tables and mode-register table of the interface specification, entry
  // by entry, and the fields the plants and models need to follow them
  localparam int unsigned ExampleEntries = 11;
  localparam logic [63:0] ExampleTables[NumKinds][ExampleEntries] = '{
      '{64'h10000000_00040008, 64'h50830003_02045A3C, 64'h70000000_00000000,
        64'h10000000_00050008, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0},
      '{64'h10000000_00060008, 64'h30000000_00000006, 64'h50430003_02045A3C,
        64'h50630003_02045A3C, 64'h70000000_00000000, 64'h30000380_00000006,
        64'h10000000_00050008, 64'h0, 64'h0, 64'h0, 64'h0},
      '{64'h10000000_00000008, 64'h10000000_00010008, 64'h10000000_00020008,
        64'h30000000_00000006, 64'h50030003_02045A3C, 64'h70000000_00000000,
        64'h30000380_00000006, 64'h10000000_00030008, 64'h0, 64'h0, 64'h0},
      '{64'h30000000_00000006, 64'h50AB0003_02045A3C, 64'h70000000_00000000,
        64'h30000380_00000006, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0},
      '{64'h10000000_00000008, 64'h10000000_00010008, 64'h10000000_00020008,
        64'h30000000_00000006, 64'h60000140_84040020, 64'h50230003_02045A3C,
        64'h50030003_02045A3C, 64'h70000000_00000000, 64'h30000380_00000006,
        64'h10000000_00030008, 64'h0},
      '{64'h30000000_00000006, 64'h60027140_84040032, 64'h50AB0003_02045A3C,
        64'h70000000_00000000, 64'h30000380_00000006, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0,
        64'h0},
      '{64'h10000000_00080008, 64'h40000000_00000030, 64'h20000000_00290008,
        64'h20000000_004A0008, 64'h70000000_00000000, 64'h10000000_000B0008, 64'h0, 64'h0,
        64'h0, 64'h0, 64'h0}};
  localparam int unsigned ExampleMrEntries = 12;
  localparam logic [15:0] ExampleMrTable[ExampleMrEntries] = '{
      16'h3C1A, 16'h5A1B, 16'h0119, 16'h0019, 16'h0202, 16'h0002, 16'h0102, 16'h200A,
      16'h102D, 16'h002E, 16'h002F, 16'h002D};
  localparam logic [15:0] ExamplePattern = 16'h5A3C;
  localparam int unsigned ExampleBursts = 3;
  localparam int unsigned ExampleGap = 2;
  localparam int unsigned ExampleSettle = 4;
  localparam int unsigned ExampleRcd = 6;
  localparam int unsigned ExampleRp = 6;
  localparam int unsigned ExampleMrd = 8;
  localparam byte unsigned ExampleTrainAddress = 8'd25;
  localparam byte unsigned ExamplePatternLowAddress = 8'd26;
  localparam byte unsigned ExamplePatternHighAddress = 8'd27;
  localparam byte unsigned ExampleModeAddress = 8'd2;
  localparam byte unsigned ExampleVrefAddress = 8'd10;
  localparam byte unsigned ExampleOscLowAddress = 8'd46;
  localparam byte unsigned ExampleOscHighAddress = 8'd47;

  // A command or delay write of one page, with the window it fell in
  typedef struct {
    longint cycle;
    int unsigned window;
    bit is_write;
    cmd_t cmd;
    dly_write_t write;
  } page_event_t;

  // Code steps of the leveling sweep that may lose their window
  localparam int unsigned DropFirstStep = 2;
  localparam int unsigned DropLastStep = 6;

  // Cycle budget of the drop test: reset, cleanup, drop and recovery, then the second
  // leveling at about 50 cycles a code, with a quarter to spare
  localparam longint DropFixedCycles = 4000;
  localparam longint DropCodeCycles = 64;

  // Step-table costs of the Slices and the sequencer section for the table rule. A kind
  // costs the largest of its first piece after the pass start and the prologue with the
  // exit, its cleanup piece with the margin, and for a Vref kind a resumed row's Vref
  // write and first code step after the pass start and the prologue with the exit. The
  // exit is the write-back of the kind's widest swept field, the Vref restore, the
  // epilogue and 16 cycles. Returns -1 for a table with nothing to run.
  function automatic longint entry_cost(logic [63:0] entry, longint data_timeout);
    longint cost;
    cost = 1 + longint'(entry[15:0]);
    if (entry[63:60] == 4'd2) cost += data_timeout;
    return cost;
  endfunction

  function automatic longint table_work(logic [63:0] entries[], int unsigned kind,
                                        int unsigned nibbles, longint data_timeout);
    int first_body;
    int epilogue_at;
    int end_at;
    longint pass_start;
    longint prologue;
    longint epilogue;
    longint worst_piece;
    longint widest_back;
    longint vref_restore;
    longint vref_fold;
    longint row_start;
    longint row_step;
    longint cleanup;
    longint exit_cost;
    longint work;
    int count;
    first_body = -1;
    epilogue_at = -1;
    end_at = entries.size();
    foreach (entries[i])
      if (entries[i][63:60] == 4'd0) begin
        end_at = i;
        break;
      end
    if (end_at == 0) return -1;
    for (int i = 0; i < end_at; i++) begin
      if (first_body < 0 && (entries[i][63:60] == 4'd5 || entries[i][63:60] == 4'd6))
        first_body = i;
      if (epilogue_at < 0 && entries[i][63:60] == 4'd7) epilogue_at = i;
    end
    if (first_body < 0) first_body = (epilogue_at < 0) ? end_at : epilogue_at;
    pass_start = 32 + 2 * longint'(nibbles) + 24;

    prologue = 0;
    count = 0;
    for (int i = 0; i < first_body && i < ((epilogue_at < 0) ? end_at : epilogue_at); i++) begin
      prologue += entry_cost(entries[i], data_timeout);
      count++;
    end
    prologue += (count + 7) / 8;
    epilogue = 0;
    count = 0;
    if (epilogue_at >= 0)
      for (int i = epilogue_at + 1; i < end_at; i++) begin
        epilogue += entry_cost(entries[i], data_timeout);
        count++;
      end
    epilogue += (count + 7) / 8;

    // Vref kinds: row start, fold and Vref restore of the first OP_VREF
    vref_restore = 0;
    vref_fold = 0;
    row_start = -1;
    row_step = 0;
    worst_piece = 0;
    widest_back = 0;
    for (int i = first_body; i < end_at && (epilogue_at < 0 || i < epilogue_at); i++)
      if (entries[i][63:60] == 4'd6 && (kind == KIND_RD_VREF || kind == KIND_WR_VREF)) begin
        longint wait_cycles;
        wait_cycles = entries[i][15:0];
        if (kind == KIND_RD_VREF) begin
          vref_restore = 2 * longint'(nibbles);
          vref_fold = 5 * longint'(nibbles) + 8;
          row_start = 2 * longint'(nibbles) + wait_cycles + 8;
        end else begin
          vref_restore = 1 + wait_cycles;
          vref_fold = 1 + wait_cycles + 9 * longint'(nibbles) + 8;
          row_start = 1 + wait_cycles + 8;
        end
        worst_piece = longint'(nibbles) + 48;
        if (vref_fold > worst_piece) worst_piece = vref_fold;
        break;
      end

    // sweeps and the other body entries, each with the largest exit of the kind
    for (int i = first_body; i < end_at && (epilogue_at < 0 || i < epilogue_at); i++) begin
      logic [63:0] e;
      e = entries[i];
      if (e[63:60] == 4'd5) begin
        int unsigned field;
        longint writes;
        longint step;
        longint gap;
        longint commit;
        bit row_sweep;
        field = e[55:53];
        row_sweep = (vref_restore != 0) && i > 0 && entries[i-1][63:60] == 4'd6;
        if (row_sweep) field = (kind == KIND_RD_VREF) ? DLY_RD_DQS : DLY_WR_DQ;
        if (kind == KIND_RD_GATE) writes = 2 * longint'(nibbles);
        else if (field == DLY_RD_DQ || field == DLY_WR_DQ) writes = 4 * longint'(nibbles);
        else writes = nibbles;
        gap = (e[31:24] == 0) ? 1 : e[31:24];
        step = 2 * writes + e[23:16] + longint'(e[39:32]) * gap + data_timeout +
               longint'(nibbles) + 8;
        if (e[51] && kind != KIND_WR_LEVEL) step += longint'(e[39:32]) * gap;
        if (kind == KIND_WR_LEVEL) commit = 19 * longint'(nibbles) + 8;
        else if (kind == KIND_RD_GATE) commit = 13 * longint'(nibbles) + 8;
        else commit = 2 * writes + longint'(nibbles) + 8;
        if (step > worst_piece) worst_piece = step;
        if (commit > worst_piece) worst_piece = commit;
        if (row_sweep) row_step = step;
        if (2 * writes > widest_back) widest_back = 2 * writes;
      end else if (e[63:60] != 4'd6) begin
        if (entry_cost(e, data_timeout) > worst_piece) worst_piece = entry_cost(e, data_timeout);
      end
    end

    exit_cost = widest_back + vref_restore + epilogue + 16;
    cleanup = pass_start + widest_back + epilogue + vref_restore + vref_fold + 16;
    if (kind == KIND_WR_LEVEL || kind == KIND_RD_GATE) cleanup += 18;
    work = pass_start + prologue + worst_piece + exit_cost;
    if (cleanup > work) work = cleanup;
    if (row_start >= 0 && pass_start + prologue + row_start + row_step + exit_cost > work)
      work = pass_start + prologue + row_start + row_step + exit_cost;
    return work;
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

    // Waits for a working slice: one that sends a read, write or mode-register read of
    // its subchannel, which every code step and every OP_MRR does, or in which the job
    // ends. A slice that only commits counts as not working, so this measure can only
    // run long.
    longint share_work_from[MaxSubch];
    longint share_work_wait[MaxSubch];
    longint share_largest_work_wait[MaxSubch];
    bit share_worked[MaxSubch];
    int unsigned share_idle_slices[MaxSubch];
    int unsigned share_jobs_q[MaxSubch];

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
        share_work_from[s] = -1;
        share_work_wait[s] = -1;
        share_largest_work_wait[s] = 0;
        share_worked[s] = 1'b0;
        share_idle_slices[s] = 0;
        share_jobs_q[s] = grant_check.outstanding[s];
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
        // working slices
        if (req && !share_req_q[s]) begin
          share_work_wait[s] = (share_work_from[s] >= 0) ? now - share_work_from[s] : -1;
          share_worked[s] = 1'b0;
        end
        if (req && vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == s &&
            (vif.cmd.kind == CMD_RD || vif.cmd.kind == CMD_WR || vif.cmd.kind == CMD_MRR))
          share_worked[s] = 1'b1;
        if (grant_check.outstanding[s] < share_jobs_q[s]) share_worked[s] = 1'b1;
        if (!req && share_req_q[s]) begin
          if (share_worked[s]) begin
            if (share_work_wait[s] > share_largest_work_wait[s] && !share_skip[s])
              share_largest_work_wait[s] = share_work_wait[s];
            share_work_from[s] = -1;
          end else begin
            share_idle_slices[s]++;
          end
        end
        if (grant_check.outstanding[s] == 0) share_work_from[s] = -1;
        else if (!req && !ack && share_work_from[s] < 0) share_work_from[s] = now;
        share_jobs_q[s] = grant_check.outstanding[s];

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
        if (share_watch_on && vif.block_rst_n) share_sample();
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
    task keep_busy(logic [MaxSubch-1:0] pages, train_kind_e kind, longint cycles,
                   int fenced_page = -1);
      logic [31:0] data;
      logic [MaxSubch-1:0] watched;
      longint stop;
      stop = now + cycles;
      watched = MaxSubch'((1 << num_subch) - 1);
      if (fenced_page >= 0) watched[fenced_page] = 1'b0;
      while (now < stop) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < num_subch; s++)
          if (data[s] && pages[s]) begin
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            submit_kind(s, kind, MaxRanks'(1));
          end
        if ((vif.fenced & watched) != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(16);
      end
    endtask

    // A victim drawn from the seed with read DQS trained on every rank, so that its
    // tracking can move. Every page can run write-drift jobs with no delay write, one
    // slice each, and the slices are at most 2,048 cycles.
    task quiet_victim_start(int unsigned dly_pct, ref share_settings_t cfg,
                            output int unsigned victim);
      logic [MaxSubch-1:0] pages;
      choose_addresses();
      set_backpressure(100, dly_pct);
      victim = pick_victim();
      focus = victim;
      pages = MaxSubch'((1 << num_subch) - 1);
      if (num_subch < 3) tb_fail("the test needs at least three subchannels");
      start_run(0);
      grant_check_start();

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
      fit_slice_min(cfg, (plain_work(128, DLY_RD_DQS) > quiet_work(DriftWait, 128)) ?
                         plain_work(128, DLY_RD_DQS) : quiet_work(DriftWait, 128));
      engine_on("engine enable at the register defaults");
      wait_clean(pages, 60000);
      grant_check.active = 1'b1;
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 1, 300000);
      apb.write(page_addr(victim, PageIrqStatus), 32'h2);
    endtask

    // The candidate's PHY-update window held by delay-port backpressure while the others
    // keep the engine busy with jobs that write no delay: the candidate is fenced for the
    // port stall, the others are granted within the grant bound, and after recovery the
    // candidate is granted within it too
    task test_grant_upd_held();
      share_settings_t cfg;
      logic [31:0] data;
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] others;
      int unsigned victim;
      longint grant_bound;
      longint start;
      longint held_from;
      longint ready_at;
      longint victim_rise;

      monitor.cycle_budget = 600000;
      quiet_victim_start(100, cfg, victim);
      pages = MaxSubch'((1 << num_subch) - 1);
      others = pages & ~(MaxSubch'(1) << victim);
      grant_bound = grant_bound_of(cfg, victim, num_subch);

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

      // Hold the port as soon as a victim window opens, then give it a job. The held
      // tracking write passes the port-stall limit, so the victim is fenced with its write
      // withdrawn, and the others go on being granted while the port stays held for them.
      start = now;
      while (!(vif.phyupd_req[victim] && vif.phyupd_ack[victim])) begin
        tick();
        if (now - start > 20000) tb_fail("no PHY-update window of the victim in 20000 cycles");
      end
      fences.predict(victim, ERR_PORT_STALL, REF_PORT_STALL, cfg.port_stall + 4);
      dly_ready_force = 1;
      held_from = now;
      // the count runs while a tracking write of the victim waits
      while (!(vif.dly_valid && vif.dly_write.subch == victim)) begin
        tick();
        if (now - held_from > 2000) tb_fail("no tracking write of the victim on offer");
      end
      fences.reference_seen(victim, now);
      submit(victim, MaxRanks'(1));
      share_clear();
      share_skip[victim] = 1'b1;
      keep_busy(others, KIND_WR_DRIFT, HoldCycles, victim);
      if (!vif.fenced[victim]) tb_fail("the victim not fenced while its update window was held");
      read_field(victim, PageErrorInfo, data);
      if (data[3:0] != ERR_PORT_STALL)
        tb_fail($sformatf("subch %0d ERROR_INFO 0x%08h, cause %0d expected", victim, data,
                          ERR_PORT_STALL));
      if (vif.phyupd_req[victim]) tb_fail("the victim's update request still up after its fence");
      for (int s = 0; s < num_subch; s++)
        if (others[s] && share_rises[s] < 3)
          tb_fail($sformatf("subch %0d granted %0d times in %0d cycles with the port held",
                            s, share_rises[s], HoldCycles));
      $display("HELD victim=%0d held_cycles=%0d fence_latency=%0d substitutes=%0d worst_handoff=%0d handoffs=%0d",
               victim, now - held_from, fences.latency(victim), grant_check.substitutes,
               share_worst_handoff, share_handoffs);

      // release and recovery: nothing is dirty after an update-window fault, and the
      // victim is granted again within the grant bound of its next submit
      dly_ready_force = 0;
      read_field(victim, PageStatus, data);
      if (data[StDirty]) tb_fail($sformatf("subch %0d dirty after an update-window fence", victim));
      mstr_mc[victim].mode = MC_GOOD;
      upd_mc[victim].mode = MC_GOOD;
      apb.write(page_addr(victim, PageCtrl), 32'h101);
      start = now;
      while (vif.fenced[victim]) begin
        tick();
        if (now - start > 4000) tb_fail("fence not cleared after recovery");
      end
      apb.write(page_addr(victim, PageIrqStatus), 32'hF);
      ready_at = now;
      submit(victim, MaxRanks'(1));
      while (!vif.phymstr_req[victim]) begin
        tick();
        if (now - ready_at > grant_bound)
          tb_fail($sformatf("victim not granted %0d cycles after its submit, bound %0d",
                            now - ready_at, grant_bound));
        if ((vif.fenced & others) != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      end
      victim_rise = now;
      ticks(2000);

      $display("GRANT_HELD victim_wait=%0d bound=%0d worst_other_wait=%0d worst_handoff=%0d handoff_bound=%0d",
               victim_rise - ready_at, grant_bound, largest_other_wait(), share_worst_handoff,
               HandoffCycles);
      grant_check.report("held");
      if (largest_other_wait() > grant_bound)
        tb_fail($sformatf("a subchannel with budget left waited %0d cycles, bound %0d",
                          largest_other_wait(), grant_bound));
      if (share_worst_handoff > HandoffCycles)
        tb_fail($sformatf("the engine stayed free %0d cycles with a subchannel waiting",
                          share_worst_handoff));
      if ((vif.fenced & others) != '0) tb_fail($sformatf("fenced %b", vif.fenced));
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
    // Cost of the quiet write-drift table
    function longint quiet_work(int unsigned wait_cycles, longint data_timeout);
      logic [63:0] entries[];
      entries = new[6];
      entries[0] = step_mrw(0, setup.tmrd);
      entries[1] = step_wait(wait_cycles);
      entries[2] = step_mrr(1, MRR_TO_NONE, setup.tmrd);
      entries[3] = step_epilogue();
      entries[4] = step_mrw(2, setup.tmrd);
      entries[5] = step_end();
      return table_work(entries, KIND_WR_DRIFT, num_nibbles, data_timeout);
    endfunction

    // The settings as the registers hold them with tables of the given cost, SLICE_MIN
    // raised to that cost where it is short, and the quantum unit raised where the
    // no-progress rule then asks for it
    task fit_slice_min(ref share_settings_t cfg, input longint work);
      longint need;
      read_settings(cfg);
      for (int s = 0; s < MaxSubch; s++) cfg.work_max[s] = (s < num_subch) ? work : 0;
      if (cfg.slice_min < work) begin
        cfg.slice_min = int'(work);
        apb.write(GlbSliceMin, cfg.slice_min);
      end
      for (int s = 0; s < num_subch; s++) begin
        longint quantum;
        need = longint'(cfg.ack_timeout[s]) + cfg.slice_min + overrun_of(cfg);
        quantum = longint'(cfg.weight[s]) * cfg.quantum_unit;
        if (cfg.weight[s] != 0 && quantum < need && slice_max_of(cfg, s) >= need) begin
          cfg.quantum_unit = int'((need + cfg.weight[s] - 1) / cfg.weight[s]);
          apb.write(GlbQuantum, cfg.quantum_unit);
        end
      end
      cfg.engine_enable = 1'b1;
      if (refused_rules_issue(cfg, num_subch) != "")
        tb_fail($sformatf("settings outside the rules: %s", refused_rules_issue(cfg, num_subch)));
    endtask

    // Cost of the plain read-centering table of program_tables, the only kind it programs
    function longint plain_work(longint data_timeout, dly_field_e field = DLY_RD_DQ);
      logic [63:0] entries[];
      entries = new[9];
      entries[0] = step_mrw(setup.rtm_index, setup.tmrd);
      entries[1] = step_mrw(setup.pattern_low_index, setup.tmrd);
      entries[2] = step_mrw(setup.pattern_high_index, setup.tmrd);
      entries[3] = step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row, setup.trcd);
      entries[4] = step_sweep(field, 1'b0, 1'b0, setup.hyst, setup.threshold, setup.bursts,
                              setup.burst_gap, setup.settle, setup.pattern);
      entries[5] = step_epilogue();
      entries[6] = step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp);
      entries[7] = step_mrw(setup.exit_index, setup.tmrd);
      entries[8] = step_end();
      return table_work(entries, KIND_RD_CENTER, num_nibbles, data_timeout);
    endfunction

    // Every refused rule met and no page flagged by the fairness rule
    function bit share_fits(share_settings_t cfg);
      if (refused_rules_issue(cfg, num_subch) != "") return 1'b0;
      for (int s = 0; s < num_subch; s++) if (fairness_unmet(cfg, s, num_subch)) return 1'b0;
      return 1'b1;
    endfunction

    // The widest spread of page 0 over seven light pages that the rules accept, each light
    // weight at the smallest quantum unit the no-progress rule allows. Returns the unit,
    // or 0 when nothing fits.
    function int unsigned widest_spread(share_settings_t cfg,
                                        output int unsigned weights[MaxSubch]);
      share_settings_t trial;
      longint need;
      int unsigned unit;
      real best;
      need = longint'(cfg.ack_timeout[0]) + cfg.slice_min + overrun_of(cfg);
      unit = 0;
      best = 0.0;
      weights = cfg.weight;
      for (int light = 1; light <= 64; light++) begin
        int unsigned light_unit;
        light_unit = int'((need + light - 1) / light);
        trial = cfg;
        trial.quantum_unit = light_unit;
        for (int s = 1; s < MaxSubch; s++) trial.weight[s] = light;
        for (int heavy = light; heavy <= 255; heavy++) begin
          trial.weight[0] = heavy;
          if (!share_fits(trial)) break;
          if (real'(heavy) / real'(light) > best + 1.0e-9) begin
            best = real'(heavy) / real'(light);
            unit = light_unit;
            weights = trial.weight;
          end
        end
      end
      return unit;
    endfunction

    // Eight subchannels retraining without a break, every share against its weight's
    // share over sliding 262,144-cycle windows. The plain read-centering table at a data
    // timeout of 24 sets SLICE_MIN, the other registers keep their reset values, and the
    // weights and quantum unit are the edge of what the rules accept: the longest round
    // at equal weights (`spread` 0), the longest at weights 7,5,6,5,7,5,6,5 (1), or the
    // widest spread of one heavy page over seven light ones (2).
    task test_share(string label, int spread);
      share_settings_t cfg;
      share_settings_t trial;
      int unsigned weights[MaxSubch];
      int unsigned unit;
      longint start;
      monitor.cycle_budget = 60000 + 200000 + FairWindow + FairExtra + 200000;
      plain_share_start();
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageDataTimeout), 32'd24);
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageCtrl), 32'h1);
      read_settings(cfg);
      for (int s = 0; s < MaxSubch; s++) cfg.work_max[s] = (s < num_subch) ? plain_work(24) : 0;
      cfg.slice_min = int'(plain_work(24));
      cfg.engine_enable = 1'b1;

      // the edge of the rules, found by search
      unit = 0;
      if (spread == 2) begin
        unit = widest_spread(cfg, weights);
      end else begin
        // equal weights of 4, or the smallest levels w + 2, w, w + 1, w, ... that fit
        for (int level = (spread == 0) ? 4 : 1; level <= 64 && unit == 0; level++) begin
          foreach (weights[s])
            weights[s] = (spread == 0) ? 4 :
                         ((s % 4 == 0) ? level + 2 : ((s % 2 == 0) ? level + 1 : level));
          trial = cfg;
          trial.weight = weights;
          for (int u = 4095; u > 0; u--) begin
            trial.quantum_unit = u;
            if (share_fits(trial)) begin
              unit = u;
              break;
            end
          end
          if (spread == 0) break;
        end
      end
      if (unit == 0) tb_fail($sformatf("%s: no settings inside the rules", label));
      cfg.quantum_unit = unit;
      cfg.weight = weights;
      for (int s = 0; s < MaxSubch; s++) fair_weight[s] = weights[s];
      $display("SHARE_SETTINGS %s quantum_unit=%0d slice_min=%0d weights=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d ack_timeout=%0d port_stall=%0d",
               label, unit, cfg.slice_min, weights[0], weights[1], weights[2], weights[3],
               weights[4], weights[5], weights[6], weights[7], cfg.ack_timeout[0],
               cfg.port_stall);
      for (int s = 0; s < num_subch; s++)
        if (fairness_unmet(cfg, s, num_subch))
          tb_fail($sformatf("%s: subch %0d settings outside the fairness rule", label, s));
      if (refused_rules_issue(cfg, num_subch) != "")
        tb_fail($sformatf("%s: settings outside the rules: %s", label,
                          refused_rules_issue(cfg, num_subch)));
      apb.write(GlbQuantum, unit);
      apb.write(GlbSliceMin, cfg.slice_min);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageWeight), weights[s]);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
      end
      engine_on("engine enable inside the setting rules");
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);
      grant_check.active = 1'b1;
      measure_shares(2, start);
      $display("FAIR_RUN %s unit=%0d slice_min=%0d release_timeout=%0d", label, unit,
               cfg.slice_min, cfg.release_timeout[0]);
      report_fairness(start);
    endtask

    // Shares with short jobs on some pages and long ones on the others, against the
    // bound of the fairness rule. Even pages run write-drift jobs, which end
    // within one quantum, and odd pages run read centering on rank 0 over many slices,
    // each page with its next job always queued. `mode` 0 keeps the register defaults.
    // Mode 1 keeps them but for the weights: page 0 at the heaviest weight the rule
    // accepts, page 2 at 5 and the others at 4. Mode 2 takes the widest spread of page 0
    // over seven light pages and the quantum unit that the rules accept, found as
    // share_spread finds them, with only the two tables programmed and SLICE_MIN at
    // their cost.
    task test_share_short(string label, int mode);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      int unsigned weights[MaxSubch];
      logic [31:0] data;
      longint work;

      monitor.cycle_budget = 400000 + FairWindow + FairExtra + 200000;
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_ALL, 1'b0, focus, 90);
      if (mode == 2)
        for (int k = 0; k < NumKinds; k++)
          if (k != KIND_RD_CENTER && k != KIND_WR_DRIFT) write_step(k, 0, step_end());
      for (int s = 0; s < MaxSubch; s++)
        fair_kinds[s] = NumKinds'(1 << ((s % 2 == 0) ? KIND_WR_DRIFT : KIND_RD_CENTER));
      enable_pages(pages);
      read_settings(cfg);

      if (mode == 1) begin
        cfg.weight[2] = 5;
        for (int heavy = cfg.weight[1]; heavy <= 255; heavy++) begin
          share_settings_t trial;
          trial = cfg;
          trial.weight[0] = heavy;
          trial.engine_enable = 1'b1;
          if (!share_fits(trial)) break;
          cfg.weight[0] = heavy;
        end
      end else if (mode == 2) begin
        read_field(0, PageDataTimeout, data);
        work = table_work_of(KIND_RD_CENTER, data[15:0]);
        if (table_work_of(KIND_WR_DRIFT, data[15:0]) > work)
          work = table_work_of(KIND_WR_DRIFT, data[15:0]);
        for (int s = 0; s < MaxSubch; s++) cfg.work_max[s] = (s < num_subch) ? work : 0;
        cfg.slice_min = int'(work);
        cfg.engine_enable = 1'b1;
        cfg.quantum_unit = widest_spread(cfg, weights);
        if (cfg.quantum_unit == 0) tb_fail($sformatf("%s: no settings inside the rules", label));
        cfg.weight = weights;
        apb.write(GlbSliceMin, cfg.slice_min);
        apb.write(GlbQuantum, cfg.quantum_unit);
      end
      for (int s = 0; s < num_subch; s++) begin
        fair_weight[s] = cfg.weight[s];
        if (mode != 0) apb.write(page_addr(s, PageWeight), cfg.weight[s]);
      end
      for (int s = num_subch; s < MaxSubch; s++) fair_weight[s] = 0;
      check_rules(cfg, $sformatf("%s: settings outside the rules", label));
      share_settings_line(label, cfg);
      for (int s = 0; s < num_subch; s++)
        if (fairness_unmet(cfg, s, num_subch))
          tb_fail($sformatf("%s: subch %0d outside the fairness rule, bound %0.4f", label, s,
                            fairness_bound(cfg, s, num_subch)));

      engine_on($sformatf("engine enable for %s", label));
      wait_clean(pages, 400000);
      measure_full_queues(label, cfg, "");
    endtask

    // Shares at the register defaults with the example tables, every controller
    // acknowledging and releasing one cycle before its timeout. Every page runs write
    // Vref 2D jobs (`mix` clear), or page s runs jobs of kind s modulo seven (set), each
    // page with its next job always queued. STATUS.fairness_unmet of every page must
    // follow the fairness rule.
    task test_share_defaults(string label, bit mix);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      string flag_issue;

      monitor.cycle_budget = 600000 + FairWindow + FairExtra + 200000;
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_NONE, 1'b0, focus);
      for (int s = 0; s < MaxSubch; s++)
        fair_kinds[s] = NumKinds'(1 << (mix ? s % NumKinds : KIND_WR_VREF));
      enable_pages(pages);
      read_settings(cfg);
      for (int s = 0; s < MaxSubch; s++) fair_weight[s] = (s < num_subch) ? cfg.weight[s] : 0;
      check_rules(cfg, $sformatf("%s: register defaults outside the rules", label));
      share_settings_line(label, cfg);
      edge_controllers(cfg);

      engine_on($sformatf("engine enable for %s", label));
      wait_clean(pages, 600000);
      flag_issue = "";
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageStatus, data);
        $display("FAIRNESS_FLAG %s subch=%0d flag=%0d rule=%0d bound=%0.4f", label, s,
                 data[StFairnessUnmet], fairness_unmet(cfg, s, num_subch),
                 fairness_bound(cfg, s, num_subch));
        if (data[StFairnessUnmet] != fairness_unmet(cfg, s, num_subch) && flag_issue == "")
          flag_issue = $sformatf("subch %0d STATUS.fairness_unmet %0d, the fairness rule says %0d",
                                 s, data[StFairnessUnmet], fairness_unmet(cfg, s, num_subch));
      end
      measure_full_queues(label, cfg, flag_issue);
    endtask

    // Shares with every initial queue kept full, the grant model deferring its
    // disagreements to the end, and an issue found before the run reported after it
    task measure_full_queues(string label, share_settings_t cfg, string issue);
      longint start;
      grant_check.active = 1'b1;
      grant_check.defer = 1'b1;
      fair_keep_full = 1'b1;
      measure_shares(2, start);
      fair_keep_full = 1'b0;
      share_result_lines(label, cfg);
      if (issue != "") tb_fail(issue);
      report_fairness(start);
      grant_verdict();
    endtask

    function longint table_work_of(int unsigned kind, longint data_timeout);
      logic [63:0] entries[];
      entries = new[ExampleEntries];
      for (int e = 0; e < ExampleEntries; e++) entries[e] = ExampleTables[kind][e];
      return table_work(entries, kind, num_nibbles, data_timeout);
    endfunction

    function void share_settings_line(string label, share_settings_t cfg);
      $display("SHARE_SETTINGS %s quantum_unit=%0d slice_min=%0d weights=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d ack_timeout=%0d release_timeout=%0d port_stall=%0d",
               label, cfg.quantum_unit, cfg.slice_min, cfg.weight[0], cfg.weight[1],
               cfg.weight[2], cfg.weight[3], cfg.weight[4], cfg.weight[5], cfg.weight[6],
               cfg.weight[7], cfg.ack_timeout[0], cfg.release_timeout[0], cfg.port_stall);
    endfunction

    // Measured error and the rule's bound, page by page and at the worst page
    function void share_result_lines(string label, share_settings_t cfg);
      real worst_bound;
      worst_bound = 0.0;
      for (int s = 0; s < num_subch; s++) begin
        $display("SHARE_BOUND %s subch=%0d kinds=0x%02h weight=%0d worst_rel_error=%0.4f rule_bound=%0.5f",
                 label, s, fair_kinds[s], cfg.weight[s], worst_rel_error[s],
                 fairness_bound(cfg, s, num_subch));
        if (fairness_bound(cfg, s, num_subch) > worst_bound)
          worst_bound = fairness_bound(cfg, s, num_subch);
      end
      $display("SHARE_RESULT %s worst_rel_error=%0.4f subch=%0d rule_bound=%0.5f target=%0.2f",
               label, worst_share_error, worst_share_subch, worst_bound, FairTolerance);
    endfunction

    function void grant_verdict();
      grant_check.report("share");
      if (grant_check.deferred != 0)
        tb_fail($sformatf("%0d disagreements with the grant model, first: %s",
                          grant_check.deferred, grant_check.first_deferred));
    endfunction

    // Plants, models and sweep fields of the example tables. Every eye spans the whole
    // circle, so that each kind finds its edges and centers on every page.
    task example_start();
      train_start();
      setup.pattern = ExamplePattern;
      setup.hyst = 3;
      setup.threshold = 0;
      setup.bursts = ExampleBursts;
      setup.burst_gap = ExampleGap;
      setup.settle = ExampleSettle;
      setup.trcd = ExampleRcd;
      setup.trp = ExampleRp;
      setup.tmrd = ExampleMrd;
      setup.bank = 0;
      setup.row = 0;
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      train.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      train.wl_addr = ExampleModeAddress;
      train.wl_mask = 8'h02;
      train.gate_addr = ExampleModeAddress;
      train.gate_mask = 8'h01;
      train.vref_addr = ExampleVrefAddress;
      vref_address = ExampleVrefAddress;
      rtm_address = ExampleTrainAddress;
      for (int s = 0; s < num_subch; s++) begin
        plants[s].rtm_addr = ExampleTrainAddress;
        plants[s].rtm_mask = 8'h01;
        plants[s].pattern_low_addr = ExamplePatternLowAddress;
        plants[s].pattern_high_addr = ExamplePatternHighAddress;
        plants[s].wl_addr = ExampleModeAddress;
        plants[s].wl_mask = 8'h02;
        plants[s].gate_addr = ExampleModeAddress;
        plants[s].gate_mask = 8'h01;
        plants[s].dram_vref_addr = ExampleVrefAddress;
        plants[s].settle_cycles = ExampleSettle;
        plants[s].trcd_cycles = ExampleRcd;
        make_vref_plant(s);
      end
    endtask

    task program_example_tables();
      for (int i = 0; i < ExampleMrEntries; i++)
        apb.write(mr_addr(i), {16'h0, ExampleMrTable[i]});
      for (int k = 0; k < NumKinds; k++)
        for (int e = 0; e < ExampleEntries; e++) begin
          write_step(k, e, ExampleTables[k][e]);
          if (ExampleTables[k][e] == 64'h0) break;
        end
    endtask

    // A run on the example tables with every port ready and the grant model started,
    // the focus on page 0 or on a victim drawn from the seed, and plain eyes on no page,
    // the focus page or every page
    typedef enum int {EYES_NONE, EYES_FOCUS, EYES_ALL} eyes_e;

    task example_setup(eyes_e eyes, bit pick, output int unsigned victim,
                       input int unsigned dly_pct = 100);
      example_start();
      set_backpressure(100, dly_pct);
      victim = pick ? pick_victim() : 0;
      focus = victim;
      grant_check_start();
      // The plain eyes are drawn after the Vref plant, so they are widened again
      for (int s = 0; s < num_subch; s++)
        if (eyes == EYES_ALL || (eyes == EYES_FOCUS && s == victim)) begin
          make_plain_eyes(s);
          widen_vref_eyes(s);
        end
      program_example_tables();
    endtask

    task enable_pages(logic [MaxSubch-1:0] pages);
      for (int s = 0; s < num_subch; s++)
        if (pages[s]) begin
          apb.write(page_addr(s, PageIrqEnable), 32'h2);
          apb.write(page_addr(s, PageCtrl), 32'h1);
        end
    endtask

    task engine_on(string what);
      apb.write(GlbCtrl, 32'h1);
      apb.check(GlbCtrl, 32'h1, 32'h1, what);
    endtask

    function void check_rules(ref share_settings_t cfg, input string what);
      cfg.engine_enable = 1'b1;
      if (refused_rules_issue(cfg, num_subch) != "")
        tb_fail($sformatf("%s: %s", what, refused_rules_issue(cfg, num_subch)));
    endfunction

    // Costliest piece of the example tables at a data timeout
    function longint example_work(longint data_timeout);
      longint worst;
      worst = 0;
      for (int k = 0; k < NumKinds; k++) begin
        logic [63:0] entries[];
        entries = new[ExampleEntries];
        for (int e = 0; e < ExampleEntries; e++) entries[e] = ExampleTables[k][e];
        if (table_work(entries, k, num_nibbles, data_timeout) > worst)
          worst = table_work(entries, k, num_nibbles, data_timeout);
      end
      return worst;
    endfunction

    // Settings as the registers hold them
    task read_settings(ref share_settings_t cfg);
      logic [31:0] data;
      apb.read(GlbCtrl, data);
      cfg.engine_enable = data[0];
      apb.read(GlbQuantum, data);
      cfg.quantum_unit = data[11:0];
      apb.read(GlbSliceMin, data);
      cfg.slice_min = data[11:0];
      apb.read(GlbReleaseAllow, data);
      cfg.release_allow = data[9:0];
      apb.read(GlbPortStall, data);
      cfg.port_stall = data[9:0];
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = 1'b0;
        cfg.work_max[s] = 0;
        if (s >= num_subch) continue;
        read_field(s, PageCtrl, data);
        cfg.enable[s] = data[0];
        read_field(s, PageWeight, data);
        cfg.weight[s] = data[7:0];
        read_field(s, PageBudget, data);
        cfg.budget[s] = data[19:0];
        read_field(s, PageSliceMax, data);
        cfg.slice_max[s] = data[12:0];
        read_field(s, PageMstrTimeout, data);
        cfg.ack_timeout[s] = (data[11:0] == 0) ? 1 : data[11:0];
        cfg.release_timeout[s] = (data[27:16] == 0) ? 1 : data[27:16];
        read_field(s, PageUpdTimeout, data);
        cfg.response_window[s] = data[31:24];
        read_field(s, PageDataTimeout, data);
        cfg.work_max[s] = example_work(data[15:0]);
      end
    endtask

    // Every controller acknowledging one cycle before its timeout and releasing one cycle
    // before the release timeout
    function void edge_controllers(share_settings_t cfg);
      for (int s = 0; s < num_subch; s++) begin
        mstr_mc[s].mode = MC_DELAY;
        mstr_mc[s].delay_cycles = cfg.ack_timeout[s] - 2;
        mstr_mc[s].release_min = cfg.release_timeout[s] - 2;
        mstr_mc[s].release_max = cfg.release_timeout[s] - 2;
      end
    endfunction

    // Even pages run jobs of the kind under test, which take many slices, so that the
    // wait between two slices of one job is measured. Odd pages run write-drift jobs of
    // one slice each, which end within the run, so that the wait of a job that has just
    // become active is measured too.
    train_kind_e wait_kind;

    task submit_wait_job(int unsigned subch);
      if (subch % 2 == 0) submit_kind(subch, wait_kind, MaxRanks'(1));
      else submit_kind(subch, KIND_WR_DRIFT, MaxRanks'(1));
    endtask

    // Every active job's wait for the engine with the example tables programmed and every
    // controller acknowledging one cycle before its timeout and releasing one cycle before
    // the release timeout. With `worst` clear the registers keep their reset values;
    // with it set, both PHY-master timeouts are 2,000 and the slice maxima as long as the
    // grant rule accepts.
    task test_wait_worst(train_kind_e kind, bit worst);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      longint start;
      longint worst_wait;
      longint worst_work;
      int unsigned worst_subch;
      int unsigned jobs_done[MaxSubch];
      int unsigned idle_slices;
      string label;

      monitor.cycle_budget = 900000;
      wait_kind = kind;
      label = worst ? "worst settings" : "register defaults";
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_NONE, 1'b0, focus);
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageCtrl), 32'h1);
      read_settings(cfg);

      // the longest slices that keep every grant bound within the wait target, at weight
      // 1 and a quantum unit of the slice maximum
      if (worst) begin
        longint slice_max;
        slice_max = longint'(SliceMaxCycles) - overrun_of(cfg);
        for (int s = 0; s < num_subch; s++) begin
          cfg.weight[s] = 1;
          cfg.ack_timeout[s] = 2000;
          cfg.release_timeout[s] = 2000;
        end
        if (num_subch > 1)
          slice_max = WaitTarget / (num_subch - 1) - cfg.port_stall - 2000 -
                      cfg.response_window[0] - 64;
        if (slice_max > longint'(SliceMaxCycles) - overrun_of(cfg))
          slice_max = longint'(SliceMaxCycles) - overrun_of(cfg);
        cfg.quantum_unit = int'(slice_max);
        for (int s = 0; s < num_subch; s++) cfg.slice_max[s] = int'(slice_max);
        apb.write(GlbQuantum, cfg.quantum_unit);
        for (int s = 0; s < num_subch; s++) begin
          apb.write(page_addr(s, PageWeight), 32'd1);
          apb.write(page_addr(s, PageSliceMax), cfg.slice_max[s]);
          apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'd2000, 4'h0, 12'd2000});
        end
      end
      $display("WAIT_SETTINGS %s kind=%s quantum_unit=%0d slice_min=%0d release_allow=%0d port_stall=%0d weight=%0d slice_max=%0d ack_timeout=%0d release_timeout=%0d response_window=%0d costliest_piece=%0d grant_bound=%0d",
               label, kind.name(), cfg.quantum_unit, cfg.slice_min, cfg.release_allow,
               cfg.port_stall, cfg.weight[0], cfg.slice_max[0], cfg.ack_timeout[0],
               cfg.release_timeout[0], cfg.response_window[0], cfg.work_max[0],
               grant_bound_of(cfg, 0, num_subch));
      check_rules(cfg, $sformatf("%s outside the rules with the example tables", label));

      edge_controllers(cfg);
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageIrqEnable), 32'h2);
      engine_on($sformatf("engine enable at the %s", label));
      wait_clean(pages, 400000);
      grant_check.active = 1'b1;
      grant_check.defer = 1'b1;

      share_skip = '0;
      share_clear();
      share_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) submit_wait_job(s);

      // six wait targets of continuous retraining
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

      worst_wait = 0;
      worst_work = 0;
      worst_subch = 0;
      idle_slices = 0;
      for (int s = 0; s < num_subch; s++) begin
        read_field(s, PageJobCount, data);
        jobs_done[s] = data[15:0];
        idle_slices += share_idle_slices[s];
        $display("JOB_WAIT_SUBCH subch=%0d largest=%0d largest_to_working_slice=%0d slices=%0d slices_without_work=%0d jobs_done=%0d",
                 s, share_largest_wait[s], share_largest_work_wait[s], share_rises[s],
                 share_idle_slices[s], jobs_done[s]);
        if (share_largest_wait[s] > worst_wait) worst_wait = share_largest_wait[s];
        if (share_largest_work_wait[s] > worst_work) begin
          worst_work = share_largest_work_wait[s];
          worst_subch = s;
        end
      end
      $display("JOB_WAIT_WORST %s kind=%s largest=%0d largest_to_working_slice=%0d subch=%0d bound=%0d slices_without_work=%0d ack_latency=%0d..%0d release_latency=%0d..%0d grant_bound=%0d",
               label, kind.name(), worst_wait, worst_work, worst_subch, WaitTarget, idle_slices,
               ack_latency_min, ack_latency_max, release_latency_min, release_latency_max,
               grant_bound_of(cfg, 0, num_subch));
      grant_check.report("wait");
      if (ack_latency_min != cfg.ack_timeout[0] - 1 || ack_latency_max != cfg.ack_timeout[0] - 1 ||
          release_latency_min != cfg.release_timeout[0] - 1 ||
          release_latency_max != cfg.release_timeout[0] - 1)
        tb_fail($sformatf("controller answered after %0d..%0d and released after %0d..%0d cycles, intended %0d and %0d",
                          ack_latency_min, ack_latency_max, release_latency_min,
                          release_latency_max, cfg.ack_timeout[0] - 1,
                          cfg.release_timeout[0] - 1));
      for (int s = 0; s < num_subch; s++)
        if (share_rises[s] < 4) tb_fail($sformatf("subch %0d had %0d slices", s, share_rises[s]));
      if (worst_work > WaitTarget)
        tb_fail($sformatf("subch %0d job waited %0d cycles for a working slice", worst_subch,
                          worst_work));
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
        if (!(cut_watch_on && vif.block_rst_n)) continue;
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

    task cut_watch_begin(int unsigned subch);
      cut_subch = subch;
      foreach (cut_used[p]) begin
        cut_used[p] = 0;
        cut_window[p] = -1;
        cut_worst[p] = 0;
      end
      cut_longest = 0;
      cut_over_limit = 0;
      cut_req_q = vif.phymstr_req[subch];
      cut_watch_on = 1'b1;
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

    // Stall cycles of the victim's slice counted at the pins, and the force on the port
    // released once the count reaches its target. A command counts in every cycle it is
    // on offer with cmd_ready_i low, and a delay write by the delay-write rule of the
    // port-stall model. The count starts the fence model's clock when it passes the
    // port-stall limit. From the fence to the victim's next request nothing of the
    // victim may transfer, because the valid on offer falls with the fence.
    bit stall_on;
    bit stall_delay_port;
    int unsigned stall_target;
    int unsigned stall_limit;
    longint stall_count;
    longint stall_passed_at;
    dly_stall_rule stall_rule;
    int unsigned stall_late_transfers;

    task stall_watch();
      bit fenced_window;
      fenced_window = 1'b0;
      stall_rule = new();
      forever begin
        bit transfer;
        @(posedge vif.clk);
        #2;
        if (!vif.block_rst_n) begin
          stall_rule.clear();
          continue;
        end
        stall_rule.sample(vif.phymstr_req, vif.phymstr_ack, vif.phyupd_req, vif.phyupd_ack,
                          vif.dly_valid, vif.dly_ready, vif.dly_write.subch,
                          MaxSubch'(stall_passed_at >= 0 && stall_passed_at == now - 1) << cut_subch);
        transfer = vif.dly_valid && vif.dly_ready && vif.dly_write.subch == cut_subch;
        if (stall_on && vif.phymstr_req[cut_subch]) begin
          if ((!stall_delay_port && vif.cmd_valid && !vif.cmd_ready &&
               vif.cmd.subch == cut_subch) ||
              (stall_delay_port && stall_rule.counts[cut_subch]))
            stall_count++;
          if (stall_count == stall_limit + 1 && stall_passed_at < 0) begin
            stall_passed_at = now;
            fences.reference_seen(cut_subch, now);
          end
        end
        if (stall_on && stall_target != 0 && stall_count >= stall_target) begin
          if (stall_delay_port) dly_ready_force = 0;
          else cmd_ready_force = 0;
        end

        if (vif.fenced[cut_subch]) fenced_window = 1'b1;
        if (vif.phymstr_req[cut_subch] && !vif.fenced[cut_subch]) fenced_window = 1'b0;
        if (fenced_window && ((vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == cut_subch) ||
                              transfer))
          stall_late_transfers++;
      end
    endtask

    // The PHY stalls the command port (or the delay port) of one subchannel in a slice
    // whose limit comes from its budget, for exactly the port-stall limit (`stall` 1),
    // one cycle more (2), or 3,000 cycles (0). With `stall` 3 the limit is lowered to 4
    // in the slice before a stall of the old limit, which still holds for that slice.
    // Within the limit the slice ends by its limit plus the stall cycles, leaves no
    // scratch code and no training mode, and nothing is fenced. Past it the subchannel is fenced with the port-stall cause as soon as
    // the count passes the limit, the others go on, and after recovery the cleanup window
    // puts the committed codes back. The budget per window holds throughout, and every
    // grant follows the model. The command port stalls from the epilogue's first
    // command, and the delay port 200 cycles into the slice.
    task test_slice_cut(bit hold_delay, int unsigned stall);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] others;
      logic [31:0] data;
      longint start;
      longint held_from;
      longint cut_fall;
      longint slice_rise;
      longint budget;
      longint reserve;
      longint limit;
      int unsigned victim;
      int unsigned rises;
      int unsigned scratch_left;
      int unsigned target;
      bit left_in_training;
      bit expect_fence;
      string port;

      monitor.cycle_budget = 900000;
      port = hold_delay ? "dly_ready" : "cmd_ready";
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_ALL, 1'b1, victim);
      others = pages & ~(MaxSubch'(1) << victim);
      apb.write(GlbBudgetWindow, CutWindow);
      enable_pages(pages);
      // a double weight, so that the victim's limits come from its budget
      apb.write(page_addr(victim, PageWeight), 32'd8);
      read_settings(cfg);
      check_rules(cfg, "settings outside the rules");
      engine_on("engine enable at the register defaults");
      wait_clean(pages, 200000);
      grant_check.active = 1'b1;
      stall_limit = cfg.port_stall;
      target = (stall == 0) ? 0 : ((stall == 3) ? stall_limit : stall_limit + stall - 1);
      expect_fence = stall == 0 || stall == 2;

      // a first job commits every read DQ code of rank 0 of the victim
      submit(victim, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 400000);
      apb.write(page_addr(victim, PageIrqStatus), 32'h2);
      for (int d = 0; d < num_bits; d++) begin
        apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
        if (!data[8]) tb_fail($sformatf("dq %0d not committed by the first job", d));
        committed[d] = data[7:0];
      end

      // every slice of the victim now starts with enough budget for one slice of 300
      // cycles of work after the longest acknowledge
      reserve = longint'((cfg.release_timeout[victim] > cfg.release_allow) ?
                         cfg.release_timeout[victim] : cfg.release_allow) + overrun_of(cfg);
      budget = reserve + cfg.ack_timeout[victim] + cfg.slice_min + 300;
      apb.write(page_addr(victim, PageBudget), 32'(budget));
      cut_watch_begin(victim);
      for (int s = 0; s < num_subch; s++) if (others[s]) submit(s, MaxRanks'(1));
      submit(victim, MaxRanks'(1));

      // the stall starts in the victim's second slice of the job
      rises = mstr_rise_count[victim];
      start = now;
      while (mstr_rise_count[victim] < rises + 2 || !vif.phymstr_ack[victim]) begin
        tick();
        if (now - start > 200000) tb_fail("no second slice of the victim's job");
      end
      // a checked write takes tens of cycles, so the lower limit goes in at the slice start
      if (stall == 3) apb.write(GlbPortStall, 32'd4);
      if (hold_delay) begin
        // from a transfer of the victim's write, so the next write is the one held
        while (now - cut_rise < CutInto ||
               !(vif.dly_valid && vif.dly_ready && vif.dly_write.subch == victim)) begin
          tick();
          if (!vif.phymstr_req[victim]) tb_fail("the victim's slice ended before a delay write");
        end
      end else begin
        while (!(vif.cmd_valid && vif.cmd.subch == victim && vif.cmd.kind == CMD_PRE)) begin
          tick();
          if (!vif.phymstr_req[victim]) tb_fail("the victim's slice ended before its epilogue");
        end
      end
      if (!(vif.phymstr_req[victim] && vif.phymstr_ack[victim]))
        tb_fail("the victim's slice ended before the stall");
      limit = grant_check.limit_high[victim];
      if (limit != budget - reserve)
        tb_fail($sformatf("the victim's slice has limit %0d, not its budget %0d less the reserve %0d",
                          limit, budget, reserve));
      if (expect_fence) fences.predict(victim, ERR_PORT_STALL, REF_PORT_STALL, 4);
      stall_delay_port = hold_delay;
      stall_target = target;
      stall_count = 0;
      stall_passed_at = -1;
      stall_late_transfers = 0;
      stall_on = 1'b1;
      if (hold_delay) dly_ready_force = 1;
      else cmd_ready_force = 1;
      held_from = now;
      slice_rise = cut_rise;
      $display("%s held low at cycle %0d, %0d cycles into a slice of subch %0d with limit %0d, stall target %0d, limit %0d",
               port, now, now - cut_rise, victim, limit, target, stall_limit);
      cut_fall = -1;
      scratch_left = 0;
      left_in_training = 1'b0;
      // The long hold ends at the victim's fence, because the port is shared and a stall
      // that went on would fence each owner after it in turn.
      while ((target == 0 && now - held_from < CutHold && !vif.fenced[victim]) ||
             cut_fall < 0) begin
        tick();
        if (target == 0 && (now - held_from == CutHold || vif.fenced[victim])) begin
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
      ticks(8);
      stall_on = 1'b0;
      $display("SLICE_CUT_FALL port=%s request_high=%0d limit=%0d stall_cycles=%0d count_passed_limit_at=%0d scratch_codes=%0d training_mode=%0d",
               port, cut_fall - slice_rise, limit, stall_count,
               (stall_passed_at < 0) ? -1 : stall_passed_at - held_from, scratch_left,
               left_in_training);
      if (target != 0 && stall_count != target)
        tb_fail($sformatf("%0d stall cycles counted, the test aimed at %0d", stall_count, target));
      if (cut_fall - slice_rise > limit + ((stall_count > overrun_of(cfg)) ? overrun_of(cfg) : stall_count))
        tb_fail($sformatf("request high %0d cycles with %0d stall cycles, limit %0d", cut_fall - slice_rise,
                          stall_count, limit));
      if (expect_fence && stall_passed_at >= 0 && cut_fall - stall_passed_at > 4)
        tb_fail($sformatf("request fell %0d cycles after the stall count passed the limit",
                          cut_fall - stall_passed_at));

      if (!expect_fence) begin
        // a stall within the limit: the exit ran in the slice
        read_field(victim, PageStatus, data);
        if (data[StDirty] || data[StFenced])
          tb_fail($sformatf("subch %0d status 0x%08h after a slice with %0d stall cycles",
                            victim, data, stall_count));
        if (scratch_left != 0 || left_in_training)
          tb_fail($sformatf("%0d scratch read DQ codes and training mode %0d left after the slice",
                            scratch_left, left_in_training));
      end else begin
        // fenced for the stall, and the cleanup after recovery puts the codes back
        wait_fence(victim, 100);
        dly_ready_force = 0;
        cmd_ready_force = 0;
        grant_check.dirty[victim] = 1'b1;
        read_field(victim, PageError, data);
        if (!data[ERR_PORT_STALL])
          tb_fail($sformatf("subch %0d ERROR 0x%08h without the port-stall cause", victim, data));
        read_field(victim, PageErrorInfo, data);
        if (data[3:0] != ERR_PORT_STALL)
          tb_fail($sformatf("subch %0d ERROR_INFO 0x%08h, cause %0d expected", victim, data,
                            ERR_PORT_STALL));
        read_field(victim, PageIrqStatus, data);
        if (!data[0]) tb_fail($sformatf("subch %0d IRQ_STATUS 0x%08h without the fence", victim, data));
        read_field(victim, PageFenceCount, data);
        if (data[15:0] != 1) tb_fail($sformatf("subch %0d FENCE_COUNT %0d", victim, data[15:0]));
        if (stall_late_transfers != 0)
          tb_fail($sformatf("%0d commands or delay writes of subch %0d transferred after its fence",
                            stall_late_transfers, victim));
        read_field(victim, PageStatus, data);
        if (!data[StDirty]) tb_fail($sformatf("subch %0d not dirty after a lost window, status 0x%08h",
                                              victim, data));
        if (scratch_left == 0 && !left_in_training)
          tb_fail("the stall left no scratch code and no training mode, nothing to clean");
        for (int k = 0; k < 4; k++) begin
          resubmit_done(others);
          ticks(2000);
        end
        if ((vif.fenced & others) != '0) tb_fail($sformatf("fenced %b", vif.fenced));

        rises = mstr_rise_count[victim];
        window_closed = 1'b0;
        fork
          begin
            recover_and_clean(victim);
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
          if (now - start > 80000) tb_fail("no cleanup window of the victim after the stall");
        end
        for (int d = 0; d < num_bits; d++) begin
          apb.read(shadow_addr(victim, 0, d / BitsPerNibble, d % BitsPerNibble), data);
          if (window_end_code[d] != int'(data[7:0]) || data[7:0] != committed[d])
            tb_fail($sformatf("dq %0d after the cleanup window: PHY %0d, shadow %0d, committed %0d",
                              d, window_end_code[d], data[7:0], committed[d]));
        end
        if (window_in_training) tb_fail("DRAM left in read training mode after the cleanup window");
        grant_check.dirty[victim] = 1'b0;
        apb.write(page_addr(victim, PageIrqStatus), 32'h7);
        submit(victim, MaxRanks'(1));
      end

      // the job goes on to its end with the budget back
      cut_watch_on = 1'b0;
      apb.write(page_addr(victim, PageBudget), 32'd65536);
      start = now;
      do begin
        resubmit_done(others);
        ticks(64);
        read_field(victim, PageJobCount, data);
        if (now - start > 400000) tb_fail("the victim's job did not end after the stall");
      end while (data[15:0] < 2);

      $display("SLICE_CUT port=%s subch=%0d target=%0d port_stall=%0d limit=%0d request_high=%0d stall_cycles=%0d fenced=%0d scratch_codes=%0d longest_request=%0d over_model_limit=%0d budget=%0d worst_window_use=%0d",
               port, victim, target, stall_limit, limit, cut_fall - slice_rise, stall_count,
               expect_fence, scratch_left, cut_longest, cut_over_limit, budget,
               cut_budget_worst());
      grant_check.report("cut");
      if (cut_budget_worst() > budget)
        tb_fail($sformatf("subch %0d used %0d cycles of a budget window, budget %0d", victim,
                          cut_budget_worst(), budget));
      if ((vif.fenced & others) != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // Setting-rule writes of one register: refused or accepted as the rules say, and a
    // refused one changes nothing
    task expect_write(logic [15:0] addr, logic [31:0] value, bit refuse, string what,
                      ref string issue);
      logic [31:0] value_before;
      logic [31:0] value_after;
      logic [31:0] unused;
      bit error;
      apb.read(addr, value_before);
      apb.access(1'b1, addr, value, 4'hF, unused, error);
      apb.read(addr, value_after);
      $display("RULE_WRITE %s: 0x%04h <= 0x%08h %s, expected %s", what, addr, value,
               answer_text(error), answer_text(refuse));
      if (error != refuse && issue == "")
        issue = $sformatf("%s: write %s, the rules say %s", what, answer_text(error),
                          answer_text(refuse));
      if (error && value_after != value_before && issue == "")
        issue = $sformatf("%s: refused write changed 0x%04h from 0x%08h to 0x%08h", what, addr,
                          value_before, value_after);
    endtask

    task wait_engine_idle();
      logic [31:0] data;
      longint start;
      start = now;
      do begin
        ticks(16);
        apb.read(GlbStatus, data);
        if (now - start > 20000) tb_fail("engine not idle 20000 cycles after its disable");
      end while (!data[1]);
    endtask

    // Table rule and the engine-enabled table lock: a step-table write while the engine
    // is enabled is refused and changes nothing; with a table whose costliest piece
    // outgrows SLICE_MIN the engine enable is refused; while enabled, writes that would
    // make a table outgrow SLICE_MIN (DATA_TIMEOUT, SLICE_MIN) or break the budget rule
    // are refused, and the same writes inside the rules are accepted.
    task test_table_rule();
      share_settings_t cfg;
      share_settings_t next;
      logic [31:0] data;
      logic [31:0] low;
      logic [31:0] high;
      logic [63:0] long_entry;
      logic [63:0] entries[];
      longint long_work;
      longint budget_floor;
      string issue;
      issue = "";
      monitor.cycle_budget = 400000;
      example_setup(EYES_NONE, 1'b0, focus);
      enable_pages(MaxSubch'((1 << num_subch) - 1));
      read_settings(cfg);
      $display("TABLE_RULE slice_min=%0d costliest_piece=%0d data_timeout_costs: 32 %0d, 64 %0d, 128 %0d, 256 %0d",
               cfg.slice_min, cfg.work_max[0], example_work(32), example_work(64),
               example_work(128), example_work(256));
      check_rules(cfg, "register defaults outside the rules with the example tables");
      expect_write(GlbCtrl, 32'h1, 1'b0, "engine enable with the example tables", issue);

      // the write-centering precharge with a wait past SLICE_MIN, written while enabled
      long_entry = ExampleTables[KIND_WR_CENTER][3];
      long_entry[15:0] = 16'(cfg.slice_min + 100);
      entries = new[ExampleEntries];
      for (int e = 0; e < ExampleEntries; e++) entries[e] = ExampleTables[KIND_WR_CENTER][e];
      entries[3] = long_entry;
      long_work = table_work(entries, KIND_WR_CENTER, num_nibbles, 0);
      apb.read(step_addr(KIND_WR_CENTER, 3), low);
      apb.read(step_addr(KIND_WR_CENTER, 3) + 16'd4, high);
      expect_write(step_addr(KIND_WR_CENTER, 3), long_entry[31:0], 1'b1,
                   "step-table low word while enabled", issue);
      expect_write(step_addr(KIND_WR_CENTER, 3) + 16'd4, long_entry[63:32], 1'b1,
                   "step-table high word while enabled", issue);
      apb.check(step_addr(KIND_WR_CENTER, 3), 32'hFFFF_FFFF, low, "entry low word kept");
      apb.check(step_addr(KIND_WR_CENTER, 3) + 16'd4, 32'hFFFF_FFFF, high, "entry high word kept");

      // engine off and idle: the table takes the entry, and the enable is refused
      expect_write(GlbCtrl, 32'h0, 1'b0, "engine disable", issue);
      wait_engine_idle();
      write_step(KIND_WR_CENTER, 3, long_entry);
      apb.check(step_addr(KIND_WR_CENTER, 3), 32'hFFFF_FFFF, long_entry[31:0],
                "long entry low word");
      apb.check(step_addr(KIND_WR_CENTER, 3) + 16'd4, 32'hFFFF_FFFF, long_entry[63:32],
                "long entry high word");
      $display("TABLE_RULE long precharge wait %0d, write centering costs at least %0d",
               long_entry[15:0], long_work);
      expect_write(GlbCtrl, 32'h1, 1'b1, "engine enable with a table past SLICE_MIN", issue);
      write_step(KIND_WR_CENTER, 3, ExampleTables[KIND_WR_CENTER][3]);
      expect_write(GlbCtrl, 32'h1, 1'b0, "engine enable with the table back", issue);

      // while enabled: data timeout, minimum slice and budget against the rules
      next = cfg;
      next.work_max[0] = example_work(4000);
      expect_write(page_addr(0, PageDataTimeout), 32'd4000,
                   refused_rules_issue(next, num_subch) != "", "data timeout 4000", issue);
      expect_write(GlbSliceMin, 32'd100, 1'b1, "SLICE_MIN 100 below the tables", issue);
      budget_floor = budget_reserve_of(cfg, 0) + cfg.ack_timeout[0] + cfg.slice_min;
      expect_write(page_addr(0, PageBudget), 32'(budget_floor - 1), 1'b1,
                   "budget one below the reserve, acknowledge timeout and SLICE_MIN", issue);
      expect_write(page_addr(0, PageBudget), 32'(budget_floor), 1'b0,
                   "budget at the reserve, acknowledge timeout and SLICE_MIN", issue);
      next = cfg;
      next.port_stall = 1023;
      expect_write(GlbPortStall, 32'd1023, refused_rules_issue(next, num_subch) != "",
                   "PORT_STALL 1023", issue);
      if (issue != "") tb_fail(issue);
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // A read centering whose command port stalls inside code steps for longer than the
    // data timeout but within the port-stall limit, once a slice: no data timeout, no
    // fence, and every center as the model predicts
    localparam int unsigned StallDataTimeout = 64;
    localparam int unsigned StallLimit = 200;
    localparam int unsigned StallLength = 104;
    int unsigned stalls_done;
    longint longest_stall_window;
    bit inject_on;

    task rd_stall_inject(int unsigned victim);
      while (inject_on) begin
        longint window_stalls;
        longint start;
        @(posedge vif.clk);
        #2;
        if (!vif.phymstr_req[victim] || !inject_on) continue;
        // one stall a slice, from a read on offer to the one after it
        window_stalls = 0;
        while (vif.phymstr_req[victim] &&
               !(vif.cmd_valid && vif.cmd.subch == victim && vif.cmd.kind == CMD_RD)) begin
          @(posedge vif.clk);
          #2;
        end
        if (vif.phymstr_req[victim]) begin
          cmd_ready_force = 1;
          start = now;
          while (now - start < StallLength && vif.phymstr_req[victim]) begin
            @(posedge vif.clk);
            #2;
            if (vif.cmd_valid && !vif.cmd_ready && vif.cmd.subch == victim) window_stalls++;
          end
          cmd_ready_force = 0;
          stalls_done++;
        end
        while (vif.phymstr_req[victim]) begin
          @(posedge vif.clk);
          #2;
        end
        if (window_stalls > longest_stall_window) longest_stall_window = window_stalls;
      end
    endtask

    task test_rd_center_stall();
      share_settings_t cfg;
      int unsigned victim;
      int unsigned none[MaxBits];
      longint slice_min;
      longint quantum;
      monitor.cycle_budget = 3000000;
      example_setup(EYES_FOCUS, 1'b1, victim);
      plants[victim].vref_model = 1'b0;
      foreach (none[d]) none[d] = 0;

      // a port-stall limit above the stall, and the minimum slice and quantum that the
      // rules then ask for
      apb.write(GlbPortStall, StallLimit);
      apb.write(page_addr(victim, PageDataTimeout), StallDataTimeout);
      apb.write(page_addr(victim, PageIrqEnable), 32'h2);
      apb.write(page_addr(victim, PageCtrl), 32'h1);
      read_settings(cfg);
      slice_min = cfg.slice_min;
      if (cfg.work_max[victim] > slice_min) slice_min = cfg.work_max[victim];
      quantum = cfg.ack_timeout[victim] + slice_min + overrun_of(cfg);
      cfg.slice_min = int'(slice_min);
      cfg.quantum_unit = int'((quantum + cfg.weight[victim] - 1) / cfg.weight[victim]);
      if (cfg.budget[victim] < budget_reserve_of(cfg, victim) + cfg.ack_timeout[victim] +
                               slice_min)
        tb_fail("the default budget is below the budget rule at these settings");
      apb.write(GlbSliceMin, cfg.slice_min);
      apb.write(GlbQuantum, cfg.quantum_unit);
      $display("RD_STALL port_stall=%0d data_timeout=%0d stall=%0d slice_min=%0d quantum_unit=%0d",
               cfg.port_stall, StallDataTimeout, StallLength, cfg.slice_min, cfg.quantum_unit);
      check_rules(cfg, "settings outside the rules");
      engine_on("engine enable with a long port-stall limit");
      wait_clean(MaxSubch'(1 << victim), 200000);
      grant_check.active = 1'b1;

      train.clear();
      stalls_done = 0;
      longest_stall_window = 0;
      inject_on = 1'b1;
      fork
        rd_stall_inject(victim);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_RD_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 2000000);
      inject_on = 1'b0;
      ticks(StallLength + 8);
      cmd_ready_force = 0;
      ticks(200);
      for (int r = 0; r < num_ranks; r++) check_dq(DLY_RD_DQ, victim, r, '0, none);
      $display("RD_STALL stalls=%0d longest_window_stall=%0d limit=%0d", stalls_done,
               longest_stall_window, StallLimit);
      report_accuracy("rd_center_stall", 1'b0);
      report_misses("read centering under command stalls");
      if (stalls_done < 4) tb_fail($sformatf("only %0d stalls placed", stalls_done));
      if (longest_stall_window > StallLimit)
        tb_fail($sformatf("a window stalled %0d cycles, the test meant at most %0d",
                          longest_stall_window, StallLimit));
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
    endtask

    // Budget per window of every page at a release allowance of 64 and a release timeout
    // of 300, with every controller releasing one cycle before that timeout and every
    // slice limited by its budget
    localparam int unsigned SlowRelease = 300;
    localparam int unsigned SlowWindow = 8192;
    localparam int unsigned SlowWindows = 12;
    bit budget_watch_on;
    longint budget_used[MaxSubch][BudgetPhases];
    longint budget_window_of[MaxSubch][BudgetPhases];
    longint budget_worst[MaxSubch][BudgetPhases];

    task budget_watch();
      forever begin
        @(posedge vif.clk);
        #2;
        if (!(budget_watch_on && vif.block_rst_n)) continue;
        for (int s = 0; s < num_subch; s++)
          if (vif.phymstr_req[s] || vif.phymstr_ack[s])
            for (int p = 0; p < BudgetPhases; p++) begin
              longint w;
              w = (now - run_origin - p) / longint'(SlowWindow);
              if (w != budget_window_of[s][p]) begin
                budget_window_of[s][p] = w;
                budget_used[s][p] = 0;
              end
              budget_used[s][p]++;
              if (budget_used[s][p] > budget_worst[s][p]) budget_worst[s][p] = budget_used[s][p];
            end
      end
    endtask

    task test_budget_release();
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      longint budget;
      longint start;
      longint worst;
      int unsigned worst_subch;
      monitor.cycle_budget = 900000;
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_ALL, 1'b0, focus);
      apb.write(GlbBudgetWindow, SlowWindow);
      apb.write(GlbReleaseAllow, 32'd64);
      enable_pages(pages);
      for (int s = 0; s < num_subch; s++) begin
        logic [31:0] data;
        read_field(s, PageMstrTimeout, data);
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'(SlowRelease), data[15:0]});
        mstr_mc[s].release_min = SlowRelease - 2;
        mstr_mc[s].release_max = SlowRelease - 2;
      end
      read_settings(cfg);
      budget = budget_reserve_of(cfg, 0) + cfg.ack_timeout[0] + cfg.slice_min + 200;
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageBudget), 32'(budget));
        cfg.budget[s] = int'(budget);
      end
      $display("BUDGET_RELEASE release_allow=%0d release_timeout=%0d reserve=%0d budget=%0d window=%0d",
               cfg.release_allow, SlowRelease, budget_reserve_of(cfg, 0), budget, SlowWindow);
      check_rules(cfg, "settings outside the rules");
      engine_on("engine enable with slow releases");
      wait_clean(pages, 400000);
      grant_check.active = 1'b1;
      grant_check.defer = 1'b1;

      foreach (budget_used[s, p]) begin
        budget_used[s][p] = 0;
        budget_window_of[s][p] = -1;
        budget_worst[s][p] = 0;
      end
      budget_watch_on = 1'b1;
      for (int s = 0; s < num_subch; s++) submit(s, MaxRanks'(1));
      start = now;
      while (now - start < SlowWindows * SlowWindow) begin
        resubmit_done(pages);
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(32);
      end
      budget_watch_on = 1'b0;

      worst = 0;
      worst_subch = 0;
      for (int s = 0; s < num_subch; s++) begin
        longint best;
        best = budget_worst[s][0];
        for (int p = 1; p < BudgetPhases; p++) if (budget_worst[s][p] < best) best = budget_worst[s][p];
        $display("BUDGET_RELEASE_SUBCH subch=%0d worst_window_use=%0d budget=%0d slices=%0d", s,
                 best, budget, mstr_rise_count[s]);
        if (best > worst) begin
          worst = best;
          worst_subch = s;
        end
      end
      $display("BUDGET_RELEASE worst_window_use=%0d subch=%0d budget=%0d release_latency=%0d",
               worst, worst_subch, budget, SlowRelease - 1);
      grant_check.report("budget");
      if (worst > budget)
        tb_fail($sformatf("subch %0d used %0d cycles of a budget window, budget %0d", worst_subch,
                          worst, budget));
      if (grant_check.deferred != 0)
        tb_fail($sformatf("%0d disagreements with the grant model, first: %s",
                          grant_check.deferred, grant_check.first_deferred));
    endtask

    // Slices of one page against their release bound at the pins: the request falls by
    // rise + limit - 1 + s, with the limit from the grant model and s the slice's count
    // in the port-stall model
    bit bound_watch_on;
    int unsigned bound_page;
    int unsigned bound_slices;
    longint bound_worst_margin;
    string bound_error;

    task bound_watch();
      bit req_q;
      longint rise;
      longint limit;
      req_q = 1'b0;
      rise = -1;
      limit = 0;
      forever begin
        bit req;
        @(posedge vif.clk);
        #2;
        if (!vif.block_rst_n || !bound_watch_on) begin
          req_q = 1'b0;
          rise = -1;
          continue;
        end
        req = vif.phymstr_req[bound_page];
        if (req && !req_q) begin
          rise = now;
          limit = grant_check.limit_high[bound_page];
        end
        if (!req && req_q && rise >= 0) begin
          longint margin;
          margin = limit + stall_model.count[bound_page] - (now - rise);
          bound_slices++;
          if (margin < bound_worst_margin) bound_worst_margin = margin;
          if (margin < 0 && bound_error == "")
            bound_error = $sformatf("cycle %0d: request rose at %0d and fell after %0d cycles, limit %0d and %0d stall cycles allow %0d",
                                    now, rise, now - rise, limit, stall_model.count[bound_page],
                                    limit + stall_model.count[bound_page]);
          rise = -1;
        end
        req_q = req;
        if (bound_error != "") tb_fail(bound_error);
      end
    endtask

    // Short jobs kept queued on one page, write drift on every rank and one job in four
    // drawn as read centering on every rank, so that jobs start inside slices with
    // little of the limit left. Both ports are always ready and the controller acknowledges and
    // releases after three cycles. QUANTUM is drawn from 135 to 254, or with `longest`
    // set it is 1,020 at PORT_STALL 0, a quantum of slice_max'. Every slice must release
    // by its bound.
    task test_pass_start_limit(bit longest);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int unsigned page;
      int unsigned quantum_unit;
      int unsigned submitted;
      int unsigned centering_jobs;
      longint start;
      monitor.cycle_budget = 400000;
      example_setup(EYES_ALL, 1'b0, page);
      pages = MaxSubch'(1) << page;
      quantum_unit = longest ? 1020 : urange(135, 254);
      if (longest) apb.write(GlbPortStall, 32'd0);
      apb.write(GlbQuantum, quantum_unit);
      for (int s = 0; s < num_subch; s++) begin
        mstr_mc[s].mode = MC_DELAY;
        mstr_mc[s].delay_cycles = 3;
        mstr_mc[s].release_min = 3;
        mstr_mc[s].release_max = 3;
        upd_mc[s].mode = MC_DELAY;
        upd_mc[s].delay_cycles = 3;
        upd_mc[s].release_min = 3;
        upd_mc[s].release_max = 3;
      end
      enable_pages(pages);
      read_settings(cfg);
      check_rules(cfg, "settings outside the rules");
      stall_model.label = now;
      stall_model.port_stall = cfg.port_stall;
      stall_model.fences = fences;
      stall_model.predict_on = 1'b1;
      stall_model.clear_figures();
      engine_on("engine enable for short jobs");
      wait_clean(pages, 100000);
      grant_check.active = 1'b1;
      bound_page = page;
      bound_slices = 0;
      bound_worst_margin = 1 << 30;
      bound_error = "";
      bound_watch_on = 1'b1;
      $display("PASS_START quantum_unit=%0d port_stall=%0d slice_limit=%0d", quantum_unit,
               cfg.port_stall, quantum_unit * cfg.weight[page]);

      // one job active and the next queued behind it
      submitted = 0;
      centering_jobs = 0;
      start = now;
      while (now - start < 250000) begin
        apb.read(GlbIrqSummary, data);
        if (data[page]) apb.write(page_addr(page, PageIrqStatus), 32'h2);
        read_field(page, PageJobCount, data);
        while (submitted - data[15:0] < 2) begin
          if (urange(0, 3) == 0) begin
            submit_kind(page, KIND_RD_CENTER, MaxRanks'((1 << num_ranks) - 1));
            centering_jobs++;
          end else begin
            submit_kind(page, KIND_WR_DRIFT, MaxRanks'((1 << num_ranks) - 1));
          end
          submitted++;
        end
        if (vif.fenced[page]) tb_fail("page fenced under short jobs");
        ticks(16);
      end
      bound_watch_on = 1'b0;
      read_field(page, PageJobCount, data);
      $display("PASS_START jobs_submitted=%0d done=%0d centering=%0d slices=%0d worst_margin=%0d",
               submitted, data[15:0], centering_jobs, bound_slices, bound_worst_margin);
      grant_check.report("pass start");
      if (bound_slices < 20) tb_fail($sformatf("only %0d slices", bound_slices));
      if (grant_check.chains_started == 0) tb_fail("no job started inside a slice");
      read_field(page, PageError, data);
      if (data[17:0] != 0) tb_fail($sformatf("ERROR 0x%05h", data[17:0]));
    endtask

    // A PHY that takes one delay write every two cycles meets the costed rate, so read and
    // write centering jobs on every page run to their end with nothing fenced
    task test_dly_half_rate();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      longint start;
      bit done;
      monitor.cycle_budget = 2500000;
      pages = MaxSubch'((1 << num_subch) - 1);
      example_setup(EYES_ALL, 1'b0, focus);
      enable_pages(pages);
      engine_on("engine enable at the register defaults");
      inject_on = 1'b1;
      fork
        while (inject_on) begin
          @(posedge vif.clk);
          #2;
          if (inject_on) dly_ready_force = (dly_ready_force == 1) ? 2 : 1;
        end
      join_none
      wait_clean(pages, 600000);
      grant_check.active = 1'b1;
      for (int s = 0; s < num_subch; s++)
        submit_kinds(s, NumKinds'((1 << KIND_RD_CENTER) | (1 << KIND_WR_CENTER)),
                     MaxRanks'(1));
      start = now;
      do begin
        done = 1'b1;
        ticks(256);
        for (int s = 0; s < num_subch; s++) begin
          read_field(s, PageJobCount, data);
          if (data[15:0] == 0) done = 1'b0;
        end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b with the delay port at half rate",
                                                vif.fenced));
        if (now - start > 2000000) tb_fail("jobs not done at half rate");
      end while (!done);
      inject_on = 1'b0;
      ticks(2);
      dly_ready_force = 0;
      $display("DLY_HALF_RATE jobs done on every page at cycle %0d, %0d cycles after the submits",
               now, now - start);
      grant_check.report("half rate");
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

    // Batch stop bound of the Grant bound section at the default release timeout of 32
    // and port-stall limit
    function longint stop_settle();
      return 2 * (longint'(num_nibbles) * (num_ranks - 1) + 1) + num_ranks + 9 + 32 +
             2 * longint'(ResetPortStall);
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
        if (!(stop_watch_on && vif.block_rst_n)) continue;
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
      bit moved[MaxNibbles];
      longint grant_bound;

      monitor.cycle_budget = 900000;
      quiet_victim_start(90, cfg, victim);
      pages = MaxSubch'((1 << num_subch) - 1);
      grant_bound = grant_bound_of(cfg, victim, num_subch);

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

      // Run until the victim's window has been open at the turn before its own often
      // enough. The victim's windows follow its own slice at a fixed period, and so
      // does that turn, so the interval is redrawn every 4,096 cycles to sweep the
      // phase between them.
      begin
        longint start;
        longint redraw;
        start = now;
        redraw = now;
        while (stop_cases < StopCases && now - start < StopLimit) begin
          resubmit_done(pages, KIND_WR_DRIFT);
          if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
          if (now - redraw >= StopRedraw) begin
            apb.write(page_addr(victim, PageTrackCtrl),
                      {16'(urange(256, 320)), 8'h00, 4'd1, 4'd0});
            redraw = now;
          end
          ticks(16);
        end
      end
      keep_busy(pages, KIND_WR_DRIFT, 2000);
      stop_watch_on = 1'b0;
      share_watch_on = 1'b0;
      record = null;

      // Every read DQS move of one update window reaches every rank of its nibble. A move
      // that became pending during the bring-up job, before read DQS of every rank was
      // committed, reaches only the ranks committed then (Tracking), so each nibble's first
      // move after the job is left out.
      split_moves = 0;
      tracking_writes = 0;
      foreach (moved[n]) moved[n] = 1'b0;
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
          if (ranks_of[n] != 0) begin
            if (moved[n] && ranks_of[n] != num_ranks) split_moves++;
            moved[n] = 1'b1;
          end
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
        9: return 32'(cfg.port_stall);
        10: return 32'(cfg.budget[subch]);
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
        9: return GlbPortStall;
        10: return page_addr(subch, PageBudget);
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
        9: return 32'h0000_03FF;
        10: return 32'h000F_FFFF;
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
        9: next.port_stall = data[9:0];
        10: next.budget[subch] = data[19:0];
        default: next.response_window[subch] = data[31:24];
      endcase
      return next;
    endfunction

    // A value for one register kind, drawn near the edges of both rules
    function automatic logic [31:0] rules_draw(share_settings_t cfg, int kind, int unsigned subch);
      int unsigned needed;
      needed = cfg.ack_timeout[subch] + cfg.slice_min + int'(overrun_of(cfg));
      case (kind)
        0: return 32'(urange(0, 3) != 0);
        1: return 32'(urange(0, 1) ? (needed + 3) / 4 - urange(0, 1) : urange(60, 1200));
        2: return 32'(urange(0, 1) ? urange(64, 300) : urange(300, 2000));
        3: return 32'(urange(16, 400));
        4: return 32'(urange(0, 3) != 0);
        5: return 32'(urange(0, 4) == 0 ? urange(0, 1) : urange(2, 12));
        6: return 32'(urange(0, 2) == 0 ? needed - urange(0, 1) : urange(2500, 5000));
        7: return {4'h0, 12'(urange(100, 2300)), 4'h0, 12'(urange(100, 2300))};
        9: return 32'(urange(0, 3) == 0 ? urange(0, 600) : urange(8, 64));
        10: return 32'(urange(0, 1) ? needed + budget_reserve_of(cfg, subch) - urange(0, 2) :
                       urange(400, 4000));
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
        9: return "PORT_STALL";
        10: return "BUDGET";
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
      why = refused_rules_issue(next, num_subch);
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
      ticks(14 * num_subch + 7);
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
      cfg.port_stall = 32;
      for (int s = 0; s < MaxSubch; s++) begin
        cfg.enable[s] = 1'b0;
        cfg.weight[s] = 4;
        cfg.slice_max[s] = 4096;
        cfg.ack_timeout[s] = 200;
        cfg.release_timeout[s] = 200;
        cfg.response_window[s] = 8;
        cfg.budget[s] = 65536;
        cfg.work_max[s] = 0;
      end
      for (int k = 1; k <= 3; k++)
        rules_write(cfg, k, 0, rules_reg_value(cfg, k, 0), "setup", refused, accepted, issue);
      rules_write(cfg, 9, 0, rules_reg_value(cfg, 9, 0), "setup", refused, accepted, issue);
      for (int s = 0; s < num_subch; s++) begin
        cfg.enable[s] = 1'b1;
        for (int k = 4; k <= 8; k++)
          rules_write(cfg, k, s, rules_reg_value(cfg, k, s), "setup", refused, accepted, issue);
        rules_write(cfg, 10, s, rules_reg_value(cfg, 10, s), "setup", refused, accepted, issue);
      end
      rules_flags(cfg, "defaults", flags_set, issue);

      // directed: no-progress rule at the enable, one page at a time
      rules_write(cfg, 5, last, 0, "weight 0", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable with weight 0", refused, accepted, issue);
      rules_write(cfg, 5, last, 4, "weight back", refused, accepted, issue);
      rules_write(cfg, 6, 0, 200 + 128 + 16 + 32 - 1, "slice maximum one short", refused,
                  accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable with a short slice maximum", refused, accepted, issue);
      rules_write(cfg, 4, 0, 0, "page off", refused, accepted, issue);
      rules_write(cfg, 0, 0, 1, "enable with the short page off", refused, accepted, issue);
      rules_write(cfg, 4, 0, 1, "short page on while enabled", refused, accepted, issue);
      rules_write(cfg, 0, 0, 0, "engine off", refused, accepted, issue);
      rules_write(cfg, 6, 0, 200 + 128 + 16 + 32, "slice maximum at the sum", refused, accepted,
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
        kind = int'(urange(0, 10));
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

      // short slices, so that table walks come often, with SLICE_MIN at the table's cost
      // at a data timeout of 24 (344 cycles)
      apb.write(GlbQuantum, 32'd128);
      apb.write(GlbSliceMin, 32'd352);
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

    // The acknowledge of a leveling page dropped after the first burst of a code step,
    // and the commands and delay writes of that page and of the drift page by window
    int unsigned drop_page;
    int unsigned drift_page;
    bit drop_watch_on;
    bit step_drop_armed;
    bit step_drop_fired;
    bit drop_write_seen;
    int unsigned drop_step;
    int unsigned drop_steps_seen;
    longint drop_cycle;
    int unsigned drop_column;
    int unsigned drop_windows[2];
    bit drop_req_q[2];
    page_event_t drop_events[2][$];

    task step_drop_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        if (!vif.block_rst_n || !drop_watch_on) continue;
        for (int i = 0; i < 2; i++) begin
          int unsigned s;
          page_event_t seen;
          s = (i == 0) ? drop_page : drift_page;
          if (vif.phymstr_req[s] && !drop_req_q[i]) drop_windows[i]++;
          drop_req_q[i] = vif.phymstr_req[s];
          seen.cycle = longint'(monitor.cycle);
          seen.window = drop_windows[i];
          if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s) begin
            seen.is_write = 1'b1;
            seen.write = vif.dly_write;
            drop_events[i].push_back(seen);
          end
          if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == s) begin
            seen.is_write = 1'b0;
            seen.cmd = vif.cmd;
            drop_events[i].push_back(seen);
          end
        end

        // A WR after scratch writes begins a code step. The controller drops the
        // acknowledge at the next edge, in the cycle after that WR transfers.
        if (step_drop_armed && !step_drop_fired) begin
          if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == drop_page)
            drop_write_seen = 1'b1;
          if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == drop_page &&
              vif.cmd.kind == CMD_WR) begin
            if (drop_write_seen) drop_steps_seen++;
            drop_write_seen = 1'b0;
            if (drop_steps_seen == drop_step) begin
              mstr_mc[drop_page].drop_now = 1'b1;
              step_drop_fired = 1'b1;
              drop_cycle = longint'(monitor.cycle);
              drop_column = vif.cmd.column;
            end
          end
        end
      end
    endtask

    // Mode-register table word that an MRW or MRR entry of an example table names
    function logic [15:0] example_mr(int unsigned kind, int unsigned entry);
      return ExampleMrTable[ExampleTables[kind][entry][20:16]];
    endfunction

    function string event_text(page_event_t seen);
      if (seen.is_write)
        return $sformatf("cycle %0d window %0d: delay write rank %0d nibble %0d bit %0d %s code %0d",
                         seen.cycle, seen.window, seen.write.rank, seen.write.nibble,
                         seen.write.bit_sel, seen.write.field.name(), seen.write.code);
      return $sformatf("cycle %0d window %0d: %s rank %0d column %0d MR 0x%02h data 0x%02h",
                       seen.cycle, seen.window, seen.cmd.kind.name(), seen.cmd.rank,
                       seen.cmd.column, seen.cmd.mr_addr, seen.cmd.mr_data);
    endfunction

    // Page registers against the expected values, under the given mask
    task expect_page(int unsigned subch, logic [15:0] offset, logic [31:0] mask,
                     logic [31:0] value, string what);
      logic [31:0] data;
      read_field(subch, offset, data);
      if ((data & mask) != (value & mask))
        tb_fail($sformatf("subch %0d %s 0x%08h, expected 0x%08h under mask 0x%08h", subch, what,
                          data & mask, value & mask, mask));
    endtask

    // The write-drift job of the drift page, against the example table run alone: its
    // four commands in one window with the table's waits, each MRR answered by the
    // plant, and no delay write
    task check_drift_job();
      int unsigned entries[4];
      longint previous;
      page_event_t commands[$];
      entries = '{0, 2, 3, 5};
      foreach (drop_events[1][i]) begin
        if (drop_events[1][i].is_write)
          tb_fail($sformatf("subch %0d: %s in its write-drift job", drift_page,
                            event_text(drop_events[1][i])));
        commands.push_back(drop_events[1][i]);
      end
      if (commands.size() != 4) begin
        foreach (commands[i]) $display("  %s", event_text(commands[i]));
        tb_fail($sformatf("subch %0d: %0d commands in its write-drift job, the table has 4",
                          drift_page, commands.size()));
      end
      previous = -1;
      foreach (commands[i]) begin
        logic [63:0] entry;
        logic [15:0] word;
        cmd_t cmd;
        longint gap;
        entry = ExampleTables[KIND_WR_DRIFT][entries[i]];
        word = example_mr(KIND_WR_DRIFT, entries[i]);
        cmd = commands[i].cmd;
        $display("drift page: %s", event_text(commands[i]));
        if (cmd.kind != ((entry[63:60] == 4'd2) ? CMD_MRR : CMD_MRW) || cmd.rank != 0 ||
            cmd.mr_addr != word[7:0] || (cmd.kind == CMD_MRW && cmd.mr_data != word[15:8]))
          tb_fail($sformatf("subch %0d command %0d is %s, table entry %0d names %s of MR 0x%02h data 0x%02h on rank 0",
                            drift_page, i, event_text(commands[i]), entries[i],
                            (entry[63:60] == 4'd2) ? "MRR" : "MRW", word[7:0], word[15:8]));
        if (commands[i].window != 1)
          tb_fail($sformatf("subch %0d: %s outside the job's one window", drift_page,
                            event_text(commands[i])));

        // a wait counts after its command transfers, and an MRR holds the next entry
        // until its data is back
        if (previous >= 0) begin
          logic [63:0] last_entry;
          last_entry = ExampleTables[KIND_WR_DRIFT][entries[i - 1]];
          gap = longint'(last_entry[15:0]) + 1;
          if (i == 1) gap += longint'(ExampleTables[KIND_WR_DRIFT][1][15:0]);
          if (last_entry[63:60] == 4'd2 && gap < longint'(plants[drift_page].read_latency))
            gap = plants[drift_page].read_latency;
          if (commands[i].cycle - previous < gap)
            tb_fail($sformatf("subch %0d: command %0d %0d cycles after the one before, at least %0d expected",
                              drift_page, i, commands[i].cycle - previous, gap));
        end
        previous = commands[i].cycle;
      end
      if (drop_windows[1] != 1)
        tb_fail($sformatf("subch %0d: %0d windows for a one-slice write-drift job", drift_page,
                          drop_windows[1]));
      if (train.dq_flight[drift_page].size() != 0)
        tb_fail($sformatf("subch %0d: %0d MRRs without their data burst", drift_page,
                          train.dq_flight[drift_page].size()));
      if (train.stray != 0)
        tb_fail($sformatf("%0d returned bursts or samples with no command outstanding",
                          train.stray));
    endtask

    // A PHY-master acknowledge that falls with its request high after the first write
    // burst of a leveling code step other than the first. Its page alone is fenced, the
    // write-drift job queued on another page runs as it would alone, and the page
    // recovers through its cleanup window and levels again.
    task test_mstr_drop_mid_step();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int unsigned unused;
      int unsigned no_nibbles[MaxNibbles];
      int unsigned osc_count;
      int unsigned fenced_window;
      int unsigned after_drop;
      int unsigned step_bursts;
      int unsigned recover_time;
      bit restored[MaxNibbles];
      int scratch_dqs[MaxNibbles];
      int unsigned cleanup_commands;
      longint start;
      longint latency;
      longint cleared;
      longint clean_cycle;
      longint cleanup_cycle;

      monitor.cycle_budget = DropFixedCycles + DropCodeCycles * num_codes;
      if (num_subch < 2) tb_fail("the test needs two subchannels");
      drop_page = (num_subch > 3) ? 3 : 0;
      drift_page = num_subch - 1;
      example_setup(EYES_NONE, 1'b0, unused);
      focus = drop_page;
      make_wl_plant(drop_page);
      osc_count = plants[drift_page].rng.range(0, 65535);
      for (int r = 0; r < num_ranks; r++) begin
        plants[drift_page].mr[r][ExampleOscLowAddress] = osc_count[7:0];
        plants[drift_page].mr[r][ExampleOscHighAddress] = osc_count[15:8];
      end
      for (int s = 0; s < num_subch; s++) begin
        mstr_mc[s].ack_from_rise = 1'b1;
        mstr_mc[s].ack_min = 1;
        mstr_mc[s].ack_max = 6;
      end
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      pages = '0;
      pages[drop_page] = 1'b1;
      pages[drift_page] = 1'b1;
      enable_pages(pages);
      engine_on("engine enable with the example tables");
      wait_clean(pages, 100000);
      clean_cycle = longint'(monitor.cycle);
      grant_check.active = 1'b1;
      grant_check.defer = 1'b1;

      // leveling on the drop page, then the drift job queued while its first slice runs
      drop_step = urange(DropFirstStep, DropLastStep);
      drop_steps_seen = 0;
      drop_write_seen = 1'b0;
      step_drop_fired = 1'b0;
      drop_cycle = -1;
      for (int i = 0; i < 2; i++) begin
        drop_windows[i] = 0;
        drop_req_q[i] = vif.phymstr_req[(i == 0) ? drop_page : drift_page];
        drop_events[i].delete();
      end
      drop_watch_on = 1'b1;
      train.clear();
      fences.predict(drop_page, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      step_drop_armed = 1'b1;
      submit_kind(drop_page, KIND_WR_LEVEL, MaxRanks'(1));
      start = now;
      while (!(vif.phymstr_req[drop_page] && vif.phymstr_ack[drop_page])) begin
        tick();
        if (now - start > 4000) tb_fail("no window for the leveling job");
      end
      submit_kind(drift_page, KIND_WR_DRIFT, MaxRanks'(1));
      while (!step_drop_fired) begin
        tick();
        if (!vif.phymstr_req[drop_page])
          tb_fail($sformatf("first leveling slice ended after %0d code steps, before step %0d",
                            drop_steps_seen, drop_step));
      end
      $display("MSTR_DROP_MID_STEP pages %0d and %0d: acknowledge dropped after the WR of cycle %0d (column %0d), the first burst of code step %0d",
               drop_page, drift_page, drop_cycle, drop_column, drop_step);
      if (drop_windows[1] != 0)
        tb_fail("the drift page had a window before the drop");

      // the drop page fenced for the drop within the flag latency, its request down
      start = now;
      while (!vif.fenced[drop_page]) begin
        tick();
        if (now - start > FenceBound) tb_fail("no fence after the acknowledge fell early");
      end
      if (vif.phymstr_req[drop_page])
        tb_fail("PHY-master request still high when the fence flag rose");
      latency = fences.latency(drop_page);
      $display("fenced %0d cycles after the acknowledge fell", latency);
      if (latency < 1 || latency > 1 + FenceFlagLatency)
        tb_fail($sformatf("fence flag %0d cycles after the acknowledge fell, expected 1 to %0d",
                          latency, 1 + FenceFlagLatency));
      grant_check.dirty[drop_page] = 1'b1;
      fenced_window = drop_windows[0];

      // the drift job while the drop page stays fenced
      wait_jobs(MaxSubch'(1) << drift_page, 1, 20000);
      start = now;
      while (vif.phymstr_req[drift_page] || vif.phymstr_ack[drift_page]) begin
        tick();
        if (now - start > 200) tb_fail("drift page's window not closed after its job");
      end
      $display("drift page's job done %0d cycles after the drop", longint'(monitor.cycle) - drop_cycle);
      check_drift_job();
      check_untouched(drift_page, 1);
      expect_page(drift_page, PageStatus, 32'h5F, 32'h04, "STATUS after its job");
      expect_page(drift_page, PageIrqStatus, 32'hF, 32'h2, "IRQ_STATUS after its job");
      expect_page(drift_page, PageDroppedCount, 32'hFFFF, 32'h0, "DROPPED_COUNT");
      if (monitor.upd_windows[drift_page] != 0)
        tb_fail($sformatf("subch %0d raised %0d PHY-update requests with tracking off",
                          drift_page, monitor.upd_windows[drift_page]));
      for (int r = 0; r < num_ranks; r++)
        if (plants[drift_page].mr[r][ExampleOscLowAddress] != osc_count[7:0] ||
            plants[drift_page].mr[r][ExampleOscHighAddress] != osc_count[15:8])
          tb_fail($sformatf("subch %0d rank %0d oscillator count changed in the plant",
                            drift_page, r));

      // the lost window: the step's first burst and nothing after it, the record kept
      step_bursts = 0;
      after_drop = 0;
      foreach (drop_events[0][i]) begin
        if (drop_events[0][i].cycle > drop_cycle) begin
          after_drop++;
          $display("  after the drop: %s", event_text(drop_events[0][i]));
        end
        if (drop_events[0][i].window != fenced_window) continue;
        if (drop_events[0][i].is_write) step_bursts = 0;
        else if (drop_events[0][i].cmd.kind == CMD_WR) step_bursts++;
      end
      if (after_drop != 0)
        tb_fail($sformatf("%0d commands and delay writes of the fenced page after the drop",
                          after_drop));
      if (step_bursts != 1)
        tb_fail($sformatf("%0d WRs of the lost step went out, only its first may", step_bursts));
      check_fence(drop_page, ERR_MSTR_ACK_DROP);
      expect_page(drop_page, PageError, 32'h3FFFF, 32'(1 << ERR_MSTR_ACK_DROP),
                  "ERROR after the drop");
      expect_page(drop_page, PageErrorInfo, 32'h3FFFF, 32'(ERR_MSTR_ACK_DROP),
                  "ERROR_INFO after the drop");
      expect_page(drop_page, PageStatus, 32'h17, 32'h11, "STATUS after the drop");
      expect_page(drop_page, PageIrqStatus, 32'hF, 32'h5, "IRQ_STATUS after the drop");
      expect_page(drop_page, PageJobCount, 32'hFFFF, 32'h0, "JOB_COUNT after the drop");
      expect_page(drop_page, PageDroppedCount, 32'hFFFF, 32'h1, "DROPPED_COUNT after the drop");
      if (!plants[drop_page].in_wl(0))
        tb_fail("rank 0 out of write leveling although its window was lost");
      for (int n = 0; n < num_nibbles; n++)
        scratch_dqs[n] = plants[drop_page].phy_code(0, n, 0, DLY_WR_DQS);
      apb.write(page_addr(drop_page, PageIrqStatus), 32'hF);

      // recovery: the fence clears once both acknowledges have been low for RECOVER_TIME
      read_field(drop_page, PageRecoverTime, data);
      recover_time = data[11:0];
      recover(drop_page);
      cleared = now;
      $display("fence cleared %0d cycles after the last acknowledge high, recover time %0d",
               cleared - last_ack_high, recover_time);
      if (cleared - last_ack_high < recover_time)
        tb_fail($sformatf("fence cleared %0d cycles after the last acknowledge high, recover time %0d",
                          cleared - last_ack_high, recover_time));
      // recovering until the cleanup window has closed
      read_field(drop_page, PageStatus, data);
      if ((drop_windows[0] == fenced_window || vif.phymstr_req[drop_page] ||
           vif.phymstr_ack[drop_page]) && (data[StFenced] || !data[StDirty] || !data[6]))
        tb_fail($sformatf("STATUS 0x%08h after the fence cleared, before the cleanup window closed",
                          data));

      // the cleanup window after the recovery
      start = now;
      while (!(drop_windows[0] > fenced_window && !vif.phymstr_req[drop_page] &&
               !vif.phymstr_ack[drop_page])) begin
        tick();
        if (now - start > 20000) tb_fail("no cleanup window after the recovery");
      end
      cleanup_cycle = longint'(monitor.cycle);
      grant_check.dirty[drop_page] = 1'b0;
      expect_page(drop_page, PageStatus, 32'h51, 32'h0, "STATUS after the cleanup window");
      expect_page(drop_page, PageIrqStatus, 32'hF, 32'h8, "IRQ_STATUS after the cleanup window");
      // A restore writes only committed slots, so a nibble whose write DQS was never
      // committed keeps the scratch code of the lost step
      cleanup_commands = 0;
      foreach (restored[n]) restored[n] = 1'b0;
      foreach (drop_events[0][i]) begin
        page_event_t seen;
        logic [15:0] exit_word;
        seen = drop_events[0][i];
        if (seen.window != fenced_window + 1) continue;
        $display("cleanup: %s", event_text(seen));
        exit_word = example_mr(KIND_WR_LEVEL, 3);
        if (seen.is_write) begin
          if (seen.write.field != DLY_WR_DQS || seen.write.rank != 0)
            tb_fail($sformatf("cleanup window: %s", event_text(seen)));
          apb.read(shadow_addr(drop_page, 0, seen.write.nibble, SlotWrDqs), data);
          if (!data[8] || int'(seen.write.code) != int'(data[7:0]))
            tb_fail($sformatf("cleanup window: %s, shadow holds 0x%03h", event_text(seen),
                              data[8:0]));
          restored[seen.write.nibble] = 1'b1;
        end else begin
          cleanup_commands++;
          if (seen.cmd.kind != CMD_MRW || seen.cmd.rank != 0 ||
              seen.cmd.mr_addr != exit_word[7:0] || seen.cmd.mr_data != exit_word[15:8])
            tb_fail($sformatf("cleanup window: %s, only the leveling exit MRW may go out",
                              event_text(seen)));
        end
      end
      if (cleanup_commands != 1)
        tb_fail($sformatf("cleanup window sent %0d commands, the leveling exit is one MRW",
                          cleanup_commands));
      for (int n = 0; n < num_nibbles; n++) begin
        apb.read(shadow_addr(drop_page, 0, n, SlotWrDqs), data);
        if (data[8] && !restored[n])
          tb_fail($sformatf("cleanup window restored no write DQS of nibble %0d, shadow 0x%03h",
                            n, data[8:0]));
        if (data[8] && plants[drop_page].phy_code(0, n, 0, DLY_WR_DQS) != int'(data[7:0]))
          tb_fail($sformatf("nibble %0d write DQS %0d in the PHY after the cleanup, shadow 0x%03h",
                            n, plants[drop_page].phy_code(0, n, 0, DLY_WR_DQS), data[8:0]));
        if (!data[8] && plants[drop_page].phy_code(0, n, 0, DLY_WR_DQS) != scratch_dqs[n])
          tb_fail($sformatf("nibble %0d write DQS %0d in the PHY after the cleanup, never committed, scratch code %0d",
                            n, plants[drop_page].phy_code(0, n, 0, DLY_WR_DQS), scratch_dqs[n]));
      end
      if (plants[drop_page].in_wl(0)) tb_fail("rank 0 still in write leveling after the cleanup");

      // the next leveling job against the model and the plant's edges
      train.clear();
      submit_kind(drop_page, KIND_WR_LEVEL, MaxRanks'(1));
      wait_jobs(MaxSubch'(1) << drop_page, 1, monitor.cycle_budget);
      ticks(64);
      check_wl(drop_page, 0, '0, no_nibbles);

      // write DQ was never committed, so the leveling commits write DQS alone
      foreach (drop_events[0][i])
        if (drop_events[0][i].window > fenced_window + 1 && drop_events[0][i].is_write &&
            drop_events[0][i].write.field == DLY_WR_DQ)
          misses.push_back($sformatf("write DQ never committed, yet %s",
                                     event_text(drop_events[0][i])));
      for (int d = 0; d < num_bits; d++) begin
        apb.read(shadow_addr(drop_page, 0, d / BitsPerNibble, SlotWrDq + d % BitsPerNibble),
                 data);
        if (data[8]) misses.push_back($sformatf("dq %0d write DQ slot 0x%03h", d, data[8:0]));
      end
      report_misses("leveling after the recovery");
      expect_page(drop_page, PageStatus, 32'h57, 32'h04, "STATUS after the second leveling");
      expect_page(drop_page, PageJobCount, 32'hFFFF, 32'h1, "JOB_COUNT after the second leveling");
      expect_page(drop_page, PageIrqStatus, 32'hF, 32'hA, "IRQ_STATUS after the second leveling");
      expect_page(drop_page, PageFenceCount, 32'hFFFF, 32'h1, "FENCE_COUNT at the end");
      expect_page(drop_page, PageDroppedCount, 32'hFFFF, 32'h1, "DROPPED_COUNT at the end");
      if (monitor.upd_windows[drop_page] != 0)
        tb_fail($sformatf("subch %0d raised %0d PHY-update requests with tracking off",
                          drop_page, monitor.upd_windows[drop_page]));

      // everyone else, and the grants
      for (int s = 0; s < num_subch; s++)
        if (s != drop_page && s != drift_page) check_untouched(s, 0);
      if (train.stray != 0)
        tb_fail($sformatf("%0d returned bursts or samples with no command outstanding",
                          train.stray));
      grant_verdict();
      $display("MSTR_DROP_MID_STEP cycles: pages clean %0d, drop %0d, cleanup window closed %0d, end %0d, budget %0d",
               clean_cycle, drop_cycle, cleanup_cycle, monitor.cycle, monitor.cycle_budget);
    endtask

    // Random PHY-master acknowledge drops on one victim page while the other pages run
    // jobs. The watcher runs after the observer in every cycle and sets the controller's
    // drop for the next edge, so the acknowledge falls in the cycle after the one chosen.
    bit drop_on;
    int unsigned drop_victim;
    bit drop_armed;
    drop_style_e drop_style;
    longint drop_window;
    int unsigned drop_param;
    int unsigned drop_delay;
    int unsigned drop_tries;
    bit drop_fired;
    bit drop_counting;
    int drop_countdown;
    longint drop_in_window;
    int unsigned drop_bursts;
    int unsigned drop_mrrs;
    int unsigned drops_taken[3];
    int unsigned drops_missed;
    int unsigned drops_drift_waiting;
    bit drop_need_drift;
    longint drop_rises_at[MaxSubch];
    string drop_error;

    // The next command of another page that uses the compare after a drop, an MRR or a
    // read or write burst, by the style of the drop
    bit drop_next_watch;
    drop_style_e drop_next_style;
    int unsigned drops_then_mrr[3];
    int unsigned drops_then_burst[3];

    // jobs of each page: the one in hand, completions, and jobs a fence ended
    bit drop_in_hand[MaxSubch];
    logic [NumKinds-1:0] drop_kinds[MaxSubch];
    logic [MaxRanks-1:0] drop_ranks[MaxSubch];
    int unsigned drop_done[MaxSubch];
    int unsigned drop_submits[MaxSubch];
    int unsigned drop_dropped;
    int unsigned drop_fences;
    bit drop_clean;
    bit drop_trace;
    logic [MaxRanks-1:0] drop_read_ok[MaxSubch];

    function void drop_sample();
      int unsigned v;
      bit req;
      bit ack;
      bit cmd_here;
      v = drop_victim;
      req = vif.phymstr_req[v];
      ack = vif.phymstr_ack[v];
      cmd_here = vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == v;

      if (drop_next_watch && vif.cmd_valid && vif.cmd_ready && vif.cmd.subch != v) begin
        if (vif.cmd.kind == CMD_MRR) begin
          drops_then_mrr[drop_next_style]++;
          drop_next_watch = 1'b0;
        end else if (vif.cmd.kind == CMD_RD || vif.cmd.kind == CMD_WR) begin
          drops_then_burst[drop_next_style]++;
          drop_next_watch = 1'b0;
        end
      end

      // A drop set in the cycle before counts when the acknowledge fell under a high
      // request. One that fell with the request is an ordinary release, so the next
      // window of the job is tried.
      if (drop_fired) begin
        drop_fired = 1'b0;
        if (ack) begin
          drop_error = $sformatf("cycle %0d: subch %0d acknowledge still high after the controller's drop",
                                 now, v);
        end else if (req) begin
          drops_taken[drop_style]++;
          if (drop_drift_waiting()) drops_drift_waiting++;
          drop_armed = 1'b0;
          drop_next_watch = 1'b1;
          drop_next_style = drop_style;
          $display("cycle %0d: subch %0d acknowledge dropped (%s, %0d cycles into its window, after %0d bursts and %0d MRRs)",
                   now, v, drop_style.name(), drop_in_window, drop_bursts, drop_mrrs);
        end else begin
          fences.armed[v] = 1'b0;
          drops_missed++;
          drop_counting = 1'b0;
          drop_window++;
          if (++drop_tries >= DropTries) drop_armed = 1'b0;
        end
      end

      if (drop_armed && !drop_fired && mstr_rise_count[v] == drop_window) begin
        if (req && ack) begin
          if (!drop_counting) begin
            drop_counting = 1'b1;
            drop_in_window = 0;
            drop_bursts = 0;
            drop_mrrs = 0;
            drop_countdown = -1;
          end
          drop_in_window++;
          if (cmd_here && (vif.cmd.kind == CMD_RD || vif.cmd.kind == CMD_WR)) begin
            drop_bursts++;
            if (drop_style == DROP_BURST && drop_countdown < 0 && drop_bursts >= drop_param &&
                (!drop_need_drift || drop_drift_waiting()))
              drop_countdown = int'(drop_delay);
          end
          if (cmd_here && vif.cmd.kind == CMD_MRR) begin
            drop_mrrs++;
            if (drop_style == DROP_MRR && drop_countdown < 0 && drop_mrrs >= drop_param &&
                (!drop_need_drift || drop_drift_waiting()))
              drop_countdown = int'(drop_delay);
          end
          if (drop_style == DROP_OFFSET && drop_in_window == longint'(drop_param))
            drop_countdown = 0;
          if (drop_countdown == 0) begin
            fences.predict(v, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
            mstr_mc[v].drop_now = 1'b1;
            drop_fired = 1'b1;
            drop_countdown = -1;
          end else if (drop_countdown > 0) begin
            drop_countdown--;
          end
        end else if (drop_counting && !req) begin
          drop_counting = 1'b0;
          drop_window++;
          if (++drop_tries >= DropTries) drop_armed = 1'b0;
        end
      end
    endfunction

    // Counts of the tracking pages net to zero inside their own PHY-master windows and for
    // LoopGuard cycles after each acknowledge fall, on top of the guard of the loop log.
    // Without this, the exact cycle in which the block starts counting again after a
    // window moves an integrator that sits next to the dead band across it now and then.
    logic [MaxSubch-1:0] drop_tracked;
    longint drop_ack_fall[MaxSubch];
    bit drop_ack_seen[MaxSubch];

    // The bench's random backpressure counts only the refused cycles against the port-stall
    // limit, while a refused write that alternates with the other source's writes also
    // counts in the cycles in which that write is on offer (Port stalls). We hold both
    // readies high while the port-stall model has an open window within three cycles of
    // the limit, so that the PHY meets it.
    bit drop_pace_on;
    bit drop_ready_held;
    int unsigned drop_cmd_pct;
    int unsigned drop_dly_pct;

    function void drop_pace();
      bit at_limit;
      at_limit = 1'b0;
      for (int s = 0; s < num_subch; s++)
        if ((stall_model.slice_open[s] || stall_model.upd_open[s]) &&
            stall_model.count[s] + 3 >= stall_model.limit[s])
          at_limit = 1'b1;
      if (at_limit && !drop_ready_held) begin
        drop_ready_held = 1'b1;
        cmd_ready_pct = 100;
        dly_ready_pct = 100;
      end else if (!at_limit && drop_ready_held) begin
        drop_ready_held = 1'b0;
        cmd_ready_pct = drop_cmd_pct;
        dly_ready_pct = drop_dly_pct;
      end
    endfunction

    function longint drop_worst_stall();
      longint worst;
      worst = 0;
      for (int s = 0; s < num_subch; s++)
        if (stall_model.worst_count[s] > worst) worst = stall_model.worst_count[s];
      return worst;
    endfunction

    function void drop_guard();
      if (drop_pace_on) drop_pace();
      for (int s = 0; s < num_subch; s++) begin
        if (!drop_tracked[s]) continue;
        if (!vif.phymstr_ack[s] && drop_ack_seen[s]) drop_ack_fall[s] = now;
        drop_ack_seen[s] = vif.phymstr_ack[s];
        if (vif.phymstr_req[s] || vif.phymstr_ack[s] || now - drop_ack_fall[s] <= LoopGuard)
          plants[s].pd_balanced = 1'b1;
      end
    endfunction

    task drop_watch();
      forever begin
        @(posedge vif.clk);
        #2;
        if (vif.block_rst_n && drop_on) drop_sample();
        if (vif.block_rst_n) drop_guard();
        if (drop_error != "") tb_fail(drop_error);
      end
    endtask

    // The first page after the victim in round-robin order that holds a job holds a
    // write-drift job that has not had a window yet, so the next owner's first use of the
    // compare is likely an MRR. Deficits can make the scheduler pass that page, so this
    // is a bias and not a certainty.
    function bit drop_drift_waiting();
      for (int k = 1; k < num_subch; k++) begin
        int unsigned s;
        s = (drop_victim + k) % num_subch;
        if (drop_in_hand[s] && !vif.fenced[s])
          return drop_kinds[s] == NumKinds'(1 << KIND_WR_DRIFT) &&
                 mstr_rise_count[s] == drop_rises_at[s];
      end
      return 1'b0;
    endfunction

    // A drop in a later window of the victim, counted from the windows it has had. From
    // the victim's third job on, more than half of the drops in a code step or an MRR wait
    // also wait for a write-drift job next in line, which is where a step or capture left
    // behind by the lost window would meet the next owner's MRR.
    function void arm_drop(drop_style_e style, int unsigned ahead, int unsigned param,
                           int unsigned delay);
      drop_armed = 1'b1;
      drop_need_drift = style != DROP_OFFSET && drop_submits[drop_victim] > 2 && urange(0, 99) < 60;
      drop_style = style;
      drop_window = mstr_rise_count[drop_victim] + longint'(ahead);
      drop_param = param;
      drop_delay = delay;
      drop_tries = 0;
      drop_counting = 1'b0;
      drop_countdown = -1;
    endfunction

    // Measurements of one page dropped from the training model before its next job, so
    // that neither a sweep cut by a fence nor the first gate samples of an earlier job
    // stand in for the new ones
    function void forget_page(int unsigned s);
      longint first;
      longint last;
      longint keys[$];
      for (int f = 0; f < 2; f++)
        for (int r = 0; r < num_ranks; r++)
          for (int d = 0; d < num_bits; d++) begin
            int unsigned lane;
            lane = train.dq_lane(f, s, r, d);
            train.dq_fresh[lane] = 1'b0;
            for (int c = 0; c < num_codes; c++) begin
              train.dq_errors[lane * num_codes + c] = 0;
              train.dq_bursts[lane * num_codes + c] = 0;
            end
          end
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int unsigned lane;
          lane = train.nibble_lane(s, r, n);
          train.wl_fresh[lane] = 1'b0;
          train.gate_fresh[lane] = 1'b0;
          for (int c = 0; c < num_codes; c++) begin
            train.wl_ones[lane * num_codes + c] = 0;
            train.wl_count[lane * num_codes + c] = 0;
          end
        end
      first = longint'(train.nibble_lane(s, 0, 0)) * num_codes * num_codes;
      last = longint'(train.nibble_lane(s, num_ranks - 1, num_nibbles - 1) + 1) * num_codes *
             num_codes;
      foreach (train.gate_count[key]) if (key >= first && key < last) keys.push_back(key);
      foreach (keys[i]) begin
        train.gate_ones.delete(keys[i]);
        train.gate_count.delete(keys[i]);
        if (train.gate_first_count.exists(keys[i])) begin
          train.gate_first_ones.delete(keys[i]);
          train.gate_first_count.delete(keys[i]);
        end
      end
    endfunction

    // Kinds of a job: write drift often, so that a page with an MRR first is usually
    // waiting when the victim loses its window
    function logic [NumKinds-1:0] drop_draw_kinds(bit victim);
      int unsigned pick;
      pick = urange(0, 99);
      if (victim) begin
        if (pick < 25) return NumKinds'(1 << KIND_WR_DRIFT);
        if (pick < 50) return NumKinds'(1 << KIND_WR_LEVEL);
        if (pick < 62) return NumKinds'(1 << KIND_RD_GATE);
        if (pick < 75) return NumKinds'(1 << KIND_RD_CENTER);
        if (pick < 88) return NumKinds'(1 << KIND_WR_CENTER);
        if (pick < 94) return NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_WR_DRIFT));
        return NumKinds'((1 << KIND_RD_GATE) | (1 << KIND_RD_CENTER));
      end
      if (pick < 50) return NumKinds'(1 << KIND_WR_DRIFT);
      if (pick < 63) return NumKinds'(1 << KIND_WR_LEVEL);
      if (pick < 71) return NumKinds'(1 << KIND_RD_GATE);
      if (pick < 81) return NumKinds'(1 << KIND_RD_CENTER);
      if (pick < 90) return NumKinds'(1 << KIND_WR_CENTER);
      if (pick < 94) return NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_WR_CENTER));
      if (pick < 97) return NumKinds'((1 << KIND_RD_GATE) | (1 << KIND_RD_CENTER));
      return NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_WR_DRIFT));
    endfunction

    // A job in a random class on one rank or two. Write centering reads its bursts back,
    // so it runs only on ranks whose reads work, after a read centering there or behind
    // one in the same job.
    task drop_submit(int unsigned s, logic [NumKinds-1:0] kinds);
      logic [15:0] offset;
      logic [MaxRanks-1:0] ranks;
      if (urange(0, 99) < 70) begin
        ranks = MaxRanks'(1 << urange(0, num_ranks - 1));
      end else if (num_ranks <= 2) begin
        ranks = all_ranks();
      end else begin
        ranks = MaxRanks'(1 << urange(0, num_ranks - 1));
        while ($countones(ranks) < 2) ranks |= MaxRanks'(1 << urange(0, num_ranks - 1));
      end
      if (kinds[KIND_WR_CENTER] && !kinds[KIND_RD_CENTER]) begin
        if ((ranks & drop_read_ok[s]) != '0) ranks &= drop_read_ok[s];
        else kinds[KIND_RD_CENTER] = 1'b1;
      end
      case (urange(0, 2))
        0: offset = PageJobInitial;
        1: offset = PageJobFirmware;
        default: offset = PageJobPeriodic;
      endcase
      forget_page(s);
      drop_kinds[s] = kinds;
      drop_ranks[s] = ranks;
      drop_in_hand[s] = 1'b1;
      drop_rises_at[s] = mstr_rise_count[s];
      drop_submits[s]++;
      if (drop_trace)
        $display("cycle %0d: subch %0d job %0d submitted, kinds 0x%02h ranks %b", now, s,
                 drop_submits[s], kinds, ranks);
      apb.write(page_addr(s, offset), {20'h0, 4'(ranks), 1'b0, 7'(kinds)});
    endtask

    // A victim job and where its window is lost, if it is. The first job tries to lose its
    // window while an MRR waits for data and the second inside a code step of write
    // leveling, so that a run has both.
    task drop_victim_job(bit final_job);
      logic [NumKinds-1:0] kinds;
      bit sweeps;
      int unsigned pick;
      int unsigned v;
      v = drop_victim;
      if (final_job) begin
        drop_submit(v, drop_draw_kinds(1'b1));
        return;
      end
      if (drop_submits[v] == 0) begin
        drop_submit(v, NumKinds'(1 << KIND_WR_DRIFT));
        arm_drop(DROP_MRR, 1, urange(1, 2), urange(0, 10));
        return;
      end
      if (drop_submits[v] == 1) begin
        drop_submit(v, NumKinds'(1 << KIND_WR_LEVEL));
        arm_drop(DROP_BURST, urange(1, 3), urange(1, 9), urange(0, 2));
        return;
      end
      kinds = drop_draw_kinds(1'b1);
      drop_submit(v, kinds);
      if (urange(0, 99) >= 70) return;
      sweeps = (kinds & NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_RD_GATE) |
                                  (1 << KIND_RD_CENTER) | (1 << KIND_WR_CENTER))) != '0;
      pick = urange(0, 99);
      if (sweeps && pick < 55) arm_drop(DROP_BURST, urange(1, 3), urange(1, 9), urange(0, 2));
      else if (!sweeps && pick < 60) arm_drop(DROP_MRR, 1, urange(1, 2), urange(0, 10));
      else arm_drop(DROP_OFFSET, sweeps ? urange(1, 3) : 1, urange(1, sweeps ? 480 : 240), 0);
    endtask

    // Every center of a completed job against the training model and the plant
    task check_drop_job(int unsigned s);
      int unsigned none[MaxBits];
      int unsigned zeros[MaxNibbles];
      foreach (none[d]) none[d] = 0;
      foreach (zeros[n]) zeros[n] = 0;
      for (int r = 0; r < num_ranks; r++) begin
        if (!drop_ranks[s][r]) continue;
        if (drop_kinds[s][KIND_WR_LEVEL]) check_wl(s, r, '0, zeros);
        if (drop_kinds[s][KIND_RD_GATE]) check_gate(s, r, '0, zeros, zeros, 1'b0);
        if (drop_kinds[s][KIND_RD_CENTER]) check_dq(DLY_RD_DQ, s, r, '0, none);
        if (drop_kinds[s][KIND_WR_CENTER]) check_dq(DLY_WR_DQ, s, r, '0, none);
      end
      report_misses($sformatf("subch %0d job %0d, kinds 0x%02h ranks %b", s, drop_done[s],
                              drop_kinds[s], drop_ranks[s]));
    endtask

    // A job-done interrupt: the count moves by one for the job in hand, which is checked
    task drop_job_done(int unsigned s);
      logic [31:0] data;
      apb.write(page_addr(s, PageIrqStatus), 32'h2);
      read_field(s, PageJobCount, data);
      if (data[15:0] == 16'(drop_done[s])) return;
      if (!drop_in_hand[s] || data[15:0] != 16'(drop_done[s] + 1))
        tb_fail($sformatf("subch %0d job count %0d, %0d jobs completed before and %0d in hand",
                          s, data[15:0], drop_done[s], drop_in_hand[s]));
      if (s == drop_victim) drop_armed = 1'b0;
      drop_done[s]++;
      drop_in_hand[s] = 1'b0;
      if (drop_kinds[s][KIND_RD_CENTER]) drop_read_ok[s] |= drop_ranks[s];
      if (drop_trace) $display("cycle %0d: subch %0d job done, %0d so far", now, s, drop_done[s]);
      check_drop_job(s);
      if (s == drop_victim) drop_clean = 1'b1;
    endtask

    // The victim fenced for its drop alone, nothing of it while fenced, then the recovery
    // and its cleanup window, which may lose its window too
    task drop_fence();
      logic [31:0] data;
      longint start;
      longint latency;
      longint rises;
      int unsigned commands;
      int unsigned writes;
      int unsigned v;
      v = drop_victim;
      drop_fences++;
      latency = fences.latency(v);
      if (latency < 1 || latency > 1 + FenceFlagLatency)
        tb_fail($sformatf("subch %0d fence flag %0d cycles after the acknowledge fell, expected 1 to %0d",
                          v, latency, 1 + FenceFlagLatency));
      if (drops_taken[0] + drops_taken[1] + drops_taken[2] != drop_fences)
        tb_fail($sformatf("subch %0d fence %0d after %0d drops", v, drop_fences,
                          drops_taken[0] + drops_taken[1] + drops_taken[2]));
      read_field(v, PageStatus, data);
      if (!data[StFenced]) tb_fail($sformatf("subch %0d status 0x%08h while fenced", v, data));
      read_field(v, PageError, data);
      if (data[17:0] != 18'(1 << ERR_MSTR_ACK_DROP))
        tb_fail($sformatf("subch %0d ERROR 0x%05h, expected the acknowledge drop alone", v,
                          data[17:0]));
      // a handshake record has kind, rank, nibble and bit zero
      read_field(v, PageErrorInfo, data);
      if (data[17:0] != 18'(ERR_MSTR_ACK_DROP))
        tb_fail($sformatf("subch %0d ERROR_INFO 0x%05h, expected a handshake record 0x%05h", v,
                          data[17:0], 18'(ERR_MSTR_ACK_DROP)));
      read_field(v, PageFenceCount, data);
      if (data[15:0] != 16'(drop_fences))
        tb_fail($sformatf("subch %0d fence count %0d after %0d fences", v, data[15:0],
                          drop_fences));
      read_field(v, PageIrqStatus, data);
      if ((data[3:0] & 4'h5) != 4'h5)
        tb_fail($sformatf("subch %0d IRQ_STATUS 0x%01h without the fence and error bits", v,
                          data[3:0]));

      // the job in hand either completed just before or was ended by the fence
      read_field(v, PageJobCount, data);
      if (drop_in_hand[v] && data[15:0] == 16'(drop_done[v] + 1)) begin
        $display("subch %0d job completed at the drop", v);
        drop_job_done(v);
      end else if (data[15:0] != 16'(drop_done[v])) begin
        tb_fail($sformatf("subch %0d job count %0d at the fence, %0d jobs completed", v,
                          data[15:0], drop_done[v]));
      end
      if (drop_in_hand[v]) drop_dropped++;
      drop_in_hand[v] = 1'b0;
      read_field(v, PageDroppedCount, data);
      if (data[15:0] != 16'(drop_dropped))
        tb_fail($sformatf("subch %0d DROPPED_COUNT %0d, %0d jobs ended by its fences", v,
                          data[15:0], drop_dropped));
      drop_armed = 1'b0;
      drop_clean = 1'b0;

      // fenced: no request, command or delay write of the victim
      rises = mstr_rise_count[v];
      commands = monitor.commands_to[v];
      writes = monitor.writes_to[v];
      ticks(urange(0, 1500));
      if (mstr_rise_count[v] != rises || monitor.commands_to[v] != commands ||
          monitor.writes_to[v] != writes || vif.phyupd_req[v] || !vif.fenced[v])
        tb_fail($sformatf("subch %0d active while fenced: %0d requests, %0d commands, %0d writes",
                          v, mstr_rise_count[v] - rises, monitor.commands_to[v] - commands,
                          monitor.writes_to[v] - writes));

      // recovery, with a drop in the cleanup window now and then
      apb.write(page_addr(v, PageError), 32'h0003_FFFF);
      apb.write(page_addr(v, PageIrqStatus), 32'hF);
      if (drop_next_style != DROP_OFFSET && urange(0, 99) < 20)
        arm_drop(DROP_OFFSET, 1, urange(1, 150), 0);
      recover(v);
      start = now;
      forever begin
        read_field(v, PageStatus, data);
        if (vif.fenced[v]) return;
        if (!data[StDirty] && !data[StFenced]) break;
        if (now - start > 60000)
          tb_fail($sformatf("subch %0d status 0x%08h 60000 cycles after the recover write", v,
                            data));
        ticks(32);
      end
      drop_armed = 1'b0;
      read_field(v, PageIrqStatus, data);
      if (!data[3])
        tb_fail($sformatf("subch %0d IRQ_STATUS 0x%01h after the recovery, no recovered bit", v,
                          data[3:0]));
      apb.write(page_addr(v, PageIrqStatus), 32'h8);
      $display("cycle %0d: subch %0d recovered after fence %0d", now, v, drop_fences);
    endtask

    // One poll: completions, the victim's fence, and new jobs while the run lasts
    task drop_poll(logic [MaxSubch-1:0] active, bit submit_more);
      logic [31:0] data;
      apb.read(GlbIrqSummary, data);
      for (int s = 0; s < num_subch; s++) if (active[s] && data[s]) drop_job_done(s);
      if (vif.fenced[drop_victim]) drop_fence();
      if (submit_more)
        for (int s = 0; s < num_subch; s++)
          if (active[s] && !drop_in_hand[s] && !vif.fenced[s]) begin
            if (s == drop_victim) drop_victim_job(1'b0);
            else drop_submit(s, drop_draw_kinds(1'b0));
          end
      ticks(16);
    endtask

    function bit drop_jobs_in_hand(logic [MaxSubch-1:0] active);
      for (int s = 0; s < num_subch; s++) if (active[s] && drop_in_hand[s]) return 1'b1;
      return 1'b0;
    endfunction

    // Several pages run random jobs of the example tables, some with tracking, while the
    // controller drops the acknowledges of one victim page at random points of random
    // windows. Only the victim is fenced, with the drop as its cause, and every job of
    // every page, the victim's after each recovery included, commits what the training
    // model predicts. The tracking pages' moves go to the NumPy loop model, which finds
    // any move that was lost or not predicted.
    task test_mstr_drop_random();
      logic [MaxSubch-1:0] active;
      logic [MaxSubch-1:0] tracked;
      logic [31:0] data;
      int unsigned pages[MaxSubch];
      int unsigned count;
      int unsigned tracked_count;
      int unsigned victim;
      int unsigned longest_interval;
      int unsigned total_jobs;
      longint origin;
      longint start;
      longint stop_at;

      if (num_subch < 3) tb_fail("the test needs at least three subchannels");
      drop_trace = $test$plusargs("drop_trace");
      monitor.cycle_budget = monitor.cycle + DropBudget;
      origin = now;
      example_start();
      set_backpressure(urange(85, 100), urange(85, 100));
      drop_cmd_pct = cmd_ready_pct;
      drop_dly_pct = dly_ready_pct;
      drop_ready_held = 1'b0;
      drop_pace_on = 1'b1;

      // pages with jobs, the victim among them, and tracking on one or two of the others
      for (int s = 0; s < num_subch; s++) pages[s] = s;
      for (int i = num_subch - 1; i > 0; i--) begin
        int unsigned j;
        int unsigned swap;
        j = urange(0, i);
        swap = pages[i];
        pages[i] = pages[j];
        pages[j] = swap;
      end
      count = urange(3, num_subch);
      active = '0;
      for (int i = 0; i < count; i++) active[pages[i]] = 1'b1;
      victim = pages[urange(0, count - 1)];
      tracked = '0;
      tracked_count = urange(1, 2);
      for (int i = 0; i < count && tracked_count != 0; i++)
        if (pages[i] != victim) begin
          tracked[pages[i]] = 1'b1;
          tracked_count--;
        end
      focus = victim;
      drop_victim = victim;
      for (int s = 0; s < MaxSubch; s++) drop_ack_fall[s] = -1000000;
      drop_tracked = tracked;
      $display("MSTR_DROP_SETUP pages=%b victim=%0d tracking=%b command_ready=%0d delay_ready=%0d budget=%0d",
               active, victim, tracked, cmd_ready_pct, dly_ready_pct, DropBudget);

      // plants: leveling edges with write eyes on them, gate edges, read eyes, and eyes
      // shared by each nibble where read DQS is trained for tracking
      for (int s = 0; s < num_subch; s++) begin
        plants[s].vref_model = 1'b0;
        make_wl_plant(s);
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) plants[s].gate_edge[r][n] = gate_edge_pick();
        if (tracked[s]) begin
          make_dqs_eyes(s);
          plants[s].drift_period = 0;
        end else begin
          make_plain_eyes(s);
        end
        mstr_mc[s].ack_min = 1;
        mstr_mc[s].ack_max = 6;
      end

      program_example_tables();
      if (tracked != '0)
        write_step(KIND_RD_CENTER, 4, step_sweep(DLY_RD_DQS, 1'b0, 1'b0, setup.hyst,
                                                 setup.threshold, setup.bursts,
                                                 setup.burst_gap, setup.settle, setup.pattern));
      for (int s = 0; s < num_subch; s++) begin
        drop_done[s] = 0;
        drop_submits[s] = 0;
        drop_in_hand[s] = 1'b0;
        drop_read_ok[s] = tracked[s] ? all_ranks() : '0;
        if (!active[s]) begin
          apb.write(page_addr(s, PageCtrl), 32'h0);
          continue;
        end
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        if (s == victim) apb.write(page_addr(s, PageRecoverTime), urange(16, 128));
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_clean(active, 200000);

      // read DQS trained on every rank of the tracking pages, then the example read
      // centering table back and tracking on, with its moves logged for the loop model
      longest_interval = 0;
      if (tracked != '0) begin
        for (int s = 0; s < num_subch; s++)
          if (tracked[s]) submit_kinds(s, NumKinds'(1 << KIND_RD_CENTER), all_ranks());
        wait_jobs(tracked, 1, 400000);
        for (int s = 0; s < num_subch; s++) begin
          if (!tracked[s]) continue;
          drop_done[s] = 1;
          apb.write(page_addr(s, PageIrqStatus), 32'h2);
          for (int r = 0; r < num_ranks; r++)
            for (int n = 0; n < num_nibbles; n++) begin
              apb.read(shadow_addr(s, r, n, SlotRdDqs), data);
              if (!data[8])
                tb_fail($sformatf("subch %0d rank %0d nibble %0d read DQS not committed", s, r, n));
            end
        end
        write_step(KIND_RD_CENTER, 4, ExampleTables[KIND_RD_CENTER][4]);
        loop_open("mstr_drop_random");
        for (int s = 0; s < num_subch; s++) begin
          int unsigned interval;
          if (!tracked[s]) continue;
          interval = urange(1024, 4096);
          if (interval > longest_interval) longest_interval = interval;
          set_loop(s, 16, 2, 1, 1, interval);
          plants[s].drift_period = DriftPeriod;
          plants[s].drift_origin = plants[s].cycle;
          plants[s].pd_jitter = 1;
          plants[s].pd_gain = 4;
        end
        tracking_on(tracked, 1'b1);
      end
      $display("cycle %0d: bring-up done, %0d cycles", now, now - origin);

      // jobs on every page while the victim loses windows
      drop_on = 1'b1;
      start = now;
      stop_at = now + DropRunCycles;
      while (now < stop_at) drop_poll(active, 1'b1);
      while (drop_jobs_in_hand(active) || vif.fenced[victim]) begin
        drop_poll(active, 1'b0);
        if (now - start > DropRunCycles + DropDrainCycles)
          tb_fail($sformatf("jobs still in hand %0d cycles after the last submit", DropDrainCycles));
      end

      // a last victim job with no drop, when the last thing it saw was a fence
      drop_armed = 1'b0;
      if (!drop_clean) begin
        drop_victim_job(1'b1);
        while (drop_in_hand[victim]) begin
          drop_poll(active, 1'b0);
          if (vif.fenced[victim]) tb_fail("victim fenced with no drop armed");
          if (now - start > DropRunCycles + DropDrainCycles)
            tb_fail("the victim's last job did not complete");
        end
      end
      drop_on = 1'b0;
      $display("cycle %0d: jobs done, %0d cycles after the first submit", now, now - start);
      $display("port-stall model: worst window count %0d against a limit of %0d",
               drop_worst_stall(), stall_model.port_stall);

      // quiet counts let the last tracking moves land before the log closes
      if (tracked != '0) begin
        for (int s = 0; s < num_subch; s++) if (tracked[s]) plants[s].pd_force = PD_BALANCED;
        ticks(3 * longest_interval + 2000);
        loop_close_and_check();
      end

      // the other pages untouched apart from their jobs, the victim with its fences
      total_jobs = 0;
      for (int s = 0; s < num_subch; s++) begin
        total_jobs += drop_done[s];
        if (s == victim) continue;
        check_untouched(s, drop_done[s]);
        read_field(s, PageDroppedCount, data);
        if (data[15:0] != 0) tb_fail($sformatf("subch %0d DROPPED_COUNT %0d", s, data[15:0]));
        if (active[s] && drop_done[s] < (tracked[s] ? 2 : 1))
          tb_fail($sformatf("subch %0d completed %0d jobs", s, drop_done[s]));
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++)
            if (wr_moves[s][r][n].size() != 0)
              tb_fail($sformatf("subch %0d rank %0d nibble %0d: write DQS tracking move with no baseline count",
                                s, r, n));
      end
      read_field(victim, PageStatus, data);
      if (data[StFenced] || data[StDirty] || vif.fenced[victim])
        tb_fail($sformatf("victim status 0x%08h at the end", data));
      read_field(victim, PageFenceCount, data);
      if (data[15:0] != 16'(drop_fences))
        tb_fail($sformatf("victim fence count %0d, %0d drops", data[15:0], drop_fences));
      read_field(victim, PageJobCount, data);
      if (data[15:0] != 16'(drop_done[victim]))
        tb_fail($sformatf("victim job count %0d, %0d jobs completed", data[15:0],
                          drop_done[victim]));
      if (plants[victim].errors != 0)
        tb_fail($sformatf("plant of subch %0d: %s", victim, plants[victim].first_error));
      if (train.stray != 0)
        tb_fail($sformatf("%0d returned bursts or samples with no command outstanding",
                          train.stray));

      $display("MSTR_DROP_RESULT victim=%0d fences=%0d offset=%0d burst=%0d mrr=%0d with_release=%0d drift_waiting=%0d then_mrr=%0d,%0d,%0d then_burst=%0d,%0d,%0d jobs=%0d victim_jobs=%0d victim_ended=%0d cycles=%0d truth_misses=%0d",
               victim, drop_fences, drops_taken[DROP_OFFSET], drops_taken[DROP_BURST],
               drops_taken[DROP_MRR], drops_missed, drops_drift_waiting,
               drops_then_mrr[DROP_OFFSET], drops_then_mrr[DROP_BURST], drops_then_mrr[DROP_MRR],
               drops_then_burst[DROP_OFFSET],
               drops_then_burst[DROP_BURST], drops_then_burst[DROP_MRR], total_jobs,
               drop_done[victim], drop_dropped, now - origin, truth_misses.size());
      if (drop_fences < DropMinimum || drops_taken[DROP_BURST] == 0 || drops_taken[DROP_MRR] == 0)
        tb_fail($sformatf("%0d drops (%0d in code steps, %0d in MRR waits), the test needs %0d with one of each",
                          drop_fences, drops_taken[DROP_BURST], drops_taken[DROP_MRR],
                          DropMinimum));
      if (drop_done[victim] == 0) tb_fail("the victim completed no job");
    endtask

    task run(string name);
      int unsigned weights[MaxSubch];
      case (name)
        "table_apb_wait": begin
          start_observers();
          fork
            apb_watch();
          join_none
          test_table_apb_wait();
          check_observers();
        end
        "setting_rules": begin
          start_observers();
          test_setting_rules();
          check_observers();
        end
        "wait_worst", "wait_default_wl", "wait_default_gate", "wait_default_rd",
        "wait_default_wr", "wait_default_rd_vref", "wait_default_wr_vref",
        "wait_default_drift": begin
          start_observers();
          fork
            share_watch();
            train_watch();
          join_none
          case (name)
            "wait_default_wl": test_wait_worst(KIND_WR_LEVEL, 1'b0);
            "wait_default_gate": test_wait_worst(KIND_RD_GATE, 1'b0);
            "wait_default_rd": test_wait_worst(KIND_RD_CENTER, 1'b0);
            "wait_default_wr": test_wait_worst(KIND_WR_CENTER, 1'b0);
            "wait_default_rd_vref": test_wait_worst(KIND_RD_VREF, 1'b0);
            "wait_default_wr_vref": test_wait_worst(KIND_WR_VREF, 1'b0);
            "wait_default_drift": test_wait_worst(KIND_WR_DRIFT, 1'b0);
            default: test_wait_worst(KIND_RD_VREF, 1'b1);
          endcase
          check_observers();
        end
        "share_equal", "share_unequal", "share_spread", "share_short_equal",
        "share_short_weighted", "share_short_spread", "share_default_wr_vref",
        "share_default_mix": begin
          start_observers();
          case (name)
            "share_equal": test_share(name, 0);
            "share_unequal": test_share(name, 1);
            "share_short_equal": test_share_short(name, 0);
            "share_short_weighted": test_share_short(name, 1);
            "share_short_spread": test_share_short(name, 2);
            "share_default_wr_vref": test_share_defaults(name, 1'b0);
            "share_default_mix": test_share_defaults(name, 1'b1);
            default: test_share(name, 2);
          endcase
          check_observers();
        end
        "slice_cut_cmd", "slice_cut_dly", "stall_cmd_under", "stall_cmd_over",
        "stall_dly_under", "stall_dly_over", "stall_cmd_latched": begin
          start_observers();
          fork
            cut_watch();
            stall_watch();
          join_none
          case (name)
            "slice_cut_cmd": test_slice_cut(1'b0, 0);
            "slice_cut_dly": test_slice_cut(1'b1, 0);
            "stall_cmd_under": test_slice_cut(1'b0, 1);
            "stall_cmd_over": test_slice_cut(1'b0, 2);
            "stall_dly_under": test_slice_cut(1'b1, 1);
            "stall_cmd_latched": test_slice_cut(1'b0, 3);
            default: test_slice_cut(1'b1, 2);
          endcase
          check_observers();
        end
        "table_rule", "rd_center_stall", "budget_release", "dly_half_rate": begin
          start_observers();
          fork
            train_watch();
            budget_watch();
          join_none
          case (name)
            "table_rule": test_table_rule();
            "rd_center_stall": test_rd_center_stall();
            "budget_release": test_budget_release();
            default: test_dly_half_rate();
          endcase
          check_observers();
        end
        "pass_start_limit", "pass_start_limit_longest": begin
          start_observers();
          fork
            bound_watch();
          join_none
          test_pass_start_limit(name == "pass_start_limit_longest");
          check_observers();
        end
        "batch_stop": begin
          start_observers();
          fork
            share_watch();
            stop_watch();
          join_none
          test_batch_stop();
          check_observers();
        end
        "mstr_drop_mid_step": begin
          start_observers();
          fork
            step_drop_watch();
          join_none
          test_mstr_drop_mid_step();
          check_observers();
        end
        "mstr_drop_random": begin
          start_observers();
          fork
            loop_watch();
            drop_watch();
          join_none
          test_mstr_drop_random();
          check_observers();
        end
        "grant_upd_held": begin
          start_observers();
          fork
            share_watch();
          join_none
          case (name)
            default: test_grant_upd_held();
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
