// Unit testbench of coc_sched against an independent model of queues, deficits and budgets

module coc_sched_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;
  parameter int unsigned NumRanks = 2;
  localparam int unsigned NumNibbles = 10;

  // Assumptions where the specification is open
  //
  // A visit credits the quantum before the deficit is tested, so a subchannel
  // is passed over only when its deficit plus one quantum is not positive.
  // Only this reading serves every requesting subchannel once a round, which
  // the fairness condition counts on. Clearing the bit tests the deficit
  // before the credit instead.
  localparam bit CreditBeforeTest = 1'b1;
  // coc_dfi drops busy in the cycle the acknowledge falls and raises the
  // request in the cycle after slice_start, so a handoff to a different
  // candidate shows slice_start this many cycles after busy falls.
  localparam int unsigned HandoffGap = 1;
  // The phase of the budget windows against reset is not stated. Every phase
  // within this many cycles of the reset release is tried, and one of them
  // must explain every slice limit and every window's occupancy.
  localparam int BudgetPhaseSpan = 2;
  // A fence counts the active job among the flushed ones. Queue levels leave
  // out the active job. A failed job pulses no job_done. new_job marks the
  // first grant that carries the job, which can be a cleanup grant.
  // The deficit clear at a job end may land in the cycle the slot empties or
  // the next one, while the request may still be high. The event fields of
  // the status are one-cycle pulses, and jobs_flushed carries the count.
  localparam bit FlushCountsActiveJob = 1'b1;
  // Queue levels and flags settle within this many cycles of an event
  localparam int unsigned SettleCycles = 4;

  localparam int unsigned FairWindow = 262_144;
  localparam int unsigned WaitBound = 40_000;
  localparam int unsigned OverrunMax = 16;
  localparam int unsigned SwingMargin = 32;
  localparam int unsigned HandoffAllowance = 8;
  localparam int unsigned VisitMargin = 64;
  localparam real FairTolerance = 0.05;
  localparam int unsigned MaxPrints = 20;
  localparam int NumPhases = 2 * BudgetPhaseSpan + 1;

  // Clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  glb_cfg_t glb_cfg;
  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumSubch-1:0] job_submit;
  job_t [NumSubch-1:0] job_in;
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] mstr_busy;
  logic [NumSubch-1:0] mstr_req;
  logic [NumSubch-1:0] mstr_ready;
  logic [NumSubch-1:0] dirty;
  logic slice_start;
  slice_grant_t slice_grant;
  logic owner_valid;
  subch_id_t owner;
  logic [NumSubch-1:0] next_candidate;
  logic [NumSubch-1:0] upd_hold;
  logic [NumSubch-1:0] overdue;
  logic slice_done;
  slice_result_t slice_result;
  logic next_valid;
  job_t next_job;
  logic chain_done;
  logic chain_start;
  sched_status_t [NumSubch-1:0] status;

  coc_sched #(
      .NumSubch(NumSubch),
      .NumNibbles(NumNibbles),
      .NumRanks(NumRanks)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .glb_cfg_i(glb_cfg),
      .page_cfg_i(page_cfg),
      .job_submit_i(job_submit),
      .job_i(job_in),
      .fenced_i(fenced),
      .mstr_busy_i(mstr_busy),
      .mstr_req_i(mstr_req),
      .mstr_ready_i(mstr_ready),
      .upd_req_i('0),
      .dirty_i(dirty),
      .overdue_i(overdue),
      .slice_start_o(slice_start),
      .slice_grant_o(slice_grant),
      .owner_valid_o(owner_valid),
      .owner_o(owner),
      .next_candidate_o(next_candidate),
      .upd_hold_o(upd_hold),
      .slice_done_i(slice_done),
      .slice_result_i(slice_result),
      .next_valid_o(next_valid),
      .next_job_o(next_job),
      .chain_done_i(chain_done),
      .chain_start_i(chain_start),
      .status_o(status)
  );

  string test_name = "queues";
  int unsigned seed = 1;
  int unsigned errors = 0;
  string first_failure = "";

  function automatic void fail(longint cycle, string reason);
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, reason);
    if (errors < MaxPrints) $display("MISMATCH cycle %0d: %s", cycle, reason);
    errors++;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  class sched_bench;

    // Configuration seen by the DUT from the next cycle on
    glb_cfg_t glb_next;
    page_cfg_t page_next[NumSubch];

    // Controller and sequencer stand-in
    int unsigned ack_latency_min = 2;
    int unsigned ack_latency_max = 16;
    int unsigned release_latency_max = 16;
    int unsigned release_latency_min = 1;
    int unsigned early_end_percent = 10;
    int unsigned overrun_percent = 5;
    int unsigned fail_percent = 0;
    int unsigned slices_per_job_max = 12;
    int unsigned recover_min = 200;
    int unsigned recover_max = 2000;
    bit keep_work = 1'b0;
    bit toggle_ready = 1'b0;
    bit random_dirty = 1'b0;
    job_class_e refill_class = JOB_PERIODIC;
    int unsigned early_end_mask = 0;
    // Unused tail of every slice, as the sequencer's fit check leaves it: 0
    // keeps the older model of slices that end anywhere
    int unsigned tail_max = 0;
    // One subchannel whose PHY-update window is held open, whatever its turn
    int held_subch = -1;
    // A subchannel whose update window stays open this long from each turn
    // of the subchannel before it, so it is never ready at its own turn
    int turn_victim = -1;
    int unsigned turn_hold = 0;
    longint held_until = -1;
    int unsigned held_grants = 0;
    // Slice ends chosen to push one page's share error up (fair_adversary)
    bit adversary = 1'b0;
    int adversary_focus = 0;
    int unsigned adversary_phase = 64;
    int unsigned adversary_visits[NumSubch];

    bit req[NumSubch];
    bit ack[NumSubch];
    // Overdue tracking: subch lift_subch is overdue throughout and never
    // raises an update request, so its hold follows the lift rule alone
    bit lift_check = 1'b0;
    int lift_subch = 0;
    longint lift_cycles = 0;
    longint lift_low = 0;
    bit fenced_q[NumSubch];
    bit dirty_q[NumSubch];
    bit ready_q[NumSubch];
    longint fence_at[NumSubch];
    longint unfence_at[NumSubch];
    longint ready_at[NumSubch];
    bit submit_pending[NumSubch];
    job_t submit_job[NumSubch];
    bit done_pending;
    slice_result_t result_pending;

    bit slice_active = 1'b0;
    int slice_subch;
    longint slice_rise;
    int unsigned slice_limit;
    longint slice_ack_rise;
    longint slice_release;
    longint slice_ack_fall;
    int unsigned slice_release_latency;
    bit slice_cleanup;
    bit slice_window;
    int slices_left[NumSubch];
    bit fail_job[NumSubch];

    // Model of queues, job slots, deficits and budgets
    job_t queue_q[NumSubch][NumClasses][$];
    bit slot_valid[NumSubch];
    job_t slot_job[NumSubch];
    bit slot_started[NumSubch];
    longint deficit[NumSubch];
    int rr_last = NumSubch - 1;
    int stand_in_last = NumSubch - 1;
    int unsigned stand_in_grants = 0;
    longint used[NumSubch][NumPhases];
    longint window_of[NumSubch][NumPhases];
    bit phase_ok[NumPhases];
    longint occupancy_worst[NumPhases];
    bit order_check = 1'b0;
    bit trace = 1'b0;
    // A slice held past its limit breaks the budget by itself, so occupancy is
    // checked only in runs where the sequencer stand-in never overruns.
    bit check_occupancy = 1'b0;
    bit clear_slack[NumSubch];
    bit handoff_check = 1'b0;

    // Observed and expected event counts
    int unsigned exp_dropped[NumSubch];
    int unsigned exp_flushed[NumSubch];
    int unsigned exp_done[NumSubch];
    int unsigned obs_dropped[NumSubch];
    int unsigned obs_missed[NumSubch];
    int unsigned obs_flushed[NumSubch];
    int unsigned obs_done[NumSubch];
    longint last_missed[NumSubch];
    int missed_gap_expected[NumSubch];
    int unsigned missed_gap_errors = 0;

    // Measurements
    longint cycle = 0;
    longint cycle_limit = 3_000_000;
    longint reset_release = 0;
    longint config_changed = 0;
    longint busy_fall[NumSubch];
    longint wait_from[NumSubch];
    longint wait_worst = 0;
    int wait_worst_subch = -1;
    longint elig_from[NumSubch];
    longint grant_wait_worst = 0;
    longint grant_bound = 0;
    bit measure_grant_wait = 1'b0;
    longint charged_total[NumSubch];
    int unsigned grants[NumSubch];
    int unsigned cleanup_grants = 0;
    int unsigned limit_checks = 0;
    int unsigned config_races = 0;
    int unsigned limit_by_deficit = 0;
    int unsigned limit_by_budget = 0;
    int unsigned limit_by_max = 0;
    int unsigned straddles = 0;
    int unsigned order_passes = 0;
    int unsigned handoffs = 0;
    int unsigned handoff_hist[4];
    // Stand-in grants by cycles after the old owner's busy fell: 2, 3 to 8, later
    int unsigned stand_in_hist[3];
    int unsigned ready_blocked = 0;
    int unsigned window_ok_grants = 0;
    longint last_fall_cycle = -1;
    int last_fall_subch = -1;
    logic [NumSubch-1:0] candidate_prev = '0;
    longint candidate_since[NumSubch];
    bit record_charge = 1'b0;
    int unsigned prefix[NumSubch][$];

    // Sequencer stand-in for jobs that end inside a slice. A job is a number
    // of window cycles. At its end the stand-in tries the next queued job as
    // the sequencer does: a start test on the limit left, a table scan, then
    // the prologue check, and the job leaves its queue only if that passes.
    bit chain_mode = 1'b0;
    int unsigned job_min[NumSubch];
    int unsigned job_max[NumSubch];
    longint job_left[NumSubch];
    int unsigned piece_min = 60;
    int unsigned piece_max = 200;
    longint trial_end = -1;
    longint trial_piece;
    longint slice_hold;
    bit slice_job_end;
    bit chain_done_pending = 1'b0;
    bit chain_start_pending = 1'b0;
    bit slot_ended[NumSubch];
    int chain_class[NumSubch];
    job_t chain_job[NumSubch];
    int unsigned chains[NumSubch];
    int unsigned chain_misfits[NumSubch];
    int unsigned job_ends[NumSubch];
    int unsigned ends_unqueued = 0;
    int unsigned ends_disabled = 0;
    longint credited_low[NumSubch];
    longint credited_high[NumSubch];
    longint left_low[NumSubch];
    longint left_high[NumSubch];

    function new();
      for (int s = 0; s < NumSubch; s++) begin
        busy_fall[s] = -1;
        wait_from[s] = -1;
        elig_from[s] = -1;
        last_missed[s] = -1;
        missed_gap_expected[s] = 0;
        fence_at[s] = -1;
        unfence_at[s] = -1;
        ready_at[s] = -1;
        candidate_since[s] = -1;
        ready_q[s] = 1'b1;
      end
      for (int p = 0; p < NumPhases; p++) phase_ok[p] = 1'b1;
    endfunction

    // Register helpers

    // Overrun margin o = 16 + port_stall, and the slice maximum clamped at 4,096 - o
    function automatic longint overrun();
      return OverrunMax + longint'(glb_cfg.port_stall);
    endfunction

    function automatic int unsigned slice_max_of(int s);
      int unsigned value = page_cfg[s].slice_max;
      int unsigned ceiling = SliceMaxCycles - int'(overrun());
      return value > ceiling ? ceiling : value;
    endfunction

    // Budget reserve: the worst accepted release and the overrun
    function automatic longint reserve(int s);
      longint release_term = glb_cfg.release_allowance > page_cfg[s].release_timeout ?
                             glb_cfg.release_allowance : page_cfg[s].release_timeout;
      return release_term + overrun();
    endfunction

    function automatic longint quantum_of(int s);
      longint q = longint'(page_cfg[s].weight) * glb_cfg.quantum_unit;
      return q > slice_max_of(s) ? slice_max_of(s) : q;
    endfunction

    function automatic longint cap_of(int s);
      return quantum_of(s) + glb_cfg.slice_min + SwingMargin + glb_cfg.port_stall;
    endfunction

    function automatic longint margin(int s);
      return reserve(s) + glb_cfg.slice_min;
    endfunction

    function automatic longint budget_left(int s, int p);
      longint window = window_index(p);
      longint spent = (window_of[s][p] == window) ? used[s][p] : 0;
      return longint'(page_cfg[s].budget) - spent;
    endfunction

    function automatic longint window_index(int p);
      longint t = cycle - reset_release + (p - BudgetPhaseSpan);
      longint w = glb_cfg.budget_window == 0 ? 1 : glb_cfg.budget_window;
      if (t < 0) return -1;
      return t / w;
    endfunction

    function automatic bit has_work(int s);
      int count = 0;
      for (int c = 0; c < NumClasses; c++) count += queue_q[s][c].size();
      return slot_valid[s] || count > 0 || dirty_q[s];
    endfunction

    function automatic bit budget_ok(int s, int p);
      return budget_left(s, p) >= longint'(page_cfg[s].mstr_ack_timeout) + margin(s);
    endfunction

    function automatic bit budget_ok_any(int s);
      for (int p = 0; p < NumPhases; p++) if (phase_ok[p] && budget_ok(s, p)) return 1'b1;
      return 1'b0;
    endfunction

    function automatic bit enabled(int s);
      return glb_cfg.engine_enable && page_cfg[s].enable && !fenced_q[s] &&
          page_cfg[s].weight != 0;
    endfunction

    function automatic bit waiting(int s);
      return enabled(s) && has_work(s) && budget_ok(s, BudgetPhaseSpan) && ready_q[s];
    endfunction

    function automatic bit waiting_apart_ready(int s);
      return enabled(s) && has_work(s) && budget_ok(s, BudgetPhaseSpan);
    endfunction

    function automatic bit deficit_ok(int s);
      return CreditBeforeTest ? (deficit[s] + quantum_of(s) > 0) : (deficit[s] > 0);
    endfunction

    function automatic void credit(int s);
      deficit[s] += quantum_of(s);
      if (deficit[s] > cap_of(s)) deficit[s] = cap_of(s);
    endfunction

    // Queue model

    function automatic void start_next_job(int s);
      if (slot_valid[s] || fenced_q[s]) return;
      for (int c = 0; c < NumClasses; c++) begin
        if (queue_q[s][c].size() != 0) begin
          slot_job[s] = queue_q[s][c].pop_front();
          slot_valid[s] = 1'b1;
          slot_started[s] = 1'b0;
          slices_left[s] = pick(1, slices_per_job_max);
          fail_job[s] = ($urandom % 100) < fail_percent;
          wait_from[s] = cycle;
          return;
        end
      end
    endfunction

    function automatic void model_submit(int s, job_t j);
      if (fenced_q[s] || queue_q[s][j.job_class].size() >= 2) begin
        exp_dropped[s]++;
        return;
      end
      queue_q[s][j.job_class].push_back(j);
      start_next_job(s);
    endfunction

    function automatic void model_fence(int s);
      int flushed = 0;
      for (int c = 0; c < NumClasses; c++) begin
        flushed += queue_q[s][c].size();
        queue_q[s][c].delete();
      end
      if (slot_valid[s] && !slot_ended[s] && FlushCountsActiveJob) flushed++;
      slot_valid[s] = 1'b0;
      slot_ended[s] = 1'b0;
      exp_flushed[s] += flushed;
      deficit[s] = 0;
      wait_from[s] = -1;
    endfunction

    function automatic job_t random_job(job_class_e job_class);
      job_t j;
      j.job_class = job_class;
      j.kinds = NumKinds'(pick(1, (1 << NumKinds) - 1));
      j.ranks = MaxRanks'(pick(1, (1 << MaxRanks) - 1));
      return j;
    endfunction

    // Stimulus

    function automatic void submit(int s, job_t j);
      submit_pending[s] = 1'b1;
      submit_job[s] = j;
    endfunction

    task set_fence(int s, bit value);
      fenced_q[s] = value;
      if (value) model_fence(s);
      else deficit[s] = 0;
    endtask

    task set_dirty(int s);
      dirty_q[s] = 1'b1;
    endtask

    // The register block adds the quantum, clamped at the slice maximum, which
    // its write clamp keeps at 4,096 at most
    function automatic page_cfg_t with_quantum(page_cfg_t page);
      longint product = longint'(page.weight) * glb_next.quantum_unit;
      longint ceiling = SliceMaxCycles - OverrunMax - longint'(glb_next.port_stall);
      longint slice_max = page.slice_max > ceiling ? ceiling : page.slice_max;
      page.quantum_clamped = product > slice_max;
      page.quantum = page.quantum_clamped ? SliceWidth'(slice_max) : SliceWidth'(product);
      return page;
    endfunction

    task drive();
      if (glb_cfg !== glb_next) config_changed = cycle;
      glb_cfg = glb_next;
      for (int s = 0; s < NumSubch; s++) begin
        if (page_cfg[s] !== with_quantum(page_next[s])) config_changed = cycle;
        page_cfg[s] = with_quantum(page_next[s]);
        job_submit[s] = submit_pending[s];
        job_in[s] = submit_pending[s] ? submit_job[s] : job_t'($urandom);
        fenced[s] = fenced_q[s];
        dirty[s] = dirty_q[s];
        mstr_ready[s] = ready_q[s];
        overdue[s] = lift_check && s == lift_subch;
        mstr_busy[s] = req[s] || ack[s];
        mstr_req[s] = req[s];
      end
      slice_done = done_pending;
      slice_result = done_pending ? result_pending : slice_result_t'($urandom);
      chain_done = chain_done_pending;
      chain_start = chain_start_pending;
    endtask

    // One cycle: drive, sample, check, then plan the next cycle's inputs
    task step();
      @(negedge clk);
      cycle++;
      drive();
      for (int s = 0; s < NumSubch; s++) submit_pending[s] = 1'b0;
      done_pending = 1'b0;
      chain_done_pending = 1'b0;
      chain_start_pending = 1'b0;
      #1;
      check_cycle();
      plan_next();
      if (cycle > cycle_limit) begin
        fail(cycle, "cycle watchdog expired");
        finish_test();
      end
    endtask

    task run(longint cycles);
      for (longint i = 0; i < cycles; i++) step();
    endtask

    // Checks of one cycle

    task check_cycle();
      int ones = 0;

      // Submits, fences and results of this cycle go into the model first. A
      // job start inside a slice takes its queue's head before a submit lands.
      if (chain_done || chain_start) model_chain();
      for (int s = 0; s < NumSubch; s++) if (job_submit[s]) model_submit(s, job_in[s]);
      if (slice_done) model_result(slice_result);

      // Candidate and owner
      for (int s = 0; s < NumSubch; s++) ones += next_candidate[s];
      if (ones > 1) fail(cycle, $sformatf("next_candidate_o %b not one-hot", next_candidate));
      for (int s = 0; s < NumSubch; s++) begin
        if (next_candidate[s] && !candidate_prev[s]) candidate_since[s] = cycle;
        if (!next_candidate[s]) candidate_since[s] = -1;
      end
      candidate_prev = next_candidate;
      if (lift_check) check_lift();
      if (slice_active && mstr_busy[slice_subch] &&
          (!owner_valid || int'(owner) != slice_subch))
        fail(cycle, $sformatf("owner %0d/%0d while subch %0d holds the engine",
                              owner_valid, owner, slice_subch));

      // The slice (request high) is charged to the deficit and the share, the
      // whole handshake (request rise to acknowledge fall) to the budget
      for (int s = 0; s < NumSubch; s++) begin
        if (mstr_req[s]) begin
          // the deficit stops at its floor of -o
          if (deficit[s] > -overrun()) deficit[s]--;
          charged_total[s]++;
        end
        if (mstr_busy[s]) begin
          for (int p = 0; p < NumPhases; p++) begin
            longint w = window_index(p);
            if (window_of[s][p] != w) begin
              window_of[s][p] = w;
              used[s][p] = 0;
            end
            used[s][p]++;
            if (check_occupancy && used[s][p] > page_cfg[s].budget) phase_ok_occupancy(s, p);
          end
        end
        if (record_charge)
          prefix[s].push_back((prefix[s].size() == 0 ? 0 : prefix[s][$]) + mstr_req[s]);
      end

      // Pulsed status
      for (int s = 0; s < NumSubch; s++) begin
        obs_dropped[s] += status[s].submit_dropped;
        obs_flushed[s] += status[s].jobs_flushed;
        obs_done[s] += status[s].job_done;
        if (status[s].periodic_missed) begin
          obs_missed[s]++;
          if (missed_gap_expected[s] != 0 && last_missed[s] >= 0 &&
              cycle - last_missed[s] != missed_gap_expected[s]) begin
            missed_gap_errors++;
            fail(cycle, $sformatf("subch %0d periodic miss %0d cycles after the last, interval %0d",
                                  s, cycle - last_missed[s], missed_gap_expected[s]));
          end
          last_missed[s] = cycle;
        end
        if (status[s].quantum_clamped !== (longint'(page_cfg[s].weight) * glb_cfg.quantum_unit >
                                             slice_max_of(s)) &&
            cycle > reset_release + SettleCycles && cycle > config_changed + SettleCycles)
          fail(cycle, $sformatf("subch %0d quantum_clamped %b, weight %0d unit %0d slice max %0d", s,
                                status[s].quantum_clamped, page_cfg[s].weight,
                                glb_cfg.quantum_unit, slice_max_of(s)));
      end

      // Grant wait against the stated bound
      if (measure_grant_wait)
        for (int s = 0; s < NumSubch; s++) begin
          if (waiting(s) && !(slice_active && slice_subch == s) && elig_from[s] < 0)
            elig_from[s] = cycle;
          if (!waiting(s)) elig_from[s] = -1;
        end

      if (slice_start) check_grant();
    endtask

    function automatic void phase_ok_occupancy(int s, int p);
      if (phase_ok[p])
        $display("cycle %0d: subch %0d occupancy %0d over budget %0d at phase %0d", cycle, s,
                 used[s][p], page_cfg[s].budget, p - BudgetPhaseSpan);
      phase_ok[p] = 1'b0;
      if (used[s][p] - page_cfg[s].budget > occupancy_worst[p])
        occupancy_worst[p] = used[s][p] - page_cfg[s].budget;
    endfunction

    function automatic void model_result(slice_result_t result);
      int s = result.subch;
      if (!slice_active || s != slice_subch)
        fail(cycle, $sformatf("slice result for subch %0d with no slice of it", s));
      if (trace)
        $display("cycle %0d result %0d done %b failed %b cleanup %b", cycle, s, result.job_done,
                 result.job_failed, result.cleanup_done);
      if (result.cleanup_done) dirty_q[s] = 1'b0;
      if (result.job_done) exp_done[s]++;
      if (slot_ended[s]) begin
        slot_ended[s] = 1'b0;
        slot_valid[s] = 1'b0;
        wait_from[s] = -1;
        start_next_job(s);
      end else if (result.job_done || result.job_failed) begin
        slot_valid[s] = 1'b0;
        wait_from[s] = -1;
        start_next_job(s);
        if (keep_work) begin
          job_t j = random_job(refill_class);
          submit(s, j);
        end
      end
    endfunction

    // A grant against the model
    task check_grant();
      int j = slice_grant.subch;
      int candidate;
      int steps = 0;
      int s = rr_last;
      longint expected;
      bit match = 1'b0;
      bit by_budget = 1'b0;
      bit [NumPhases-1:0] matching = '0;

      if (j >= NumSubch) begin
        fail(cycle, $sformatf("grant to subch %0d beyond the build", j));
        return;
      end
      grants[j]++;

      // One owner at a time
      if (slice_active)
        fail(cycle, $sformatf("grant to subch %0d while subch %0d still owns the engine", j,
                              slice_subch));

      // Eligibility
      if (!enabled(j))
        fail(cycle, $sformatf("grant to subch %0d not enabled or fenced or weight 0", j));
      if (!has_work(j)) fail(cycle, $sformatf("grant to subch %0d with no job and no cleanup", j));
      if (!mstr_ready[j] && !ready_at_prev(j))
        fail(cycle, $sformatf("grant to subch %0d while coc_dfi cannot raise its request", j));
      if (!budget_ok_any(j))
        fail(cycle, $sformatf("grant to subch %0d with budget left %0d below %0d", j,
                              budget_left(j, BudgetPhaseSpan),
                              longint'(page_cfg[j].mstr_ack_timeout) + margin(j)));
      if (slice_grant.cleanup !== dirty_q[j])
        fail(cycle, $sformatf("grant to subch %0d cleanup %b with dirty %b", j,
                              slice_grant.cleanup, dirty_q[j]));
      if (slice_grant.cleanup) cleanup_grants++;

      // Job carried by the grant
      if (slot_valid[j]) begin
        if (!slice_grant.cleanup && slice_grant.job !== slot_job[j])
          fail(cycle, $sformatf("grant to subch %0d carries job %h, model %h", j, slice_grant.job,
                                slot_job[j]));
        if (slice_grant.cleanup) begin
          if (slice_grant.new_job && (slot_started[j] || slice_grant.job !== slot_job[j]))
            fail(cycle, $sformatf("cleanup grant to subch %0d new_job without the job's first grant",
                                  j));
          if (slice_grant.new_job) slot_started[j] = 1'b1;
        end else begin
          if (slice_grant.new_job !== !slot_started[j])
            fail(cycle, $sformatf("grant to subch %0d new_job %b, model %b", j,
                                  slice_grant.new_job, !slot_started[j]));
          slot_started[j] = 1'b1;
        end
      end

      // The candidate is the first subchannel after the last turn that waits
      // apart from readiness. One that could not raise its request keeps its
      // turn, and ready subchannels after the last stand-in are granted in
      // its place, without crediting passes. The grant seen here was decided
      // the cycle before on readiness registered one more cycle earlier.
      candidate = -1;
      for (int k = 1; k <= NumSubch; k++) begin
        int c = (rr_last + k) % NumSubch;
        if (waiting_apart_ready(c) && deficit_ok(c)) begin
          candidate = c;
          break;
        end
      end
      if (candidate >= 0 && candidate != j && !(ready_prev[candidate] && ready_prev2[candidate]))
      begin
        int expected_stand_in = -1;
        // With no ready subchannel that has deficit, every ready one short of
        // deficit is credited, as a round that found no work would do
        for (int rounds = 0; rounds < 256; rounds++) begin
          bit any = 1'b0;
          for (int c = 0; c < NumSubch; c++)
            if (waiting_apart_ready(c) && ready_at_prev(c) && deficit_ok(c)) any = 1'b1;
          if (any) break;
          for (int c = 0; c < NumSubch; c++)
            if (waiting_apart_ready(c) && ready_at_prev(c)) begin
              credit(c);
              order_passes++;
            end
        end
        for (int k = 1; k <= NumSubch; k++) begin
          int c = (stand_in_last + k) % NumSubch;
          if (waiting_apart_ready(c) && ready_at_prev(c) && deficit_ok(c)) begin
            expected_stand_in = c;
            break;
          end
        end
        if (order_check && expected_stand_in != j)
          fail(cycle, $sformatf("stand-in grant to subch %0d for candidate %0d, model %0d", j,
                                candidate, expected_stand_in));
        stand_in_grants++;
        if (last_fall_cycle >= 0 && last_fall_subch != j) begin
          longint gap = cycle - last_fall_cycle;
          stand_in_hist[gap == HandoffGap + 1 ? 0 : (gap <= 8 ? 1 : 2)]++;
          if (gap <= HandoffGap)
            fail(cycle, $sformatf("stand-in grant to subch %0d %0d cycles after busy fell", j, gap));
        end
        stand_in_last = j;
        credit(j);
      end else begin
        // Round-robin scan from the last turn, crediting passes
        forever begin
          s = (s + 1) % NumSubch;
          steps++;
          if (steps > 256 * NumSubch) break;
          if (s != j && !waiting(s)) continue;
          if (!deficit_ok(s)) begin
            credit(s);
            order_passes++;
            continue;
          end
          if (s == j) break;
          if (order_check)
            fail(cycle, $sformatf("grant to subch %0d passes over eligible subch %0d after %0d", j, s,
                                  rr_last));
        end
        rr_last = j;
        stand_in_last = j;
        credit(j);

        // The victim's update window is acknowledged with the turn before its
        // own, before it is announced. Once announced, coc_dfi holds off its
        // requests, so a stand-in grant opens no window.
        if (turn_victim >= 0 && (j + 1) % NumSubch == turn_victim) begin
          ready_q[turn_victim] = 1'b0;
          ready_at[turn_victim] = cycle + 1 + turn_hold;
        end
      end

      // Limit against every budget phase still in the running
      for (int slack = 0; slack <= int'(clear_slack[j]) && matching == '0; slack++) begin
        for (int p = 0; p < NumPhases; p++) begin
          longint budget_term = budget_left(j, p) - reserve(j);
          expected = slice_max_of(j);
          if (deficit[j] + slack < expected) expected = deficit[j] + slack;
          if (budget_term < expected) expected = budget_term;
          if (phase_ok[p] && slice_grant.limit == SliceWidth'(expected) && expected > 0)
            matching[p] = 1'b1;
        end
        if (matching != '0) deficit[j] += slack;
      end
      // A clear that may have come one cycle early stays open until a limit
      // set by the deficit settles it
      if (slice_grant.limit < slice_max_of(j) &&
          slice_grant.limit < budget_left(j, BudgetPhaseSpan) - reserve(j))
        clear_slack[j] = 1'b0;
      // A register write that lands within a few cycles of the grant reaches
      // the RTL's registered quantum and cap later than the model, so the
      // limit is not checked and the model takes the granted deficit.
      if (matching == '0 && cycle - config_changed <= SettleCycles) begin
        longint budget_term = budget_left(j, BudgetPhaseSpan) - reserve(j);
        if (slice_grant.limit < slice_max_of(j) && slice_grant.limit < budget_term)
          deficit[j] = slice_grant.limit;
        matching = '1;
        config_races++;
      end
      if (matching == '0) begin
        longint budget_term = budget_left(j, BudgetPhaseSpan) - reserve(j);
        fail(cycle, $sformatf(
             "grant to subch %0d limit %0d, model min(slice max %0d, deficit %0d, budget %0d)", j,
             slice_grant.limit, slice_max_of(j), deficit[j], budget_term));
      end else begin
        for (int p = 0; p < NumPhases; p++) if (!matching[p]) phase_ok[p] = 1'b0;
      end
      limit_checks++;
      begin
        longint budget_term = budget_left(j, BudgetPhaseSpan) - reserve(j);
        if (budget_term < slice_max_of(j) && budget_term <= deficit[j]) limit_by_budget++;
        else if (deficit[j] < slice_max_of(j)) limit_by_deficit++;
        else limit_by_max++;
      end
      if (slice_grant.limit > SliceMaxCycles || slice_grant.limit == 0)
        fail(cycle, $sformatf("grant to subch %0d limit %0d", j, slice_grant.limit));

      // Waits
      if (wait_from[j] >= 0 && !slice_grant.cleanup) begin
        longint waited = cycle - wait_from[j];
        if (waited > wait_worst) begin
          wait_worst = waited;
          wait_worst_subch = j;
        end
        if (waited > WaitBound)
          fail(cycle, $sformatf("subch %0d active job waited %0d cycles for a slice", j, waited));
      end
      wait_from[j] = -1;
      if (measure_grant_wait && elig_from[j] >= 0) begin
        longint waited = cycle - elig_from[j];
        if (waited > grant_wait_worst) grant_wait_worst = waited;
        if (waited > grant_bound)
          fail(cycle, $sformatf("subch %0d with budget left granted after %0d cycles, bound %0d",
                                j, waited, grant_bound));
      end
      elig_from[j] = -1;

      // Handoff timing after a different owner
      if (last_fall_cycle >= 0) begin
        longint gap = cycle - last_fall_cycle;
        if (last_fall_subch != j && candidate_since[j] >= 0 && candidate_since[j] < last_fall_cycle) begin
          handoffs++;
          handoff_hist[gap > 3 ? 3 : gap]++;
          if (handoff_check && gap != HandoffGap)
            fail(cycle, $sformatf("handoff to subch %0d %0d cycles after busy fell, expected %0d",
                                  j, gap, HandoffGap));
        end
      end

      if (trace)
        $display("cycle %0d grant %0d limit %0d cleanup %b new_job %b deficit %0d dirty %b slot %b started %b",
                 cycle, j, slice_grant.limit, slice_grant.cleanup, slice_grant.new_job, deficit[j],
                 dirty_q[j], slot_valid[j], slot_started[j]);
      start_slice(j);
    endtask

    bit ready_prev[NumSubch];
    bit ready_prev2[NumSubch];

    function automatic bit ready_at_prev(int s);
      return ready_prev[s];
    endfunction

    // Sequencer stand-in: plan the slice just granted
    task start_slice(int s);
      int unsigned limit = slice_grant.limit;
      int unsigned hold = limit;
      int unsigned ack_latency = pick(ack_latency_min, ack_latency_max);
      int unsigned roll = $urandom % 100;

      if (limit == 0) limit = 1;
      if (ack_latency >= limit) ack_latency = limit > 1 ? limit - 1 : 1;
      if (tail_max != 0 && limit > ack_latency + tail_max) hold = limit - pick(0, tail_max - 1);
      if (roll < early_end_percent || early_end_mask[s]) hold = pick(ack_latency + 1, limit);
      else if (roll < early_end_percent + overrun_percent) hold = limit + pick(1, OverrunMax);
      if (hold > SliceMaxCycles - 1 && hold > limit) hold = limit;
      if (hold < ack_latency + 1) hold = ack_latency + 1;
      slice_active = 1'b1;
      slice_subch = s;
      slice_rise = cycle + 1;
      slice_limit = limit;
      slice_ack_rise = slice_rise + ack_latency;
      slice_release = slice_rise + hold - 1;
      slice_release_latency = pick(release_latency_min, release_latency_max);
      slice_ack_fall = -1;
      slice_cleanup = slice_grant.cleanup;
      slice_window = 1'b0;
      if (adversary) plan_adversary(s, limit);
      if (chain_mode) start_chain_slice(s);
    endtask

    // Each page keeps one kind of slice end for a phase of visits and then
    // switches. In even phases the focus page overruns by the whole margin and
    // the others leave the longest tail, in odd phases the reverse, so some
    // window starts with every deficit at one end of its range and finishes
    // with it at the other. Releases are the longest the rule counts in the
    // first two phases, then long and short in turn per visit and page.
    task plan_adversary(int s, int unsigned limit);
      int unsigned phase = adversary_visits[s] / adversary_phase;
      bit focus = s == adversary_focus;
      bit overrun_end = (phase % 2 == 0) == focus;
      int unsigned tail = int'(glb_cfg.slice_min) + 15;
      int unsigned ack_latency = overrun_end ? page_cfg[s].mstr_ack_timeout - 1 : 2;
      int unsigned hold;
      bit long_release = phase < 2 || ((adversary_visits[s] + s) % 2 == 0);
      if (overrun_end) hold = limit + int'(overrun());
      else hold = limit > tail ? limit - tail : 0;
      if (hold < ack_latency + 1) hold = ack_latency + 1;
      slice_ack_rise = slice_rise + ack_latency;
      slice_release = slice_rise + hold - 1;
      slice_release_latency = long_release ? page_cfg[s].release_timeout : 1;
      adversary_visits[s]++;
    endtask

    // Next cycle's inputs from the stand-ins
    task plan_next();
      longint next = cycle + 1;
      for (int s = 0; s < NumSubch; s++) begin
        ready_prev2[s] = ready_prev[s];
        ready_prev[s]  = ready_q[s];
      end

      if (slice_active) begin
        int s = slice_subch;
        if (chain_mode) plan_chain(next);
        if (next == slice_rise) req[s] = 1'b1;
        if (next == slice_ack_rise && req[s]) begin
          ack[s] = 1'b1;
          slice_window = 1'b1;
        end
        if (next == slice_release) begin
          if (trace)
            $display("cycle %0d release %0d window %b rise %0d ack %0d", next, s, slice_window,
                     slice_rise, slice_ack_rise);
          done_pending = 1'b1;
          result_pending = '0;
          result_pending.subch = subch_id_t'(s);
          if (slice_cleanup) result_pending.cleanup_done = 1'b1;
          else if (chain_mode) result_pending.job_done = slice_job_end;
          else if (slot_valid[s] && slice_window) begin
            slices_left[s]--;
            if (slices_left[s] <= 0) begin
              if (fail_job[s]) result_pending.job_failed = 1'b1;
              else result_pending.job_done = 1'b1;
            end
          end
        end
        if (next == slice_release + 1) begin
          req[s] = 1'b0;
          if (ack[s]) slice_ack_fall = next + slice_release_latency - 1;
          else slice_ack_fall = next;
        end
        if (slice_ack_fall >= 0 && next == slice_ack_fall) ack[s] = 1'b0;
        if (slice_ack_fall >= 0 && next >= slice_ack_fall && !req[s] && !ack[s]) begin
          slice_active = 1'b0;
          busy_fall[s] = next;
          if ((slice_rise - reset_release) / glb_cfg.budget_window !=
              (next - 1 - reset_release) / glb_cfg.budget_window)
            straddles++;
          last_fall_cycle = next;
          last_fall_subch = s;
          if (chain_mode) note_deficit(s, 1'b0);
          if (slot_valid[s] && wait_from[s] < 0) wait_from[s] = next;
          if (result_pending.job_failed && result_pending.subch == s) begin
            fence_at[s] = next + 1;
            unfence_at[s] = next + 1 + pick(recover_min, recover_max);
          end
        end
      end

      // Fences and recoveries
      for (int s = 0; s < NumSubch; s++) begin
        if (trace && (fence_at[s] == next || unfence_at[s] == next))
          $display("cycle %0d fence %0d %b", next, s, fence_at[s] == next);
        if (fence_at[s] == next) begin
          fenced_q[s] = 1'b1;
          fence_at[s] = -1;
          model_fence(s);
        end
        if (unfence_at[s] == next) begin
          fenced_q[s] = 1'b0;
          unfence_at[s] = -1;
          deficit[s] = 0;
          if (keep_work) submit(s, random_job(refill_class));
        end
      end

      // An update window held open by delay-port backpressure, candidate or not
      if (held_subch >= 0) begin
        ready_q[held_subch] = !(next < held_until);
        if (next == held_until && wait_from[held_subch] >= 0) wait_from[held_subch] = next;
        if (slice_active && slice_subch != held_subch && slice_rise == next && !ready_q[held_subch] &&
            has_work(held_subch))
          held_grants++;
      end

      // End of the victim's update window
      if (turn_victim >= 0) begin
        if (ready_at[turn_victim] == next) begin
          ready_q[turn_victim] = 1'b1;
          ready_at[turn_victim] = -1;
        end
      end

      // coc_dfi holds off updates of the candidate, so only others lose readiness
      if (toggle_ready)
        for (int s = 0; s < NumSubch; s++) begin
          if (next_candidate[s] || (slice_active && slice_subch == s)) begin
            if (!ready_q[s] && ready_at[s] < 0) ready_at[s] = next + pick(1, 12);
          end else if (ready_q[s] && ($urandom % 2000) == 0) begin
            ready_q[s] = 1'b0;
            ready_at[s] = next + pick(20, 600);
          end
          if (ready_at[s] == next) begin
            ready_q[s] = 1'b1;
            ready_at[s] = -1;
          end
          if (!ready_q[s]) ready_blocked++;
        end

      // Cleanups owed by idle subchannels
      if (random_dirty)
        for (int s = 0; s < NumSubch; s++)
          if (!dirty_q[s] && !fenced_q[s] && !(slice_active && slice_subch == s) &&
              !slot_valid[s] && ($urandom % 3000) == 0)
            dirty_q[s] = 1'b1;

      // Deficit cleared with no job and no cleanup
      for (int s = 0; s < NumSubch; s++)
        if (!has_work(s)) begin
          if (req[s] || ack[s]) clear_slack[s] = 1'b1;
          deficit[s] = 0;
        end
    endtask

    // Configuration

    task default_config();
      glb_next = '0;
      glb_next.engine_enable = 1'b1;
      glb_next.quantum_unit = 140;
      glb_next.budget_window = 65_536;
      glb_next.slice_min = 294;
      glb_next.release_allowance = 64;
      for (int s = 0; s < NumSubch; s++) begin
        page_next[s] = page_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                    $urandom, $urandom, $urandom});
        page_next[s].enable = 1'b1;
        page_next[s].weight = 4;
        page_next[s].budget = 65_536;
        page_next[s].slice_max = 4096;
        page_next[s].mstr_ack_timeout = 200;
        page_next[s].release_timeout = 32;
        page_next[s].upd_ack_timeout = 200;
        page_next[s].upd_backoff = 32;
        page_next[s].response_window = 8;
        page_next[s].recover_time = 64;
        page_next[s].periodic_interval = 0;
      end
    endtask

    task reset_dut(int unsigned cycles);
      rst_n = 1'b0;
      for (int i = 0; i < int'(cycles); i++) begin
        @(negedge clk);
        drive();
      end
      rst_n = 1'b1;
      cycle += cycles;
      reset_release = cycle + 1;
    endtask

    // Status checks once quiet

    task check_levels(int s, string where);
      for (int c = 0; c < NumClasses; c++)
        if (status[s].queue_level[c] != queue_q[s][c].size())
          fail(cycle, $sformatf("%s: subch %0d class %0d queue level %0d, model %0d", where, s, c,
                                status[s].queue_level[c], queue_q[s][c].size()));
    endtask

    task check_counts(string where);
      for (int s = 0; s < NumSubch; s++) begin
        if (obs_dropped[s] != exp_dropped[s])
          fail(cycle, $sformatf("%s: subch %0d submit_dropped pulses %0d, model %0d", where, s,
                                obs_dropped[s], exp_dropped[s]));
        if (obs_flushed[s] != exp_flushed[s])
          fail(cycle, $sformatf("%s: subch %0d jobs flushed %0d, model %0d", where, s,
                                obs_flushed[s], exp_flushed[s]));
        if (obs_done[s] != exp_done[s])
          fail(cycle, $sformatf("%s: subch %0d job_done pulses %0d, model %0d", where, s,
                                obs_done[s], exp_done[s]));
      end
    endtask

    // Fairness over every sliding window

    task check_shares(int unsigned weights[NumSubch], bit enforce);
      real worst = 0.0;
      real worst_relative = 0.0;
      real relative[NumSubch];
      longint relative_end[NumSubch];
      int worst_subch = -1;
      longint worst_end = -1;
      int unsigned weight_sum = 0;
      int unsigned length = prefix[0].size();
      for (int s = 0; s < NumSubch; s++) begin
        weight_sum += weights[s];
        relative[s] = 0.0;
        relative_end[s] = -1;
      end
      if (length <= FairWindow) begin
        fail(cycle, $sformatf("run of %0d cycles shorter than one fairness window", length));
        return;
      end
      for (int unsigned t = FairWindow; t < length; t++) begin
        longint total = 0;
        longint used_cycles[NumSubch];
        for (int s = 0; s < NumSubch; s++) begin
          used_cycles[s] = prefix[s][t] - prefix[s][t-FairWindow];
          total += used_cycles[s];
        end
        for (int s = 0; s < NumSubch; s++) begin
          real share = total == 0 ? 0.0 : real'(used_cycles[s]) / real'(total);
          real target = real'(weights[s]) / real'(weight_sum);
          real deviation = share > target ? share - target : target - share;
          if (deviation > worst) worst = deviation;
          if (deviation / target > relative[s]) begin
            relative[s] = deviation / target;
            relative_end[s] = t;
          end
          if (deviation / target > worst_relative) begin
            worst_relative = deviation / target;
            worst_subch = s;
            worst_end = t;
          end
        end
      end
      $display("fairness: worst error relative to the share %0.4f (subch %0d, window ending %0d), tolerance %0.2f",
               worst_relative, worst_subch, worst_end, FairTolerance);
      $display("fairness: worst error as a fraction of the window %0.4f", worst);
      for (int s = 0; s < NumSubch; s++)
        $display("  subch %0d weight %0d charged %0d grants %0d worst relative error %0.4f (window ending %0d)",
                 s, weights[s], charged_total[s], grants[s], relative[s], relative_end[s]);
      if (enforce && worst_relative > FairTolerance)
        fail(cycle, $sformatf("share of subch %0d off its weight's share by %0.4f of that share",
                              worst_subch, worst_relative));
    endtask

    // Fairness rule of the design specification, written from its text. The
    // deviation term of page s, (Q - q_s) * (q_s + e_s) + q_s * (E - e_s), over
    // Q bounds |C_s - rho_s * C| in cycles, and the floor over R bounds C.
    function automatic longint fair_deviation(int unsigned weights[NumSubch], int s);
      longint quanta = 0;
      longint swings = 0;
      longint q = longint'(weights[s]) * glb_next.quantum_unit;
      longint e = longint'(glb_next.slice_min) + SwingMargin + glb_next.port_stall;
      for (int j = 0; j < NumSubch; j++) begin
        quanta += longint'(weights[j]) * glb_next.quantum_unit;
        swings += e;
      end
      return (quanta - q) * (q + e) + q * (swings - e);
    endfunction

    function automatic bit fairness_rule(int unsigned weights[NumSubch], output real bound);
      longint quanta = 0;
      longint swings = 0;
      longint uncharged = 0;
      longint floor_cycles;
      longint e = longint'(glb_next.slice_min) + SwingMargin + glb_next.port_stall;
      longint ceiling = SliceMaxCycles - OverrunMax - longint'(glb_next.port_stall);
      bit ok = 1'b1;
      bound = 0.0;
      for (int s = 0; s < NumSubch; s++) begin
        longint q = longint'(weights[s]) * glb_next.quantum_unit;
        longint slice_max = page_next[s].slice_max > ceiling ? ceiling : page_next[s].slice_max;
        if (q + e > slice_max) ok = 1'b0;
        if (q < longint'(page_next[s].mstr_ack_timeout) + glb_next.slice_min + OverrunMax +
                glb_next.port_stall)
          ok = 1'b0;
        quanta += q;
        swings += e;
        uncharged += longint'(page_next[s].release_timeout) + page_next[s].response_window +
            HandoffAllowance;
      end
      floor_cycles = quanta * (FairWindow - 2 * uncharged) - swings * uncharged;
      if (floor_cycles <= 0) return 1'b0;
      for (int s = 0; s < NumSubch; s++) begin
        longint q = longint'(weights[s]) * glb_next.quantum_unit;
        longint deviation = fair_deviation(weights, s);
        real relative = real'(deviation) * real'(quanta + uncharged) /
                        (real'(q) * real'(floor_cycles));
        if (relative > bound) bound = relative;
        if (20 * (quanta + uncharged) * deviation > q * floor_cycles) ok = 1'b0;
      end
      return ok;
    endfunction

    // Close term of the lift: floor(8*(S + 2)/7) + 4 with S from the batch
    // stop, plus the response window and the release timeout of the page
    function automatic longint lift_close(int s);
      longint span = 2 * (longint'(NumNibbles) * (NumRanks - 1) + 1) + NumRanks + 7 +
                     longint'(glb_cfg.port_stall);
      return (8 * span) / 7 + 4 + longint'(page_cfg[s].response_window) +
             longint'(page_cfg[s].release_timeout);
    endfunction

    // Early in another owner's slice the hold must be lifted. Elsewhere it may
    // be lifted only while no other page has work, which the model sees a few
    // cycles ahead of the scheduler's registered eligibility.
    longint others_idle_at = -1000;

    task check_lift();
      int s = lift_subch;
      bit early;
      bit others = 1'b0;
      for (int t = 0; t < NumSubch; t++) if (t != s && has_work(t) && !fenced_q[t]) others = 1'b1;
      if (!others) others_idle_at = cycle;
      if (!next_candidate[s]) begin
        if (!upd_hold[s]) return;
        fail(cycle, $sformatf("update hold of subch %0d while it is not the candidate", s));
        return;
      end
      early = slice_active && slice_subch != s && mstr_req[slice_subch] &&
              (cycle - slice_rise) + lift_close(s) < longint'(slice_limit);
      lift_cycles++;
      if (!upd_hold[s]) lift_low++;
      if ((early && upd_hold[s]) || (!early && !upd_hold[s] && cycle - others_idle_at > 4))
        fail(cycle, $sformatf("subch %0d candidate, hold %0b, request of subch %0d %0b, %0d cycles into a limit of %0d, close term %0d",
                              s, upd_hold[s], slice_subch, mstr_req[slice_subch],
                              cycle - slice_rise, slice_limit, lift_close(s)));
    endtask

    // A page alone with work and tracking enabled is granted again only once
    // the engine has been free for as long as its last request was high.
    // Without tracking it is granted again at once.
    task rest_phase(bit tracking, output int slices, output int rests);
      longint high = 0;
      longint last_high = -1;
      longint free_from = -1;
      bit was_busy = 1'b0;
      slices = 0;
      rests = 0;
      for (int s = 0; s < NumSubch; s++) begin
        page_next[s].track_enable = tracking;
        page_next[s].enable = (s == 0);
      end
      run(12_000);
      repeat (60_000) begin
        step();
        if (mstr_req[0]) high++;
        if (was_busy && !mstr_busy[0]) free_from = cycle;
        was_busy = mstr_busy[0];
        if (slice_start && slice_grant.subch == 0) begin
          if (last_high >= 64 && free_from >= 0) begin
            slices++;
            if (cycle - free_from >= last_high) rests++;
          end
          high = 0;
        end
        if (!mstr_req[0] && high > 0) begin
          last_high = high;
          high = 0;
        end
      end
    endtask

    task test_lone_rest();
      int slices;
      int rests;
      run(4);
      start_all_busy(JOB_FIRMWARE);
      rest_phase(1'b1, slices, rests);
      $display("lone tracking page: %0d slices, %0d after a full rest", slices, rests);
      if (slices < 10) fail(cycle, $sformatf("only %0d slices of the lone page", slices));
      if (rests != slices) fail(cycle, $sformatf("%0d grants before a full rest", slices - rests));
      rest_phase(1'b0, slices, rests);
      $display("lone page without tracking: %0d slices, %0d after a full rest", slices, rests);
      if (slices < 10) fail(cycle, $sformatf("only %0d slices of the lone page", slices));
      if (rests != 0) fail(cycle, $sformatf("a page without tracking rested %0d times", rests));
      report_common();
    endtask

    // An overdue candidate's update hold is lifted only early in another
    // owner's slice, and held everywhere else
    task test_overdue_lift();
      run(4);
      start_all_busy(JOB_FIRMWARE);
      run(2_000);
      lift_subch = NumSubch - 1;
      lift_check = 1'b1;
      run(100_000);
      lift_check = 1'b0;
      $display("overdue subch %0d announced for %0d cycles, hold lifted in %0d", lift_subch,
               lift_cycles, lift_low);
      if (lift_low == 0) fail(cycle, "the hold was never lifted");
      report_common();
    endtask

    task report_common();
      $display("limits checked %0d (deficit-bound %0d, budget-bound %0d, slice-max-bound %0d), %0d not checked for a register write at the grant",
               limit_checks, limit_by_deficit, limit_by_budget, limit_by_max, config_races);
      $display("largest active-job wait %0d cycles (subch %0d), bound %0d", wait_worst,
               wait_worst_subch, WaitBound);
      $display("handoffs to a waiting candidate %0d, gap 0/1/2/3+: %0d %0d %0d %0d", handoffs,
               handoff_hist[0], handoff_hist[1], handoff_hist[2], handoff_hist[3]);
      $display("passes credited %0d, cleanup grants %0d, slices across a budget window %0d",
               order_passes, cleanup_grants, straddles);
      if (limit_checks == 0) fail(cycle, "no grant seen");
    endtask

    task check_phases(string where);
      bit any = 1'b0;
      for (int p = 0; p < NumPhases; p++)
        if (phase_ok[p]) begin
          any = 1'b1;
          $display("%s: budget phase %0d explains every limit and window", where,
                   p - BudgetPhaseSpan);
        end
      if (!any) fail(cycle, $sformatf("%s: no budget-window phase keeps occupancy and limits", where));
    endtask

    // Jobs that end inside a slice

    localparam longint ChainStartCost = 78;
    localparam longint ScanCycles = 60;
    localparam longint EndCycles = 4;

    // The job the scheduler would start next, and whether the slice may take
    // it: a job queued, page and engine enabled, not fenced
    function automatic int head_class(int s);
      for (int c = 0; c < NumClasses; c++) if (queue_q[s][c].size() != 0) return c;
      return -1;
    endfunction

    function automatic bit model_next_valid(int s);
      return head_class(s) >= 0 && !fenced_q[s] && glb_cfg.engine_enable && page_cfg[s].enable;
    endfunction

    task start_chain_slice(int s);
      slice_hold = slice_release;
      slice_job_end = 1'b0;
      trial_end = -1;
      if (!slice_grant.cleanup && slot_valid[s] && job_left[s] <= 0)
        job_left[s] = pick(job_min[s], job_max[s]);
      note_deficit(s, 1'b1);
    endtask

    // Work advances in window cycles until the planned slice end. A job end
    // tries the next job, and the slice then ends at the failed test or runs
    // on to its planned end, at least through the new job's first piece.
    task plan_chain(longint next);
      int s = slice_subch;
      longint left = longint'(slice_limit) - (next - slice_rise);
      longint last = slice_rise + slice_limit - 1;
      // Work held past the limit by an overrun ends in the cycle it ends
      if (last < next) last = next;
      if (slice_cleanup || !slot_valid[s] || !slice_window || next <= slice_ack_rise ||
          next >= slice_release)
        return;

      if (trial_end >= 0) begin
        if (next == trial_end) begin
          trial_end = -1;
          if (left >= trial_piece) begin
            chain_start_pending = 1'b1;
            job_left[s] = pick(job_min[s], job_max[s]);
            slice_release = slice_hold;
            if (slice_release < next + trial_piece)
              slice_release = next + trial_piece < last ? next + trial_piece : last;
          end else begin
            chain_misfits[s]++;
            slice_release = next + EndCycles < last ? next + EndCycles : last;
          end
        end
        return;
      end

      if (job_left[s] <= 0) return;
      job_left[s]--;
      if (job_left[s] != 0) return;

      // The job ends in cycle next. The scheduler's view is checked in this
      // cycle, one before the decision, which nothing but a submit can change.
      job_ends[s]++;
      if (head_class(s) < 0) ends_unqueued++;
      else if (!page_cfg[s].enable) ends_disabled++;
      if (next_valid !== model_next_valid(s))
        fail(cycle, $sformatf("subch %0d next_valid_o %b at a job end, model %b", s, next_valid,
                              model_next_valid(s)));
      if (model_next_valid(s) && next_job !== queue_q[s][head_class(s)][0])
        fail(cycle, $sformatf("subch %0d next_job_o %h, model head %h", s, next_job,
                              queue_q[s][head_class(s)][0]));
      if (model_next_valid(s) && next_valid && left >= ChainStartCost) begin
        chain_done_pending = 1'b1;
        trial_end = next + ScanCycles;
        trial_piece = pick(piece_min, piece_max);
        slice_release = trial_end + 1;
      end else begin
        slice_job_end = 1'b1;
        slice_release = next + EndCycles < last ? next + EndCycles : last;
      end
    endtask

    // Model side of the two pulses: a job end reported inside the slice, and
    // the tried job leaving its queue
    task model_chain();
      int s = int'(owner);
      if (trace)
        $display("cycle %0d job end %b start %b subch %0d job_left %0d", cycle, chain_done,
                 chain_start, s, job_left[s]);
      if (!slice_active || s != slice_subch || !owner_valid)
        fail(cycle, "job pulse with no slice in progress");
      if (chain_done) begin
        if (!slot_valid[s] || slot_ended[s])
          fail(cycle, $sformatf("subch %0d job end with no job in hand", s));
        exp_done[s]++;
        slot_ended[s] = 1'b1;
        chain_class[s] = head_class(s);
        if (chain_class[s] >= 0) chain_job[s] = queue_q[s][chain_class[s]][0];
        if (keep_work) submit(s, random_job(refill_class));
      end
      if (chain_start) begin
        if (!slot_ended[s] || chain_class[s] < 0 || queue_q[s][chain_class[s]].size() == 0)
          fail(cycle, $sformatf("subch %0d job start with nothing tried", s));
        else begin
          job_t j = queue_q[s][chain_class[s]].pop_front();
          if (j !== chain_job[s])
            fail(cycle, $sformatf("subch %0d started %h, tried %h", s, j, chain_job[s]));
          slot_job[s] = j;
          slot_started[s] = 1'b1;
          slot_ended[s] = 1'b0;
          wait_from[s] = -1;
          chains[s]++;
        end
      end
    endtask

    task note_deficit(int s, bit at_grant);
      if (at_grant) begin
        if (deficit[s] < credited_low[s]) credited_low[s] = deficit[s];
        if (deficit[s] > credited_high[s]) credited_high[s] = deficit[s];
      end else begin
        if (deficit[s] < left_low[s]) left_low[s] = deficit[s];
        if (deficit[s] > left_high[s]) left_high[s] = deficit[s];
      end
    endtask

    task report_chain();
      for (int s = 0; s < NumSubch; s++)
        $display("  subch %0d jobs of %0d to %0d cycles: job ends %0d, started inside a slice %0d, prologue misfits %0d, deficit at grants %0d to %0d, left at slice ends %0d to %0d",
                 s, job_min[s], job_max[s], job_ends[s], chains[s], chain_misfits[s],
                 credited_low[s], credited_high[s], left_low[s], left_high[s]);
    endtask

    // Jobs shorter than a slice on the even pages and jobs of many slices on
    // the odd ones. Every page keeps a job queued, so each requests without a
    // break, and each share must stay within 5% of its weight's share over
    // every window.
    task test_short(bit weighted, longint cycles);
      int unsigned weights[NumSubch];
      real bound;
      int unsigned started = 0;
      chain_mode = 1'b1;
      order_check = 1'b1;
      handoff_check = 1'b1;
      early_end_percent = 0;
      overrun_percent = 5;
      fail_percent = 0;
      for (int s = 0; s < NumSubch; s++) begin
        weights[s] = 4;
        if (s % 2 == 0) begin
          job_min[s] = 120;
          job_max[s] = 300;
        end else begin
          job_min[s] = 3000;
          job_max[s] = 20_000;
        end
        credited_low[s] = 1 << 30;
        credited_high[s] = -(1 << 30);
        left_low[s] = 1 << 30;
        left_high[s] = -(1 << 30);
      end
      if (weighted) begin
        for (int s = 0; s < NumSubch; s++) weights[s] = (s == 0) ? 19 : 10;
        glb_next.quantum_unit = 56;
        if (NumSubch == 2) begin
          weights[0] = 67;
          weights[1] = 10;
        end
      end
      for (int s = 0; s < NumSubch; s++) page_next[s].weight = 8'(weights[s]);
      ack_latency_max = 40;
      release_latency_max = 30;
      tail_max = glb_next.slice_min + 16;
      piece_max = glb_next.slice_min - int'(ChainStartCost);
      if (!fairness_rule(weights, bound))
        fail(cycle, "test settings outside the fairness rule of the specification");
      $display("fairness rule bound at these settings %0.4f of each share", bound);
      run(4);

      start_all_busy(JOB_FIRMWARE);
      run(20_000);
      record_charge = 1'b1;
      run(cycles);
      check_shares(weights, 1'b1);
      for (int s = 0; s < NumSubch; s++) started += chains[s];
      if (started == 0) fail(cycle, "no job started inside a slice");
      report_chain();
      check_waits();

      // A page disabled in its slice takes no next job, though one is queued
      wait_grant(0, 100_000);
      page_next[0].enable = 1'b0;
      run(8_000);
      page_next[0].enable = 1'b1;
      if (ends_disabled == 0) fail(cycle, "no job ended on a disabled page with a job queued");

      // Nothing more is queued, so the last job of every page ends its slice
      keep_work = 1'b0;
      for (int s = 0; s < NumSubch; s++) wait_idle(s, 600_000);
      run(SettleCycles + 1);
      for (int s = 0; s < NumSubch; s++) check_levels(s, "drained");
      check_counts("drained");
      if (ends_unqueued == 0) fail(cycle, "no job ended with nothing queued");
      $display("job ends with nothing queued %0d, on a disabled page %0d", ends_unqueued,
               ends_disabled);
      report_common();
    endtask

    // Tests

    task test_queues();
      int a = 0;
      int b = NumSubch > 1 ? 1 : 0;
      job_t first;
      job_t order[$];
      int expected_missed;
      int unsigned interval = 3000;

      // One long job on subchannel a, then two of each class behind it
      slices_per_job_max = 1000;
      first = random_job(JOB_PERIODIC);
      submit(a, first);
      run(2);
      slices_left[a] = 1_000_000;
      wait_grant(a, 20_000);
      for (int c = NumClasses - 1; c >= 0; c--)
        for (int k = 0; k < 2; k++) begin
          job_t j = random_job(job_class_e'(c));
          submit(a, j);
          run(1);
        end
      run(1);
      submit(a, random_job(JOB_INITIAL));
      run(1);
      submit(a, random_job(JOB_PERIODIC));
      run(SettleCycles + 1);
      check_levels(a, "full queues");
      check_counts("full queues");
      if (!status[a].job_active) fail(cycle, "job_active low with a started job");

      // Drain in class order, each job one slice long
      for (int c = 0; c < NumClasses; c++)
        for (int k = 0; k < queue_q[a][c].size(); k++) order.push_back(queue_q[a][c][k]);
      slices_left[a] = 1;
      for (int i = 0; i < order.size(); i++) begin
        wait_new_job(a, 60_000);
        if (slice_grant.job !== order[i])
          fail(cycle, $sformatf("job %0d started %h, class order expects %h", i, slice_grant.job,
                                order[i]));
        slices_left[a] = 1;
      end
      wait_idle(a, 60_000);
      run(SettleCycles);
      check_levels(a, "drained");
      check_counts("drained");
      if (status[a].job_active) fail(cycle, "job_active high with no job");

      // Periodic timer with a long job in front: two queued, then a miss per interval
      submit(a, random_job(JOB_FIRMWARE));
      run(2);
      slices_left[a] = 1_000_000;
      page_next[a].periodic_job = random_job(JOB_PERIODIC);
      page_next[a].periodic_interval = interval;
      missed_gap_expected[a] = interval;
      run(interval * 2 + SettleCycles + 2);
      for (int k = 0; k < 2; k++) queue_q[a][JOB_PERIODIC].push_back(page_next[a].periodic_job);
      check_levels(a, "periodic queue filled");
      obs_missed[a] = 0;
      run(interval * 6);
      expected_missed = 6;
      if (obs_missed[a] < expected_missed - 1 || obs_missed[a] > expected_missed)
        fail(cycle, $sformatf("periodic missed %0d over 6 intervals", obs_missed[a]));
      $display("periodic: %0d misses over 6 intervals of %0d", obs_missed[a], interval);

      // Timer stopped while the page is disabled
      page_next[a].enable = 1'b0;
      run(4);
      obs_missed[a] = 0;
      run(interval * 3);
      if (obs_missed[a] != 0)
        fail(cycle, $sformatf("%0d periodic misses while the page was disabled", obs_missed[a]));
      page_next[a].enable = 1'b1;
      last_missed[a] = -1;
      run(interval + 8);

      // Fence flushes queues and active job, and takes no submits
      wait_not_busy(a, 20_000);
      set_fence(a, 1'b1);
      run(1);
      obs_missed[a] = 0;
      run(SettleCycles + 2);
      check_levels(a, "fenced");
      check_counts("fenced");
      for (int k = 0; k < 3; k++) begin
        submit(a, random_job(job_class_e'(k)));
        run(2);
      end
      run(interval * 2);
      check_levels(a, "fenced after submits");
      check_counts("fenced after submits");
      if (obs_missed[a] != 0)
        fail(cycle, $sformatf("%0d periodic misses while fenced", obs_missed[a]));
      page_next[a].periodic_interval = 0;
      missed_gap_expected[a] = 0;
      set_fence(a, 1'b0);
      run(SettleCycles + 2);

      // Rejoin after the fence, and a second subchannel beside it
      slices_per_job_max = 3;
      submit(a, random_job(JOB_INITIAL));
      if (b != a) submit(b, random_job(JOB_FIRMWARE));
      run(2);
      wait_idle(a, 100_000);
      if (b != a) wait_idle(b, 100_000);
      run(SettleCycles);
      check_levels(a, "after rejoin");
      check_counts("end");
      report_common();
    endtask

    task wait_grant(int s, longint timeout);
      for (longint i = 0; i < timeout; i++) begin
        step();
        if (slice_start && slice_grant.subch == s) return;
      end
      fail(cycle, $sformatf("no grant to subch %0d within %0d cycles", s, timeout));
    endtask

    task wait_new_job(int s, longint timeout);
      for (longint i = 0; i < timeout; i++) begin
        step();
        if (slice_start && slice_grant.subch == s && slice_grant.new_job)
          return;
      end
      fail(cycle, $sformatf("no new job on subch %0d within %0d cycles", s, timeout));
    endtask

    task wait_idle(int s, longint timeout);
      for (longint i = 0; i < timeout; i++) begin
        step();
        if (!has_work(s) && !(slice_active && slice_subch == s)) return;
      end
      fail(cycle, $sformatf("subch %0d still has work after %0d cycles", s, timeout));
    endtask

    task wait_not_busy(int s, longint timeout);
      for (longint i = 0; i < timeout; i++) begin
        step();
        if (!(slice_active && slice_subch == s)) return;
      end
      fail(cycle, $sformatf("subch %0d still owns the engine after %0d cycles", s, timeout));
    endtask

    task start_all_busy(job_class_e job_class);
      keep_work = 1'b1;
      refill_class = job_class;
      for (int s = 0; s < NumSubch; s++) submit(s, random_job(job_class));
      run(1);
      for (int s = 0; s < NumSubch; s++) submit(s, random_job(job_class));
      run(1);
    endtask

    // Both fairness tests keep to the fairness rule: every slice leaves an
    // unused tail below slice_min + 16, acknowledges and releases come within
    // their timeouts, and the last slice of a job may end anywhere. The
    // weighted one runs at the widest spread the rule accepts.
    task test_fair(bit weighted, longint cycles);
      int unsigned weights[NumSubch];
      real bound;
      order_check = 1'b1;
      handoff_check = 1'b1;
      early_end_percent = 0;
      overrun_percent = 5;
      if (weighted) begin
        for (int s = 0; s < NumSubch; s++) weights[s] = (s == 0) ? 19 : 10;
        glb_next.quantum_unit = 56;
        if (NumSubch == 2) begin
          weights[0] = 67;
          weights[1] = 10;
        end
      end else begin
        for (int s = 0; s < NumSubch; s++) weights[s] = 4;
      end
      for (int s = 0; s < NumSubch; s++) page_next[s].weight = 8'(weights[s]);
      ack_latency_max = 40;
      release_latency_max = 30;
      tail_max = glb_next.slice_min + 16;
      if (!fairness_rule(weights, bound))
        fail(cycle, "test settings outside the fairness rule of the specification");
      $display("fairness rule bound at these settings %0.4f of each share", bound);
      run(4);
      start_all_busy(JOB_FIRMWARE);
      record_charge = 1'b1;
      run(cycles);
      check_shares(weights, 1'b1);
      report_common();
    endtask

    // Slice ends that push the share error of one page up, at the register
    // defaults or with one page at the heaviest weight the fairness rule
    // accepts there. Every page always has work, every visit is granted in
    // turn, and the worst error over every sliding window must stay within
    // the rule's own bound, both in cycles and relative to the share.
    task test_fair_adversary(bit weighted);
      int unsigned weights[NumSubch];
      real bound;
      glb_next.quantum_unit = 135;
      glb_next.slice_min = 444;
      glb_next.port_stall = 16;
      for (int s = 0; s < NumSubch; s++) begin
        weights[s] = (weighted && s == 0) ? 9 : 4;
        page_next[s].weight = 8'(weights[s]);
        page_next[s].mstr_ack_timeout = 64;
        page_next[s].release_timeout = 32;
        page_next[s].response_window = 8;
      end
      adversary_focus = NumSubch - 1;
      order_check = 1'b1;
      handoff_check = 1'b1;
      early_end_percent = 0;
      overrun_percent = 0;
      slices_per_job_max = 1_000_000;
      if (!fairness_rule(weights, bound))
        fail(cycle, "test settings outside the fairness rule of the specification");
      $display("fairness rule bound at these settings %0.4f of the share", bound);
      run(4);
      start_all_busy(JOB_FIRMWARE);
      run(20_000);
      adversary = 1'b1;
      record_charge = 1'b1;
      while (adversary_visits[adversary_focus] < 4 * adversary_phase ||
             prefix[0].size() < 2 * FairWindow)
        run(1000);
      run(20_000);
      check_share_bound(weights);
      if (stand_in_grants != 0) fail(cycle, $sformatf("%0d stand-in grants", stand_in_grants));
      report_common();
    endtask

    // Worst share error over every sliding window against the rule's bound
    task check_share_bound(int unsigned weights[NumSubch]);
      longint quanta = 0;
      longint uncharged = 0;
      longint swings = 0;
      longint floor_cycles;
      longint e = longint'(glb_next.slice_min) + SwingMargin + glb_next.port_stall;
      int unsigned length = prefix[0].size();
      real worst_cycles[NumSubch];
      real worst_relative[NumSubch];
      longint worst_end[NumSubch];
      longint fewest = -1;
      for (int s = 0; s < NumSubch; s++) begin
        quanta += longint'(weights[s]) * glb_next.quantum_unit;
        swings += e;
        uncharged += longint'(page_next[s].release_timeout) + page_next[s].response_window +
            HandoffAllowance;
        worst_cycles[s] = 0.0;
        worst_relative[s] = 0.0;
        worst_end[s] = -1;
      end
      floor_cycles = quanta * (FairWindow - 2 * uncharged) - swings * uncharged;
      if (length <= FairWindow) begin
        fail(cycle, $sformatf("run of %0d cycles shorter than one fairness window", length));
        return;
      end
      for (int unsigned t = FairWindow; t < length; t++) begin
        longint total = 0;
        longint used_cycles[NumSubch];
        for (int s = 0; s < NumSubch; s++) begin
          used_cycles[s] = prefix[s][t] - prefix[s][t-FairWindow];
          total += used_cycles[s];
        end
        if (fewest < 0 || total < fewest) fewest = total;
        for (int s = 0; s < NumSubch; s++) begin
          real target = real'(weights[s] * glb_next.quantum_unit) / real'(quanta);
          real deviation = real'(used_cycles[s]) - target * real'(total);
          if (deviation < 0.0) deviation = -deviation;
          if (deviation > worst_cycles[s]) worst_cycles[s] = deviation;
          if (deviation / (target * real'(total)) > worst_relative[s]) begin
            worst_relative[s] = deviation / (target * real'(total));
            worst_end[s] = t;
          end
        end
      end
      $display("fewest charged cycles in a window %0d, rule floor %0.1f", fewest,
               real'(floor_cycles) / real'(quanta + uncharged));
      if (real'(fewest) < real'(floor_cycles) / real'(quanta + uncharged))
        fail(cycle, "charged cycles of a window below the rule's floor");
      for (int s = 0; s < NumSubch; s++) begin
        longint q = longint'(weights[s]) * glb_next.quantum_unit;
        real bound_cycles = real'(fair_deviation(weights, s)) / real'(quanta);
        real bound_relative = real'(fair_deviation(weights, s)) * real'(quanta + uncharged) /
                              (real'(q) * real'(floor_cycles));
        $display("FAIR_ADVERSARY subch %0d weight %0d: worst error %0.1f cycles (bound %0.1f), %0.4f of the share (bound %0.4f), window ending %0d",
                 s, weights[s], worst_cycles[s], bound_cycles, worst_relative[s], bound_relative,
                 worst_end[s]);
        if (worst_cycles[s] > bound_cycles || worst_relative[s] > bound_relative)
          fail(cycle, $sformatf("share error of subch %0d past the fairness rule's bound", s));
      end
    endtask

    // A PHY-update window held open on one subchannel for a long stretch. The
    // others are granted in turn within the grant bound, the held one loses
    // its turns while it cannot raise its request and is granted afterwards.
    // With short_deficit the quantum is tiny and releases are slow, so a
    // subchannel often ends its slice short of deficit and must be credited
    // while the held candidate blocks the round.
    task test_held_update(bit short_deficit);
      int held = NumSubch > 1 ? 1 : 0;
      int unsigned release_timeout = short_deficit ? 500 : 200;
      longint visit = longint'(SliceMaxCycles) + release_timeout + 8 + VisitMargin;
      order_check = 1'b1;
      measure_grant_wait = 1'b1;
      early_end_percent = 20;
      overrun_percent = 0;
      if (short_deficit) begin
        // A quantum below the overrun margin, so slices held past their
        // limit leave deficits that take more than one credit. Such a
        // quantum is outside the no-progress rule, so the grant bound is not
        // promised and only the grants are checked.
        glb_next.quantum_unit = 2;
        overrun_percent = 30;
        measure_grant_wait = 1'b0;
        for (int s = 0; s < NumSubch; s++) page_next[s].release_timeout = TimeoutWidth'(release_timeout);
        release_latency_min = 200;
        release_latency_max = 480;
        order_check = 1'b0;
      end
      grant_bound = longint'(NumSubch - 1) * visit;
      if (grant_bound == 0) grant_bound = visit;
      run(4);
      start_all_busy(JOB_FIRMWARE);
      run(20_000);
      held_subch = held;
      held_until = cycle + 150_000;
      run(150_000);
      if (NumSubch > 1 && held_grants == 0)
        fail(cycle, "no grant passed over the held subchannel");
      $display("grants while subch %0d held its update window: %0d", held, held_grants);
      wait_grant(held, grant_bound + 100);
      run(20_000);
      $display("grant wait with budget left: largest %0d cycles, bound %0d", grant_wait_worst,
               grant_bound);
      report_common();
    endtask

    // Every release takes 150 cycles against a release timeout of 200. The
    // first case is weights 2,1,...,1 at quantum unit 392 and slice_min 128,
    // every slice held up to the overrun margin past its limit. The second is
    // the largest quantum, with slices that stop 10 cycles short. Releases are
    // charged to nobody, so one credit always makes the deficit positive and
    // every subchannel is granted once a round. The fairness rule counts the
    // 200-cycle release timeout and does not accept the first case, but its
    // shares are held to 5% all the same.
    task test_overrun(bit large_quantum);
      int unsigned weights[NumSubch];
      order_check = 1'b1;
      early_end_percent = 0;
      overrun_percent = large_quantum ? 0 : 100;
      slices_per_job_max = 1000;
      release_latency_min = 150;
      release_latency_max = 150;
      for (int s = 0; s < NumSubch; s++) begin
        weights[s] = large_quantum ? 4 : ((s == 0 && NumSubch > 1) ? 2 : 1);
        page_next[s].weight = 8'(weights[s]);
        page_next[s].release_timeout = 200;
      end
      glb_next.quantum_unit = large_quantum ? 1024 : 392;
      if (!large_quantum) glb_next.slice_min = 128;
      if (large_quantum) tail_max = 11;
      run(4);
      start_all_busy(JOB_FIRMWARE);
      record_charge = 1'b1;
      run(large_quantum ? 400_000 : 700_000);
      check_waits();
      check_shares(weights, !large_quantum);
      report_common();
    endtask

    // The victim's update window is acknowledged with the grant of the
    // subchannel before it and stays open 897 cycles, longer than that
    // subchannel's visit. The victim keeps its turn and is granted after one
    // stand-in slice.
    task test_candidate_turn();
      order_check = 1'b1;
      measure_grant_wait = 1'b1;
      early_end_percent = 0;
      overrun_percent = 0;
      grant_bound = longint'(NumSubch - 1) * (SliceMaxCycles + 200 + 8 + VisitMargin);
      if (grant_bound == 0) grant_bound = SliceMaxCycles + 200 + 8 + VisitMargin;
      turn_victim = NumSubch > 1 ? NumSubch - 1 : -1;
      turn_hold = 897;
      run(4);
      start_all_busy(JOB_FIRMWARE);
      run(200_000);
      check_waits();
      $display("stand-in grants %0d, victim grants %0d", stand_in_grants,
               turn_victim >= 0 ? grants[turn_victim] : 0);
      if (NumSubch > 1 && stand_in_grants == 0) fail(cycle, "no stand-in grant seen");
      // A stand-in other than the old owner raises its request one cycle
      // after a direct handoff would, so its grant shows one cycle later. At
      // two subchannels the only stand-in is the old owner, which settles.
      $display("stand-in grants %0d cycles after busy fell: %0d, 3 to 8 cycles: %0d, later: %0d",
               HandoffGap + 1, stand_in_hist[0], stand_in_hist[1], stand_in_hist[2]);
      if (NumSubch > 2 && stand_in_hist[0] == 0)
        fail(cycle, $sformatf("no stand-in granted %0d cycles after busy fell", HandoffGap + 1));
      report_common();
    endtask

    // Active jobs still waiting at the end of a run
    task check_waits();
      for (int s = 0; s < NumSubch; s++)
        if (wait_from[s] >= 0 && cycle - wait_from[s] > WaitBound)
          fail(cycle, $sformatf("subch %0d active job still waiting after %0d cycles", s,
                                cycle - wait_from[s]));
    endtask

    task test_clamp();
      int unsigned weights[NumSubch];
      longint cap_worst = 0;
      order_check = 1'b1;
      glb_next.quantum_unit = 512;
      glb_next.slice_min = 240;
      for (int s = 0; s < NumSubch; s++) begin
        weights[s] = s == 0 ? 10 : 1;
        page_next[s].weight = 8'(weights[s]);
      end
      early_end_percent = 40;
      run(4);
      start_all_busy(JOB_PERIODIC);
      record_charge = 1'b1;
      run(SettleCycles);
      if (!status[0].quantum_clamped) fail(cycle, "subch 0 quantum 5,120 not shown clamped");
      run(300_000);
      if (NumSubch > 1) check_shares(weights, 1'b0);

      // Subchannel 0 ends early to build up deficit, then drops to weight 1
      early_end_mask = 1;
      run(60_000);
      page_next[0].weight = 1;
      early_end_mask = 0;
      run(60_000);
      if (status[0].quantum_clamped) fail(cycle, "clamp still shown at weight 1");
      report_common();
    endtask

    task test_budget();
      int unsigned grant_bound_cycles;
      measure_grant_wait = 1'b1;
      glb_next.budget_window = 16_384;
      for (int s = 0; s < NumSubch; s++) begin
        page_next[s].budget = s % 2 == 0 ? 1400 : 2600;
        page_next[s].mstr_ack_timeout = 400;
        page_next[s].slice_max = s % 3 == 0 ? 4096 : 2048;
      end
      glb_next.quantum_unit = 512;
      ack_latency_min = 100;
      ack_latency_max = 400;
      release_latency_max = 64;
      early_end_percent = 15;
      overrun_percent = 0;
      check_occupancy = 1'b1;
      grant_bound = longint'(NumSubch - 1) * (SliceMaxCycles + 400 + 200 + 8 + OverrunMax);
      if (grant_bound == 0) grant_bound = SliceMaxCycles + 400 + 200 + 8 + OverrunMax;
      run(4);
      start_all_busy(JOB_INITIAL);
      run(600_000);
      $display("grant wait with budget left: largest %0d cycles, bound %0d", grant_wait_worst,
               grant_bound);
      check_phases("budget");
      report_common();
    endtask

    // Releases far longer than the release allowance: the budget reserve takes
    // the release timeout, so a slice limited by its budget still keeps every
    // window's occupancy within the budget
    task test_budget_release();
      glb_next.budget_window = 16_384;
      glb_next.release_allowance = 64;
      for (int s = 0; s < NumSubch; s++) begin
        page_next[s].budget = s % 2 == 0 ? 1000 : 2600;
        page_next[s].release_timeout = 300;
        page_next[s].slice_max = 2048;
      end
      glb_next.quantum_unit = 512;
      ack_latency_min = 2;
      ack_latency_max = 150;
      release_latency_min = 250;
      release_latency_max = 299;
      early_end_percent = 10;
      overrun_percent = 0;
      check_occupancy = 1'b1;
      run(4);
      start_all_busy(JOB_INITIAL);
      run(400_000);
      check_phases("budget_release");
      report_common();
    endtask

    task test_limits();
      fail_percent = 15;
      toggle_ready = 1'b1;
      random_dirty = 1'b1;
      overrun_percent = 10;
      early_end_percent = 20;
      glb_next.budget_window = 30_000;
      for (int s = 0; s < NumSubch; s++) begin
        page_next[s].weight = 8'(pick(1, 8));
        page_next[s].budget = pick(2500, 30_000);
        page_next[s].slice_max = SliceWidth'(pick(600, 8191));
        page_next[s].release_timeout = TimeoutWidth'(pick(20, 400));
        dirty_q[s] = 1'b1;
      end
      ack_latency_max = 150;
      release_latency_max = 64;
      run(4);
      keep_work = 1'b1;
      for (int s = 0; s < NumSubch; s++)
        if (s % 2 == 0) submit(s, random_job(job_class_e'(pick(0, 2))));
      run(1);
      for (int i = 0; i < 40; i++) begin
        for (int s = 0; s < NumSubch; s++)
          if (($urandom % 6) == 0) page_next[s].slice_max = SliceWidth'(pick(600, 8191));
        run(15_000);
      end
      check_phases("limits");
      report_common();
    endtask

  endclass

  sched_bench bench;

  task automatic finish_test();
    if (errors == 0 && first_failure == "") $display("TEST PASSED: %s seed=%0d", test_name, seed);
    else $display("TEST FAILED: %s seed=%0d: %0d mismatches, first at %s", test_name, seed, errors,
                  first_failure);
    $finish;
  endtask

  initial begin
    bench = new;
    bench.trace = $test$plusargs("trace");
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Assert reset with an edge, so that asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    bench.default_config();
    bench.drive();
    bench.reset_dut(5);

    case (test_name)
      "queues": bench.test_queues();
      "fair_equal": bench.test_fair(1'b0, 800_000);
      "fair_weighted": bench.test_fair(1'b1, 800_000);
      "fair_adversary": bench.test_fair_adversary(1'b0);
      "fair_adversary_weighted": bench.test_fair_adversary(1'b1);
      "clamp": bench.test_clamp();
      "budget": bench.test_budget();
      "budget_release": bench.test_budget_release();
      "limits": bench.test_limits();
      "held_update": bench.test_held_update(1'b0);
      "held_short": bench.test_held_update(1'b1);
      "overrun": bench.test_overrun(1'b0);
      "overrun_wait": bench.test_overrun(1'b1);
      "candidate_turn": bench.test_candidate_turn();
      "overdue_lift": bench.test_overdue_lift();
      "lone_rest": bench.test_lone_rest();
      "short_equal": bench.test_short(1'b0, 800_000);
      "short_weighted": bench.test_short(1'b1, 800_000);
      default: fail(0, $sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
