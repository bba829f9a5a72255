// Formal wrapper of coc_sched and coc_dfi: budget per window and grant bound

module coc_formal_sched
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned NumRanks = 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic [NumSubch-1:0] job_submit_i,
  input  job_t [NumSubch-1:0] job_i,
  input  logic [NumSubch-1:0] recover_i,
  input  logic [NumSubch-1:0] dirty_i,
  input  logic [NumSubch-1:0] upd_want_i,
  input  logic [NumSubch-1:0] upd_defer_i,
  input  logic [NumSubch-1:0] upd_done_i,
  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,

  // Sequencer choices: end the slice now, and how
  input  logic finish_i,
  input  logic finish_fence_i,
  input  slice_result_t finish_result_i,
  input  err_info_t finish_err_i,

  // Sequencer choices inside a slice: a job end, and the next job's start
  input  logic chain_done_i,
  input  logic chain_start_i
);

  // Register values of the proof. They keep the grant bound shallow. The
  // budget meets the budget rule (reserve max(allowance, release timeout) +
  // o, o = 16 with a port-stall limit of 0, plus the acknowledge timeout and
  // the minimum slice), and the update backoff is at least the response
  // window. The quantum is below the no-progress rule's ack + slice_min + o,
  // which would make the slices, and the grant bound, much longer. The
  // sequencer stand-in never overruns by more than slice_min, so one credit
  // still makes every deficit positive.
  localparam int unsigned BudgetWindow = 32;
  localparam int unsigned Budget = 24;
  localparam int unsigned ReleaseAllowance = 2;
  localparam int unsigned SliceMin = 2;
  localparam int unsigned QuantumUnit = 8;
  localparam int unsigned Weight = 1;
  localparam int unsigned SliceMax = 8;
  localparam int unsigned MstrAckTimeout = 2;
  localparam int unsigned ReleaseTimeout = 3;
  localparam int unsigned UpdAckTimeout = 3;
  localparam int unsigned UpdBackoff = 2;
  localparam int unsigned ResponseWindow = 2;
  localparam int unsigned RecoverTime = 2;

  // Quantum as the register block clamps it for the scheduler, and the
  // budget reserve
  localparam int unsigned Quantum = (Weight * QuantumUnit > SliceMax) ? SliceMax :
                                    Weight * QuantumUnit;
  localparam int unsigned Overrun = 16;
  localparam int unsigned Reserve = ((ReleaseAllowance > ReleaseTimeout) ? ReleaseAllowance :
                                     ReleaseTimeout) + Overrun;

  // Budget left that makes a subchannel eligible
  localparam int unsigned Threshold = Budget - Reserve - MstrAckTimeout - SliceMin;

  // Grant bound of the design specification at these registers
  localparam int unsigned GrantBound = (NumSubch - 1) * (SliceMax + ReleaseTimeout + ResponseWindow + 64);

  glb_cfg_t glb_cfg;
  page_cfg_t [NumSubch-1:0] page_cfg;

  always_comb begin
    glb_cfg = '0;
    glb_cfg.engine_enable = 1'b1;
    glb_cfg.quantum_unit = 12'(QuantumUnit);
    glb_cfg.budget_window = BudgetWidth'(BudgetWindow);
    glb_cfg.slice_min = 12'(SliceMin);
    glb_cfg.release_allowance = 10'(ReleaseAllowance);
    for (int s = 0; s < NumSubch; s++) begin
      page_cfg[s] = '0;
      page_cfg[s].enable = 1'b1;
      page_cfg[s].weight = 8'(Weight);
      page_cfg[s].budget = BudgetWidth'(Budget);
      page_cfg[s].slice_max = SliceWidth'(SliceMax);
      page_cfg[s].mstr_ack_timeout = TimeoutWidth'(MstrAckTimeout);
      page_cfg[s].release_timeout = TimeoutWidth'(ReleaseTimeout);
      page_cfg[s].upd_ack_timeout = TimeoutWidth'(UpdAckTimeout);
      page_cfg[s].upd_backoff = 8'(UpdBackoff);
      page_cfg[s].response_window = 8'(ResponseWindow);
      page_cfg[s].recover_time = TimeoutWidth'(RecoverTime);
      page_cfg[s].quantum = SliceWidth'(Quantum);
      page_cfg[s].quantum_clamped = (Weight * QuantumUnit > SliceMax);
    end
  end

  // Scheduler and handshakes
  logic slice_start;
  slice_grant_t slice_grant;
  logic owner_valid;
  subch_id_t owner;
  logic [NumSubch-1:0] next_candidate;
  logic [NumSubch-1:0] upd_hold;
  logic slice_done;
  slice_result_t slice_result;
  logic [NumSubch-1:0] mstr_release;
  logic [NumSubch-1:0] seq_fence;
  sched_status_t [NumSubch-1:0] sched_status;
  logic next_valid;
  job_t next_job;
  logic chain_done;
  logic chain_start;

  logic [NumSubch-1:0] mstr_req;
  logic [NumSubch-1:0][1:0] mstr_type;
  logic [NumSubch-1:0][NumRanks-1:0] mstr_cs;
  logic [NumSubch-1:0] upd_req;
  logic [NumSubch-1:0][1:0] upd_type;
  logic [NumSubch-1:0][NumRanks-1:0] upd_cs;
  logic [NumSubch-1:0] mstr_win;
  logic [NumSubch-1:0] mstr_live;
  logic [NumSubch-1:0] upd_win;
  logic [NumSubch-1:0] upd_live;
  logic [NumSubch-1:0] mstr_busy;
  logic [NumSubch-1:0] mstr_ready;
  logic [NumSubch-1:0] fenced;
  dfi_status_t [NumSubch-1:0] dfi_status;

  coc_sched #(
    .NumSubch(NumSubch),
    .NumRanks(NumRanks)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_cfg_i       (glb_cfg),
    .page_cfg_i      (page_cfg),
    .job_submit_i    (job_submit_i),
    .job_i           (job_i),
    .fenced_i        (fenced),
    .mstr_busy_i     (mstr_busy),
    .mstr_req_i      (mstr_req),
    .mstr_ready_i    (mstr_ready),
    .upd_req_i       (upd_req),
    .dirty_i         (dirty_i),
    .overdue_i       ('0),
    .slice_start_o   (slice_start),
    .slice_grant_o   (slice_grant),
    .owner_valid_o   (owner_valid),
    .owner_o         (owner),
    .next_candidate_o(next_candidate),
    .upd_hold_o      (upd_hold),
    .slice_done_i    (slice_done),
    .slice_result_i  (slice_result),
    .next_valid_o    (next_valid),
    .next_job_o      (next_job),
    .chain_done_i    (chain_done),
    .chain_start_i   (chain_start),
    .status_o        (sched_status)
  );

  coc_dfi #(
    .NumSubch(NumSubch),
    .NumRanks(NumRanks)
  ) u_dfi (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .page_cfg_i            (page_cfg),
    .port_stall_i          ('0),
    .recover_i             (recover_i),
    .dfi_phymstr_req_o     (mstr_req),
    .dfi_phymstr_type_o    (mstr_type),
    .dfi_phymstr_cs_state_o(mstr_cs),
    .dfi_phymstr_ack_i     (dfi_phymstr_ack_i),
    .dfi_phyupd_req_o      (upd_req),
    .dfi_phyupd_type_o     (upd_type),
    .dfi_phyupd_cs_state_o (upd_cs),
    .dfi_phyupd_ack_i      (dfi_phyupd_ack_i),
    .slice_start_i         (slice_start),
    .slice_grant_i         (slice_grant),
    .upd_hold_i            (upd_hold),
    .mstr_release_i        (mstr_release),
    .seq_fence_i           (seq_fence),
    .seq_fence_err_i       (finish_err_i),
    .seq_stall_fault_i     ('0),
    .upd_want_i            (upd_want_i),
    .upd_defer_i           (upd_defer_i),
    .upd_done_i            (upd_done_i),
    .upd_stall_i           ('0),
    .upd_stall_fault_o     (),
    .mstr_win_o            (mstr_win),
    .mstr_live_o           (mstr_live),
    .upd_win_o             (upd_win),
    .upd_live_o            (upd_live),
    .mstr_busy_o           (mstr_busy),
    .mstr_ready_o          (mstr_ready),
    .fenced_o              (fenced),
    .status_o              (dfi_status)
  );

  // Reset in the first cycle, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Sequencer stand-in. A slice may end in any cycle and must end by the
  // cycle rise + limit - 1. The sequencer waits for the window before it
  // can release, so a window that opens late is allowed slice_min cycles
  // more, and a fenced owner ends its slice at once. The release, the
  // result and any fence come in one cycle.
  logic active_q;
  logic rose_q;
  logic seen_q;
  subch_id_t slice_subch_q;
  logic [SliceWidth-1:0] slice_limit_q;
  logic [SliceWidth-1:0] used_q;
  logic [SliceWidth-1:0] seen_at_q;
  logic [NumSubch-1:0] slice_mask;
  logic rising;
  logic seen;
  logic [SliceWidth-1:0] index;
  logic [SliceWidth-1:0] seen_at;
  logic [SliceWidth-1:0] end_at;
  logic deadline;
  logic finish;

  always_comb begin
    slice_mask = '0;
    for (int s = 0; s < NumSubch; s++) begin
      slice_mask[s] = (slice_subch_q == subch_id_t'(s));
    end
  end

  // Cycles since the request rose, the rise cycle being 0
  assign rising = !rose_q && ((mstr_req & slice_mask) != '0);
  assign index = rose_q ? used_q : '0;
  assign seen = seen_q || ((mstr_req & dfi_phymstr_ack_i & slice_mask) != '0);
  assign seen_at = seen_q ? seen_at_q : index;
  assign end_at = (seen_at + SliceWidth'(SliceMin) > slice_limit_q) ?
                  seen_at + SliceWidth'(SliceMin) : slice_limit_q;
  assign deadline = ((fenced & slice_mask) != '0) ||
                    ((rose_q || rising) && seen && (index + 1'b1 >= end_at));
  assign finish = active_q && !slice_start && (finish_i || deadline);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      rose_q <= 1'b0;
      seen_q <= 1'b0;
      slice_subch_q <= '0;
      slice_limit_q <= '0;
      used_q <= '0;
      seen_at_q <= '0;
    end else if (slice_start) begin
      active_q <= 1'b1;
      rose_q <= 1'b0;
      seen_q <= 1'b0;
      slice_subch_q <= slice_grant.subch;
      slice_limit_q <= slice_grant.limit;
      used_q <= '0;
    end else if (active_q) begin
      if (finish) begin
        active_q <= 1'b0;
      end
      if (rising) begin
        rose_q <= 1'b1;
        used_q <= SliceWidth'(1);
      end else if (rose_q) begin
        used_q <= used_q + 1'b1;
      end
      if (!seen_q && seen) begin
        seen_q <= 1'b1;
        seen_at_q <= index;
      end
    end
  end

  // A job may end inside a live slice that holds a job, with a next job
  // queued, and that job may then start, as the sequencer does it. Neither
  // comes with the slice end or after a fence.
  logic [NumSubch-1:0] holds_job;
  logic [NumSubch-1:0] job_ended;

  for (genvar s = 0; s < NumSubch; s++) begin : g_chain
    assign holds_job[s] = u_sched.g_subch[s].u_subch.slice_has_job_q &&
                          u_sched.g_subch[s].u_subch.active_q;
    assign job_ended[s] = u_sched.g_subch[s].u_subch.ended_q;
  end

  assign chain_done = chain_done_i;
  assign chain_start = chain_start_i;

  always_comb begin
    if (chain_done_i || chain_start_i) begin
      assume (active_q && rose_q && seen_q && !finish && !slice_start &&
              (fenced & slice_mask) == '0 && !(chain_done_i && chain_start_i));
    end
    if (chain_done_i) begin
      assume (next_valid && (holds_job & slice_mask) != '0 && (job_ended & slice_mask) == '0);
    end
    if (chain_start_i) begin
      assume ((job_ended & slice_mask) != '0);
    end
  end

  always_comb begin
    slice_done = finish;
    slice_result = finish_result_i;
    slice_result.subch = slice_subch_q;
    mstr_release = finish ? slice_mask : '0;
    seq_fence = (finish && finish_fence_i) ? slice_mask : '0;
  end

  // Handshake open from the request rise to the acknowledge fall
  logic [NumSubch-1:0] open_q;
  logic [NumSubch-1:0] open;

  assign open = mstr_req | (dfi_phymstr_ack_i & open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open;
    end
  end

`ifdef COC_FORMAL_BUDGET
  // The controller drops an acknowledge within the release timeout, as the
  // handshake unit accepts
  logic [NumSubch-1:0][3:0] late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      for (int s = 0; s < NumSubch; s++) begin
        late_q[s] <= (!mstr_req[s] && dfi_phymstr_ack_i[s]) ? late_q[s] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      assume (mstr_req[s] || !dfi_phymstr_ack_i[s] || 32'(late_q[s]) < ReleaseTimeout);
    end
  end
`endif

  // Budget windows counted here, from reset, as the specification defines them
  logic [7:0] window_q;
  logic window_first;
  logic [NumSubch-1:0][7:0] charged_q;

  assign window_first = (window_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      charged_q <= '0;
    end else begin
      window_q <= (32'(window_q) + 1 >= BudgetWindow) ? '0 : window_q + 1'b1;
      for (int s = 0; s < NumSubch; s++) begin
        if (window_first) begin
          charged_q[s] <= 8'(open[s]);
        end else begin
          charged_q[s] <= charged_q[s] + 8'(open[s]);
        end
      end
    end
  end

`ifdef COC_FORMAL_BUDGET
  // Helper invariants for the induction: the windows counted here are the
  // scheduler's own, and the scheduler holds the engine exactly while the
  // stand-in runs a slice or has just ended it (engine state 1 is a slice).
  always_comb begin
    assert (32'(window_q) == 32'(u_sched.window_count_q));
    assert (32'(u_sched.state_q) != 1 || active_q || slice_start || u_sched.done_seen_q);
    assert (!active_q || (32'(u_sched.state_q) == 1 && !u_sched.done_seen_q &&
                          u_sched.owner_q == slice_subch_q));
  end

  // A slice never holds a limit above the budget less the reserve, and its
  // request falls by the limit or slice_min after a late acknowledge
  always_comb begin
    assert (!active_q || 32'(slice_limit_q) <= Budget - Reserve);
    assert (!active_q || !rose_q || 32'(used_q) <= Budget - Reserve + MstrAckTimeout + SliceMin);
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_limit
    always_comb begin
      assert (32'(u_sched.g_subch[s].u_subch.limit_q) <= Budget - Reserve);
    end
  end

  // A PHY-master request belongs to the slice in progress or to the one
  // that ended in the cycle before
  logic [NumSubch-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else begin
      released_q <= finish ? slice_mask : '0;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      assert (!mstr_req[s] || (active_q && slice_mask[s]) || released_q[s]);
    end
  end

  // A handshake settling after reset (state 5) waits out an acknowledge that
  // no request of this run raised, so nothing is open there
  for (genvar s = 0; s < NumSubch; s++) begin : g_settle
    always_comb begin
      assert (32'(u_dfi.g_subch[s].u_mstr.state_q) != 5 || !open_q[s]);
    end
  end

  // Occupancy within the page budget in every window
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      assert (32'(charged_q[s]) <= Budget);
    end
  end

  // A window charged close to its budget is reachable
  always_comb begin
    cover (32'(charged_q[0]) + 2 >= Budget);
  end
`endif

`ifdef COC_FORMAL_OWNER
  // At most one PHY-master request
  always_comb begin
    assert ((mstr_req & (mstr_req - 1'b1)) == '0);
  end
`endif

`ifdef COC_FORMAL_GRANT
  // A subchannel that stays eligible is granted within the bound. Eligible
  // means page and engine enabled (always here), not fenced, a job or a
  // cleanup to run, budget left for a slice, and coc_dfi able to raise its
  // PHY-master request.
  logic [NumSubch-1:0] eligible;
  logic [NumSubch-1:0] granted;
  logic [NumSubch-1:0][7:0] wait_q;

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      eligible[s] = !fenced[s] && (sched_status[s].job_active || dirty_i[s]) &&
                    (32'(charged_q[s]) <= Threshold) && mstr_ready[s];
      granted[s] = slice_start && slice_grant.subch == subch_id_t'(s);
    end
  end

  // Tracking may hold a PHY-update window open for as long as it likes, as
  // delay-port backpressure can, so upd_done_i is left free.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < NumSubch; s++) begin
        wait_q[s] <= (eligible[s] && !granted[s] && wait_q[s] != '1) ? wait_q[s] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      assert (32'(wait_q[s]) <= GrantBound);
    end
  end
`endif

endmodule
