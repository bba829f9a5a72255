// Jobs, deficit and budget of one subchannel
//
// Three class queues feed one active job, which keeps the subchannel's job
// slot until the sequencer reports it done or failed. A job that completes
// inside its slice is reported at once, and the slice may then take the head
// of the queues as the next active job without a new grant. The deficit is charged
// every cycle the PHY-master request is high, and the budget every cycle the
// handshake is busy, release included. Eligibility and the slice limit go
// through two register stages, so the arbiter reads them settled a few cycles
// after the engine becomes free.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_sched_subch
  import coc_pkg::*;
#(
  parameter int unsigned DeficitWidth = 16,
  localparam int unsigned LevelWidth = 2
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  glb_cfg_t glb_cfg_i,
  input  page_cfg_t page_cfg_i,

  input  logic submit_i,
  input  job_t job_i,

  input  logic fenced_i,
  input  logic busy_i,
  input  logic request_i,
  input  logic ready_i,
  input  logic dirty_i,
  input  logic window_first_i,

  // Arbiter decisions
  input  logic grant_i,
  input  logic credit_i,

  // Slice end for this subchannel
  input  logic result_valid_i,
  input  logic result_done_i,
  input  logic result_failed_i,

  // Job end inside the slice, and the next job taken from the queues
  input  logic chain_done_i,
  input  logic chain_start_i,
  output logic next_valid_o,
  output job_t next_job_o,

  // Registered eligibility and limit
  output logic eligible_o,
  output logic short_o,
  output logic [SliceWidth-1:0] limit_o,

  // Eligibility with the current PHY-master readiness, checked at the grant
  output logic grantable_o,

  // Grant contents
  output job_t job_o,
  output logic new_job_o,

  output sched_status_t status_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned CalcWidth = BudgetWidth + 2;
  localparam int unsigned TimerWidth = 24;
  // The deficit cap carries an unused slice tail (below slice_min + 16 cycles)
  // and absorbs a request held up to o = 16 + port_stall cycles past the
  // slice limit, which is also the floor of the deficit.
  localparam int unsigned SwingMargin = 32;
  localparam int unsigned EndMargin = 16;
  localparam int unsigned FlushWidth = 3;


  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic signed [CalcWidth-1:0] calc_t;

  // Configuration, registered once. The quantum comes clamped from the
  // register block's setting checker and takes one more stage, as long as
  // the product it replaces took, so every derived value settles together.
  logic [SliceWidth-1:0] quantum_in_q;
  logic clamped_in_q;
  logic [SliceWidth-1:0] slice_max_q;
  logic [SliceWidth-1:0] quantum_q;
  logic clamped_q;
  deficit_t cap_q;
  calc_t avail_base_q;
  calc_t threshold_q;
  logic [SliceWidth-1:0] slice_max_d;
  logic [SliceWidth-1:0] slice_ceiling;
  logic [TimeoutWidth-1:0] release_reserve;
  calc_t reserve;
  deficit_t floor_q;

  // Jobs
  logic [NumClasses-1:0] push_single;
  logic [NumClasses-1:0] pop;
  logic [NumClasses-1:0][1:0] push;
  job_t [NumClasses-1:0][1:0] push_job;
  logic [NumClasses-1:0][1:0] accept;
  logic submit_accepted;
  job_t [NumClasses-1:0] head;
  logic [NumClasses-1:0][LevelWidth-1:0] level;
  logic [NumClasses-1:0] nonempty;
  logic queues_empty;
  job_class_e head_class;
  logic ended_q, ended_d;
  job_class_e chain_class_q;
  logic active_q, active_d;
  job_t job_q, job_d;
  logic started_q, started_d;
  logic slice_has_job_q, slice_has_job_d;
  logic fenced_q;
  logic fence_rise;
  logic activate;
  logic complete;
  job_t periodic_job;

  // Periodic timer
  logic [TimerWidth-1:0] timer_q, timer_d;
  logic timer_run;
  logic timer_fire;

  // Deficit and budget
  deficit_t deficit_q, deficit_d;
  logic [BudgetWidth-1:0] used_q, used_d;
  deficit_t sum;
  deficit_t deficit_base;
  logic deficit_clear;
  logic work;
  logic enabled;

  // Pipeline stages
  deficit_t credited_q;
  logic positive_q;
  calc_t avail_q;
  logic budget_ok_q;
  logic [SliceWidth-1:0] limit_q, limit_d;
  logic eligible_q;
  logic short_q;

  // Status pulses
  logic submit_dropped_q;
  logic periodic_missed_q;
  logic [FlushWidth-1:0] jobs_flushed_q;
  logic job_done_q;

  // Configuration stage
  // The slice maximum is clamped at 4,096 - o, so that a slice whose port
  // stalls stay within the limit still ends before the ownership watchdog.
  // The budget reserve covers the worst accepted release and the overrun.
  assign slice_ceiling = SliceWidth'(SliceMaxCycles - EndMargin) -
                         SliceWidth'(glb_cfg_i.port_stall);
  assign slice_max_d = (page_cfg_i.slice_max > slice_ceiling) ? slice_ceiling :
                                                                 page_cfg_i.slice_max;
  assign release_reserve = (TimeoutWidth'(glb_cfg_i.release_allowance) >
                            page_cfg_i.release_timeout) ?
                           TimeoutWidth'(glb_cfg_i.release_allowance) : page_cfg_i.release_timeout;
  assign reserve = calc_t'(release_reserve) + calc_t'(EndMargin) + calc_t'(glb_cfg_i.port_stall);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_in_q <= '0;
      clamped_in_q <= 1'b0;
      slice_max_q  <= '0;
      quantum_q    <= '0;
      clamped_q    <= 1'b0;
      cap_q        <= '0;
      avail_base_q <= '0;
      threshold_q  <= '0;
      floor_q      <= '0;
    end else begin
      quantum_in_q <= page_cfg_i.quantum;
      clamped_in_q <= page_cfg_i.quantum_clamped;
      slice_max_q <= slice_max_d;
      quantum_q <= quantum_in_q;
      clamped_q <= clamped_in_q;
      cap_q <= deficit_t'(quantum_in_q) + deficit_t'(glb_cfg_i.slice_min) +
               deficit_t'(SwingMargin) + deficit_t'(glb_cfg_i.port_stall);
      avail_base_q <= calc_t'(page_cfg_i.budget) - reserve;
      threshold_q  <= calc_t'(page_cfg_i.budget) - reserve -
                      calc_t'(page_cfg_i.mstr_ack_timeout) - calc_t'(glb_cfg_i.slice_min);
      floor_q <= -(deficit_t'(EndMargin) + deficit_t'(glb_cfg_i.port_stall));
    end
  end

  // Queues in start order: initial, firmware, periodic
  assign periodic_job = '{
          job_class: JOB_PERIODIC,
          kinds: page_cfg_i.periodic_job.kinds,
          ranks: page_cfg_i.periodic_job.ranks
      };

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      push_single[c] = submit_i && !fenced_i && (job_i.job_class == job_class_e'(c));
      push[c]        = {1'b0, push_single[c]};
      push_job[c]    = {periodic_job, job_i};
    end
    push[JOB_PERIODIC][1] = timer_fire;
  end

  always_comb begin
    submit_accepted = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      submit_accepted |= accept[c][0];
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_queue
    if (c == JOB_PERIODIC) begin : g_two_push
      coc_sched_queue #(
        .Depth  (QueueDepth),
        .NumPush(2)
      ) u_queue (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .flush_i (fenced_i),
        .push_i  (push[c]),
        .job_i   (push_job[c]),
        .accept_o(accept[c]),
        .pop_i   (pop[c]),
        .head_o  (head[c]),
        .level_o (level[c])
      );
    end else begin : g_one_push
      coc_sched_queue #(
        .Depth  (QueueDepth),
        .NumPush(1)
      ) u_queue (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .flush_i (fenced_i),
        .push_i  (push[c][0]),
        .job_i   (push_job[c][0]),
        .accept_o(accept[c][0]),
        .pop_i   (pop[c]),
        .head_o  (head[c]),
        .level_o (level[c])
      );
      assign accept[c][1] = 1'b0;
    end
    assign nonempty[c] = (level[c] != '0);
  end

  assign queues_empty = (nonempty == '0);

  always_comb begin
    if (nonempty[JOB_INITIAL]) begin
      head_class = JOB_INITIAL;
    end else if (nonempty[JOB_FIRMWARE]) begin
      head_class = JOB_FIRMWARE;
    end else begin
      head_class = JOB_PERIODIC;
    end
  end

  // Active job. An ended job keeps the slot until its slice ends or the next
  // job takes it, so no other job is started behind the sequencer's back.
  assign fence_rise = fenced_i && !fenced_q;
  assign activate = !active_q && !fenced_i && !queues_empty;
  assign complete   = result_valid_i && slice_has_job_q && active_q && !ended_q &&
                      (result_done_i || result_failed_i);

  always_comb begin
    pop = '0;
    if (activate) begin
      pop[head_class] = 1'b1;
    end else if (chain_start_i) begin
      pop[chain_class_q] = 1'b1;
    end
  end

  always_comb begin
    active_d        = active_q;
    job_d           = job_q;
    started_d       = started_q;
    slice_has_job_d = slice_has_job_q;
    ended_d         = ended_q;

    if (activate) begin
      active_d  = 1'b1;
      started_d = 1'b0;
      job_d     = head[head_class];
    end

    if (chain_done_i) begin
      ended_d = 1'b1;
    end
    if (chain_start_i) begin
      ended_d   = 1'b0;
      started_d = 1'b1;
      job_d     = head[chain_class_q];
    end

    if (grant_i) begin
      slice_has_job_d = active_q;
      if (active_q) begin
        started_d = 1'b1;
      end
    end

    if (complete || (result_valid_i && ended_q)) begin
      active_d = 1'b0;
    end
    if (result_valid_i) begin
      slice_has_job_d = 1'b0;
      ended_d         = 1'b0;
    end

    if (fenced_i) begin
      active_d        = 1'b0;
      slice_has_job_d = 1'b0;
      ended_d         = 1'b0;
    end
  end

  // Periodic timer, stopped while the page is off or fenced
  assign timer_run = page_cfg_i.enable && !fenced_i && (page_cfg_i.periodic_interval != '0);
  assign timer_fire = timer_run && ((timer_q + 1'b1) >= page_cfg_i.periodic_interval);
  assign timer_d = (timer_run && !timer_fire) ? timer_q + 1'b1 : '0;

  // Deficit, credited at each visit and charged while the request is high.
  // The release and the handoff are charged to nobody, so a slow release
  // never costs a turn.
  assign enabled = glb_cfg_i.engine_enable && page_cfg_i.enable && !fenced_i;
  assign work = active_q || dirty_i;
  assign deficit_clear = fenced_i || (!active_q && queues_empty && !dirty_i);
  assign sum = deficit_q + deficit_t'(quantum_q);
  // A lower cap waits for the request to fall, because capping a slice in
  // progress would charge the rest of it below the overrun floor
  assign deficit_base  = (grant_i || credit_i) ? credited_q :
                         (!request_i && deficit_q > cap_q) ? cap_q : deficit_q;

  always_comb begin
    deficit_d = deficit_base;
    if (request_i && deficit_base > floor_q) begin
      deficit_d = deficit_base - 1'b1;
    end
    if (deficit_clear) begin
      deficit_d = '0;
    end
  end

  // Budget, each busy cycle charged to the window it falls in
  always_comb begin
    if (window_first_i) begin
      used_d = BudgetWidth'(busy_i);
    end else if (busy_i && used_q != '1) begin
      used_d = used_q + 1'b1;
    end else begin
      used_d = used_q;
    end
  end

  // Limit from the registered values
  always_comb begin
    limit_d = slice_max_q;
    if (credited_q < deficit_t'(limit_d)) begin
      limit_d = (credited_q < 0) ? '0 : SliceWidth'(credited_q);
    end
    if (avail_q < calc_t'(limit_d)) begin
      limit_d = (avail_q < 0) ? '0 : SliceWidth'(avail_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q          <= 1'b0;
      ended_q           <= 1'b0;
      chain_class_q     <= JOB_INITIAL;
      active_q          <= 1'b0;
      job_q             <= '0;
      started_q         <= 1'b0;
      slice_has_job_q   <= 1'b0;
      timer_q           <= '0;
      deficit_q         <= '0;
      used_q            <= '0;
      credited_q        <= '0;
      positive_q        <= 1'b0;
      avail_q           <= '0;
      budget_ok_q       <= 1'b0;
      limit_q           <= '0;
      eligible_q        <= 1'b0;
      short_q           <= 1'b0;
      submit_dropped_q  <= 1'b0;
      periodic_missed_q <= 1'b0;
      jobs_flushed_q    <= '0;
      job_done_q        <= 1'b0;
    end else begin
      fenced_q <= fenced_i;
      ended_q  <= ended_d;
      if (chain_done_i) begin
        chain_class_q <= head_class;
      end
      active_q <= active_d;
      job_q <= job_d;
      started_q <= started_d;
      slice_has_job_q <= slice_has_job_d;
      timer_q <= timer_d;
      deficit_q <= deficit_d;
      used_q <= used_d;

      // First stage
      credited_q <= (sum > cap_q) ? cap_q : sum;
      positive_q <= sum > 0;
      avail_q <= avail_base_q - calc_t'(used_q);
      budget_ok_q <= calc_t'(used_q) <= threshold_q;

      // Second stage
      limit_q <= limit_d;
      eligible_q <= enabled && work && positive_q && budget_ok_q;
      short_q <= enabled && work && !positive_q;

      submit_dropped_q <= submit_i && !submit_accepted;
      periodic_missed_q <= timer_fire && !accept[JOB_PERIODIC][1];
      jobs_flushed_q    <= fence_rise ? FlushWidth'(level[JOB_INITIAL]) +
                           FlushWidth'(level[JOB_FIRMWARE]) + FlushWidth'(level[JOB_PERIODIC]) +
                           FlushWidth'(active_q && !ended_q) : '0;
      job_done_q <= (complete && result_done_i && !fenced_i) || (chain_done_i && !fenced_i);
    end
  end

  assign eligible_o  = eligible_q;
  assign short_o     = short_q;
  assign limit_o     = limit_q;
  assign grantable_o = enabled && work && ready_i && positive_q && budget_ok_q;
  assign job_o       = active_q ? job_q : '0;
  assign new_job_o   = active_q && !started_q;

  // Job the slice may take when the active one ends
  assign next_valid_o = enabled && !queues_empty;
  assign next_job_o   = head[head_class];

  always_comb begin
    status_o                 = '0;
    status_o.job_active      = active_q;
    status_o.queue_level     = level;
    status_o.quantum_clamped = clamped_q;
    status_o.submit_dropped  = submit_dropped_q;
    status_o.periodic_missed = periodic_missed_q;
    status_o.jobs_flushed    = jobs_flushed_q;
    status_o.job_done        = job_done_q;
  end

`ifndef SYNTHESIS
  // Budget check. A slice may charge its limit, or the acknowledge timeout
  // if that is longer, plus the budget reserve. A slice that charges more
  // had a release, acknowledge or port stall outside those limits, and a
  // fence or a budget register write also excuses the rest of the window.
  localparam int unsigned RunWidth = BudgetWidth;

  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] bound_q;
  logic excused_q;
  logic excuse;
  logic config_changed;
  logic [BudgetWidth-1:0] budget_q;
  logic [BudgetWidth-1:0] budget_window_q;
  logic [9:0] allowance_q;
  logic [9:0] port_stall_q;
  logic [TimeoutWidth-1:0] release_timeout_q;
  logic [11:0] slice_min_q;
  logic [TimeoutWidth-1:0] ack_timeout_q;

  assign config_changed = (page_cfg_i.budget != budget_q) ||
                          (glb_cfg_i.budget_window != budget_window_q) ||
                          (glb_cfg_i.release_allowance != allowance_q) ||
                          (glb_cfg_i.port_stall != port_stall_q) ||
                          (page_cfg_i.release_timeout != release_timeout_q) ||
                          (glb_cfg_i.slice_min != slice_min_q) ||
                          (page_cfg_i.mstr_ack_timeout != ack_timeout_q);
  assign excuse = fenced_i || config_changed || (busy_i && run_q >= bound_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= '0;
      bound_q         <= '0;
      excused_q       <= 1'b1;
      budget_q        <= '0;
      budget_window_q <= '0;
      allowance_q     <= '0;
      port_stall_q    <= '0;
      release_timeout_q <= '0;
      slice_min_q     <= '0;
      ack_timeout_q   <= '0;
    end else begin
      run_q           <= busy_i ? run_q + 1'b1 : '0;
      excused_q       <= excuse || (excused_q && !window_first_i);
      budget_q        <= page_cfg_i.budget;
      budget_window_q <= glb_cfg_i.budget_window;
      allowance_q     <= glb_cfg_i.release_allowance;
      port_stall_q    <= glb_cfg_i.port_stall;
      release_timeout_q <= page_cfg_i.release_timeout;
      slice_min_q     <= glb_cfg_i.slice_min;
      ack_timeout_q   <= page_cfg_i.mstr_ack_timeout;
      if (grant_i) begin
        bound_q <= RunWidth'(reserve) +
                   ((limit_q > SliceWidth'(page_cfg_i.mstr_ack_timeout)) ?
                    RunWidth'(limit_q) : RunWidth'(page_cfg_i.mstr_ack_timeout));
      end
    end
  end

  `COC_ASSERT(budget_kept_a, !excused_q && !config_changed |-> used_q <= page_cfg_i.budget)
`endif

  `COC_ASSERT(deficit_capped_a, $stable(cap_q) && $past(!request_i) |-> deficit_q <= cap_q)
  `COC_ASSERT(deficit_floor_a, $stable(floor_q) && $past(deficit_q >= floor_q) |-> deficit_q >= floor_q)
  `COC_ASSERT(limit_capped_a, limit_q <= SliceWidth'(SliceMaxCycles))
  `COC_ASSERT(grant_needs_work_a, grant_i |-> work)
  `COC_ASSERT(grant_eligible_a, grant_i && $stable(quantum_q) && $stable(threshold_q)
                                |-> enabled && ready_i && sum > 0 && calc_t'(used_q) <= threshold_q)
  `COC_COVER(quantum_clamped_c, clamped_q && grant_i)
  `COC_COVER(budget_window_in_slice_c, window_first_i && busy_i)
  `COC_COVER(credit_without_grant_c, credit_i)
  `COC_ASSERT(grant_not_credit_a, !(grant_i && credit_i))
  `COC_ASSERT(fenced_holds_no_job_a, fenced_q |-> !active_q && queues_empty)
  `COC_ASSERT(one_pop_a, $onehot0(pop))

  // A job end inside the slice, then at most one job taken from the queues
  `COC_ASSERT(chain_done_job_a, chain_done_i |-> active_q && !ended_q && slice_has_job_q)
  `COC_ASSERT(chain_start_ended_a, chain_start_i |-> active_q && ended_q && nonempty[chain_class_q])
  `COC_ASSERT(chain_pulses_apart_a, !(chain_done_i && chain_start_i))
  `COC_ASSERT(pop_is_start_a, pop != '0 |-> activate || chain_start_i)
  `COC_ASSERT(ended_in_slice_a, ended_q |-> active_q && slice_has_job_q)
  `COC_COVER(chain_start_c, chain_start_i)
  `COC_COVER(chain_done_alone_c, result_valid_i && ended_q)

endmodule
