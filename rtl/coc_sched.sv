// Engine scheduler
//
// Subchannels share the engine by deficit round robin, one slice per visit.
// While a slice runs we keep picking the next candidate from the registered
// eligibility of every subchannel, so the handoff only waits for the
// pipeline to settle on the final deficit and budget of the old slice. The
// slice limit is the smallest of the slice maximum, the credited deficit and
// the budget left less the release allowance. When the owner's job completes
// inside its slice, the slice may go on with the owner's next queued job, so
// short jobs do not give up the rest of their credit. A candidate whose PHY-master
// request cannot rise when the engine is free is not waited for, because an
// update window held open by delay-port backpressure has no bound. Ready
// subchannels after it stand in, one slice each, and it keeps its turn. The
// candidate's update requests are held off so that its PHY-master request can
// rise at its turn. An overdue subchannel is let through early in another
// owner's slice, so that its window closes before that slice's limit, or
// while nobody else wants the engine. A lone page that tracks rests after its
// own slice for as long as the slice lasted, so that its loop sees live reads.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_sched
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  glb_cfg_t glb_cfg_i,
  input  page_cfg_t [NumSubch-1:0] page_cfg_i,

  // Job submission from the pages
  input  logic [NumSubch-1:0] job_submit_i,
  input  job_t [NumSubch-1:0] job_i,

  // Handshake state from coc_dfi
  input  logic [NumSubch-1:0] fenced_i,
  input  logic [NumSubch-1:0] mstr_busy_i,
  input  logic [NumSubch-1:0] mstr_req_i,
  input  logic [NumSubch-1:0] mstr_ready_i,
  input  logic [NumSubch-1:0] upd_req_i,

  // Cleanup still owed after a lost window or reset
  input  logic [NumSubch-1:0] dirty_i,

  // Tracking moves pending for at least one interval
  input  logic [NumSubch-1:0] overdue_i,

  // Slice grant to coc_dfi and coc_seq
  output logic slice_start_o,
  output slice_grant_t slice_grant_o,
  output logic owner_valid_o,
  output subch_id_t owner_o,
  output logic [NumSubch-1:0] next_candidate_o,
  output logic [NumSubch-1:0] upd_hold_o,

  // Slice end from coc_seq
  input  logic slice_done_i,
  input  slice_result_t slice_result_i,

  // Next job of the owner, taken inside its slice
  output logic next_valid_o,
  output job_t next_job_o,
  input  logic chain_done_i,
  input  logic chain_start_i,

  output sched_status_t [NumSubch-1:0] status_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  // Cycles from the last charge to a settled candidate: one per register stage
  // of coc_sched_subch and one for the pick
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = 2;
  localparam int unsigned DeficitWidth = 16;
  localparam int unsigned IndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_SLICE,
    ENG_SETTLE
  } engine_state_e;

  engine_state_e state_q, state_d;
  logic [SettleWidth-1:0] settle_q, settle_d;
  logic credit_settle_q, credit_settle_d;
  logic done_seen_q, done_seen_d;

  // Budget windows
  logic [BudgetWidth-1:0] window_count_q;
  logic window_first;

  // Per-subchannel state
  logic [NumSubch-1:0] eligible;
  logic [NumSubch-1:0] short;
  logic [NumSubch-1:0] short_ready;
  logic [NumSubch-1:0] grantable;
  logic [NumSubch-1:0][SliceWidth-1:0] limit;
  job_t [NumSubch-1:0] active_job;
  logic [NumSubch-1:0] new_job;
  logic [NumSubch-1:0] result_valid;
  logic [NumSubch-1:0] owner_chain_done;
  logic [NumSubch-1:0] owner_chain_start;
  logic [NumSubch-1:0] next_valid;
  job_t [NumSubch-1:0] next_job;

  // Candidate pick
  index_t pointer_q, pointer_d;
  logic candidate_valid_q, candidate_valid_d;
  index_t candidate_q, candidate_d;
  logic [NumSubch-1:0] at_or_after_pointer;
  logic [NumSubch-1:0] before_chosen;
  logic [NumSubch-1:0] skipped;

  // Stand-in for a candidate that is not ready
  logic [NumSubch-1:0] ready_q;
  logic fallback_valid_q, fallback_valid_d;
  index_t fallback_q, fallback_d;
  logic pass_q, pass_d;
  index_t stand_in_pointer_q, stand_in_pointer_d;
  logic [NumSubch-1:0] at_or_after_stand_in;
  logic use_fallback;
  logic chosen_valid;
  index_t chosen;

  // Update hold of the next candidate, lifted for an overdue one
  localparam int unsigned CloseWidth = 14;
  localparam int unsigned StopBase = 2 * (NumNibbles * (NumRanks - 1) + 1) + NumRanks + 7;
  logic [CloseWidth-1:0] stop_close_q;
  logic [SliceWidth-1:0] elapsed_q;
  logic [NumSubch-1:0] early;
  logic [NumSubch-1:0] alone;
  logic alone_wait;
  logic [NumSubch-1:0] lift;
  logic [NumSubch-1:0] lifted_q;
  logic [NumSubch-1:0] spent_q;
  logic [NumSubch-1:0] lift_up_q;
  logic [NumSubch-1:0] upd_req_q;

  // Live-read rest of a lone tracked page after its own slice
  logic [SliceWidth-1:0] rest_q;
  logic [NumSubch-1:0] wanting;
  logic others_q;
  logic rest_wait;

  // Grant
  logic grant_fire;
  logic credit_pass;
  logic [NumSubch-1:0] grant;
  logic [NumSubch-1:0] credit;
  logic engine_free;
  logic handoff;
  logic early_stand_in;
  logic start_q;
  slice_grant_t grant_q, grant_d;
  logic owner_valid_q, owner_valid_d;
  index_t owner_q, owner_d;

  // Budget windows, common to every subchannel
  assign window_first = (window_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else if ((window_count_q + 1'b1) >= glb_cfg_i.budget_window) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  for (genvar s = 0; s < NumSubch; s++) begin : g_subch
    assign result_valid[s] = slice_done_i && (slice_result_i.subch == subch_id_t'(s));
    assign owner_chain_done[s] = chain_done_i && owner_valid_q && (owner_q == index_t'(s));
    assign owner_chain_start[s] = chain_start_i && owner_valid_q && (owner_q == index_t'(s));

    coc_sched_subch #(
      .DeficitWidth(DeficitWidth)
    ) u_subch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .glb_cfg_i      (glb_cfg_i),
      .page_cfg_i     (page_cfg_i[s]),
      .submit_i       (job_submit_i[s]),
      .job_i          (job_i[s]),
      .fenced_i       (fenced_i[s]),
      .busy_i         (mstr_busy_i[s]),
      .request_i      (mstr_req_i[s]),
      .ready_i        (mstr_ready_i[s]),
      .dirty_i        (dirty_i[s]),
      .window_first_i (window_first),
      .grant_i        (grant[s]),
      .credit_i       (credit[s]),
      .result_valid_i (result_valid[s]),
      .result_done_i  (slice_result_i.job_done),
      .result_failed_i(slice_result_i.job_failed),
      .chain_done_i   (owner_chain_done[s]),
      .chain_start_i  (owner_chain_start[s]),
      .next_valid_o   (next_valid[s]),
      .next_job_o     (next_job[s]),
      .eligible_o     (eligible[s]),
      .short_o        (short[s]),
      .limit_o        (limit[s]),
      .grantable_o    (grantable[s]),
      .job_o          (active_job[s]),
      .new_job_o      (new_job[s]),
      .status_o       (status_o[s])
    );
  end

  // Round-robin pick, first eligible at or after the pointer
  always_comb begin
    logic [NumSubch-1:0] ahead;

    for (int s = 0; s < NumSubch; s++) begin
      at_or_after_pointer[s] = (index_t'(s) >= pointer_q);
    end

    ahead             = eligible & at_or_after_pointer;
    candidate_valid_d = (eligible != '0);
    candidate_d       = '0;
    for (int s = NumSubch - 1; s >= 0; s--) begin
      if (ahead != '0 ? ahead[s] : eligible[s]) begin
        candidate_d = index_t'(s);
      end
    end
  end

  // Stand-in pick, first eligible and ready at or after the stand-in pointer.
  // That pointer moves past each stand-in while the round-robin pointer stays
  // on the candidate, so stand-ins take turns and the candidate is granted
  // as soon as its request can rise.
  always_comb begin
    logic [NumSubch-1:0] usable;
    logic [NumSubch-1:0] ahead;

    for (int s = 0; s < NumSubch; s++) begin
      at_or_after_stand_in[s] = (index_t'(s) >= stand_in_pointer_q);
    end

    usable           = eligible & ready_q;
    ahead            = usable & at_or_after_stand_in;
    fallback_valid_d = (usable != '0);
    fallback_d       = '0;
    for (int s = NumSubch - 1; s >= 0; s--) begin
      if (ahead != '0 ? ahead[s] : usable[s]) begin
        fallback_d = index_t'(s);
      end
    end
  end

  // The stand-in is announced in place of the candidate only while the engine
  // is free and the candidate cannot raise its request. coc_dfi then holds off
  // the stand-in's update requests from the cycle of its grant.
  assign use_fallback = pass_q && fallback_valid_q;
  assign chosen_valid = use_fallback || candidate_valid_q;
  assign chosen = use_fallback ? fallback_q : candidate_q;

  // Visits passed over for want of deficit are credited at the grant
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      before_chosen[s] = (index_t'(s) < chosen);
    end
  end

  assign skipped = (chosen >= pointer_q) ? (at_or_after_pointer & before_chosen) :
                                           (at_or_after_pointer | before_chosen);

  // Engine handoff
  assign engine_free = (done_seen_q || slice_done_i) &&
                       (!mstr_busy_i[owner_q] || fenced_i[owner_q]);
  assign handoff = (state_q == ENG_SLICE) && engine_free && (chosen != owner_q);
  // A stand-in other than the old owner was not charged by its slice, so it
  // is granted while the old owner settles, unless passes were just credited
  assign early_stand_in = (state_q == ENG_SETTLE) && !credit_settle_q && use_fallback &&
                          (chosen != owner_q);
  // A lone overdue candidate's update window goes first, so the idle engine
  // holds its grant until that lifted request has risen and fallen
  assign alone_wait = chosen_valid && alone[chosen] && overdue_i[chosen] && !dirty_i[chosen] &&
                      !spent_q[chosen];
  // A page that tracks and is the only one with work gets as many free cycles
  // after its own slice as the slice lasted, because its loop counts only
  // live reads between slices. A page short of deficit has work too. The rest
  // ends a cycle after another page wants the engine, so that an eligible one
  // is the candidate by then and the resting page is not granted ahead of it.
  always_comb begin
    wanting = eligible | short;
    wanting[owner_q] = 1'b0;
  end

  assign rest_wait = chosen_valid && (chosen == owner_q) && (state_q == ENG_IDLE) &&
                     !others_q && page_cfg_i[chosen].track_enable && !dirty_i[chosen] &&
                     (rest_q < elapsed_q);
  assign grant_fire = ((state_q == ENG_IDLE) || handoff || early_stand_in) && chosen_valid &&
                      grantable[chosen] && !alone_wait && !rest_wait;

  // Only a subchannel that could raise its request is passed over for want of
  // deficit. With nobody to grant, every such subchannel is credited, as a
  // round that found no work would do.
  assign short_ready = short & ready_q;
  assign credit_pass = (state_q == ENG_IDLE) && (short_ready != '0) &&
                       (!candidate_valid_q || (pass_q && !fallback_valid_q));

  // Pass over the candidate from the next cycle while the engine is free and
  // the candidate's request cannot rise. A candidate whose hold was lifted
  // inside the last slice is waited for instead, because its window closes
  // within the close bound once the hold is back.
  assign pass_d = ((state_q != ENG_SLICE) || engine_free) && !grant_fire && candidate_valid_q &&
                  !mstr_ready_i[candidate_q] && !lifted_q[candidate_q];

  always_comb begin
    grant  = '0;
    credit = '0;
    if (grant_fire) begin
      grant[chosen] = 1'b1;
      if (!use_fallback) begin
        credit = skipped & short_ready;
      end
    end else if (credit_pass) begin
      credit = short_ready;
    end
  end

  always_comb begin
    state_d            = state_q;
    settle_d           = settle_q;
    credit_settle_d    = credit_settle_q;
    done_seen_d        = done_seen_q;
    pointer_d          = pointer_q;
    stand_in_pointer_d = stand_in_pointer_q;
    grant_d            = grant_q;
    owner_valid_d      = owner_valid_q;
    owner_d            = owner_q;

    unique case (state_q)
      ENG_IDLE: begin
        if (credit_pass) begin
          state_d         = ENG_SETTLE;
          settle_d        = '0;
          credit_settle_d = 1'b1;
        end
      end
      ENG_SLICE: begin
        if (slice_done_i) begin
          done_seen_d = 1'b1;
        end
        if (engine_free) begin
          state_d         = ENG_SETTLE;
          settle_d        = '0;
          credit_settle_d = 1'b0;
          owner_valid_d   = 1'b0;
        end
      end
      ENG_SETTLE: begin
        settle_d = settle_q + 1'b1;
        if (settle_q == SettleWidth'(SettleCycles - 1)) begin
          state_d = ENG_IDLE;
        end
      end
      default: state_d = ENG_IDLE;
    endcase

    // A candidate other than the old owner has settled values already, so it
    // is granted in the cycle the engine becomes free
    if (grant_fire) begin
      state_d            = ENG_SLICE;
      done_seen_d        = 1'b0;
      owner_valid_d      = 1'b1;
      owner_d            = chosen;
      grant_d.subch      = subch_id_t'(chosen);
      grant_d.job        = active_job[chosen];
      grant_d.new_job    = new_job[chosen];
      grant_d.cleanup    = dirty_i[chosen];
      grant_d.limit      = limit[chosen];
      stand_in_pointer_d = (chosen == index_t'(NumSubch - 1)) ? '0 : chosen + 1'b1;
      if (!use_fallback) begin
        pointer_d = stand_in_pointer_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= ENG_IDLE;
      settle_q           <= '0;
      credit_settle_q    <= 1'b0;
      done_seen_q        <= 1'b0;
      pointer_q          <= '0;
      stand_in_pointer_q <= '0;
      candidate_valid_q  <= 1'b0;
      candidate_q        <= '0;
      ready_q            <= '0;
      fallback_valid_q   <= 1'b0;
      fallback_q         <= '0;
      pass_q             <= 1'b0;
      start_q            <= 1'b0;
      grant_q            <= '0;
      owner_valid_q      <= 1'b0;
      owner_q            <= '0;
    end else begin
      state_q            <= state_d;
      settle_q           <= settle_d;
      credit_settle_q    <= credit_settle_d;
      done_seen_q        <= done_seen_d;
      pointer_q          <= pointer_d;
      stand_in_pointer_q <= stand_in_pointer_d;
      candidate_valid_q  <= candidate_valid_d;
      candidate_q        <= candidate_d;
      ready_q            <= mstr_ready_i;
      fallback_valid_q   <= fallback_valid_d;
      fallback_q         <= fallback_d;
      pass_q             <= pass_d;
      start_q            <= grant_fire;
      grant_q            <= grant_d;
      owner_valid_q      <= owner_valid_d;
      owner_q            <= owner_d;
    end
  end

  assign slice_start_o = start_q;
  assign slice_grant_o = grant_q;
  assign owner_valid_o = owner_valid_q;
  assign owner_o       = subch_id_t'(owner_q);
  assign next_valid_o  = owner_valid_q && next_valid[owner_q];
  assign next_job_o    = next_job[owner_q];

  always_comb begin
    next_candidate_o = '0;
    if (chosen_valid) begin
      next_candidate_o[chosen] = 1'b1;
    end
  end

  // Close bound of a stopped update window without its release and response
  // window, floor(8*(S + 2)/7) + 4 with S from the batch stop. The divide by
  // seven is a multiply by 9,363/65,536, exact for every S the build allows.
  logic [  CloseWidth-1:0] stop_span;
  logic [2*CloseWidth+1:0] stop_seventh;

  assign stop_span = CloseWidth'(StopBase) + CloseWidth'(glb_cfg_i.port_stall);
  assign stop_seventh = (2 * CloseWidth + 2)'(stop_span) * (2 * CloseWidth + 2)'(9363);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_close_q <= '0;
    end else begin
      stop_close_q <= stop_span + CloseWidth'(stop_seventh >> 16) + CloseWidth'(4);
    end
  end

  // Cycles of the owner's slice since its request rose
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (slice_start_o) begin
      elapsed_q <= '0;
    end else if (owner_valid_q && mstr_req_i[owner_q] && elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Another page with work, a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= 1'b0;
    end else begin
      others_q <= (wanting != '0);
    end
  end

  // Free cycles since the last slice ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_q <= '0;
    end else if (grant_fire) begin
      rest_q <= '0;
    end else if (state_q != ENG_SLICE && rest_q != '1) begin
      rest_q <= rest_q + 1'b1;
    end
  end

  // An overdue candidate may open its update window while another owner's
  // request is high and early enough that the window, stopped at the end of
  // the lift, closes by that slice's limit. It may also while the engine is
  // idle and no other subchannel is eligible, and the engine then waits for
  // it.
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      logic [NumSubch-1:0] others;
      logic [CloseWidth:0] close;
      others = eligible;
      others[s] = 1'b0;
      close = (CloseWidth + 1)'(stop_close_q) +
              (CloseWidth + 1)'(page_cfg_i[s].release_timeout) +
              (CloseWidth + 1)'(page_cfg_i[s].response_window);
      early[s] = owner_valid_q && (owner_q != index_t'(s)) && mstr_req_i[owner_q] &&
                 ((CloseWidth + 1)'(elapsed_q) + close < (CloseWidth + 1)'(grant_q.limit));
      alone[s] = (others == '0) && (state_q == ENG_IDLE);
      lift[s] = overdue_i[s] && !spent_q[s] && (early[s] || alone[s]);
    end
  end

  assign upd_hold_o = next_candidate_o & ~lift;

  // A window lifted early in another slice is waited for rather than stood
  // in for. One lifted request per turn, so that a controller that refuses it
  // costs a lone subchannel at most one acknowledge timeout before its grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lifted_q  <= '0;
      spent_q   <= '0;
      lift_up_q <= '0;
      upd_req_q <= '0;
    end else begin
      upd_req_q <= upd_req_i;
      lifted_q  <= next_candidate_o & ~grant & (lifted_q | (lift & early));
      lift_up_q <= next_candidate_o & ~grant & (lift_up_q | (lift & upd_req_i));
      spent_q   <= ~grant & ~fenced_i & (spent_q | (lift_up_q & upd_req_q & ~upd_req_i));
    end
  end

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)

`ifndef SYNTHESIS
  logic [NumSubch-1:0] owner_mask;
  logic [NumSubch-1:0] stray_busy_q;
  logic [NumSubch-1:0] stray_busy;
  logic candidate_eligible;

  assign candidate_eligible = glb_cfg_i.engine_enable && page_cfg_i[chosen].enable &&
                              !fenced_i[chosen] && mstr_ready_i[chosen] &&
                              (status_o[chosen].job_active || dirty_i[chosen]);

  always_comb begin
    owner_mask = '0;
    if (owner_valid_q) begin
      owner_mask[owner_q] = 1'b1;
    end
  end

  // An acknowledge outside the owner's handshake fences within a cycle
  assign stray_busy = mstr_busy_i & ~fenced_i & ~owner_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_busy_q <= '0;
    end else begin
      stray_busy_q <= stray_busy;
    end
  end

  `COC_ASSERT(one_owner_a, (stray_busy & stray_busy_q) == '0)
  `COC_ASSERT(owner_is_grant_a, owner_valid_q |-> owner_o == grant_q.subch)
  `COC_ASSERT(start_sets_owner_a, slice_start_o |-> owner_valid_o)
  `COC_ASSERT(grant_eligible_a, grant_fire |-> candidate_eligible)
  `COC_ASSERT(grant_limit_a, slice_start_o |-> slice_grant_o.limit <= SliceWidth'(SliceMaxCycles))
  `COC_ASSERT(grant_stable_a, owner_valid_q && !slice_start_o |-> $stable(grant_q))
  `COC_ASSERT(done_for_owner_a,
              slice_done_i |-> state_q == ENG_SLICE && slice_result_i.subch == owner_o)
  if (NumSubch < (1 << IndexWidth)) begin : g_range
    `COC_ASSERT(candidate_in_range_a, candidate_valid_q |-> candidate_q <= index_t'(NumSubch - 1))
    `COC_ASSERT(fallback_in_range_a, fallback_valid_q |-> fallback_q <= index_t'(NumSubch - 1))
  end
  `COC_ASSERT(announced_at_grant_a, grant_fire |-> next_candidate_o[chosen])
  `COC_ASSERT(
      pointer_past_grant_a,
      grant_fire && !use_fallback |=> pointer_q == ((owner_q == index_t'(NumSubch - 1)) ? '0 : owner_q + 1'b1))
  `COC_ASSERT(stand_in_keeps_pointer_a, grant_fire && use_fallback |=> $stable(pointer_q))
  // Jobs are taken inside a slice only while the owner's request is high
  `COC_ASSERT(
      chain_in_slice_a,
      chain_done_i || chain_start_i |-> state_q == ENG_SLICE && !done_seen_q && !slice_done_i && mstr_req_i[owner_q])
  `COC_ASSERT(chain_done_queued_a, chain_done_i |-> next_valid_o)
  `COC_COVER(credit_pass_c, credit_pass)
  `COC_COVER(direct_handoff_c, handoff && grant_fire)
  `COC_COVER(fallback_grant_c, grant_fire && use_fallback)
  `COC_COVER(early_stand_in_c, grant_fire && early_stand_in)
  `COC_COVER(credit_pass_blocked_c, credit_pass && candidate_valid_q)
`endif

endmodule
