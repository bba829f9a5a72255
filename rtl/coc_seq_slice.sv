// Slice state machine of the sequencer
//
// A slice loads the owner's context, runs a cleanup or the job's passes, each
// piece fit-checked against the limit, and ends with the write-back and the
// epilogue. When the job completes with room left, we ask the scheduler for
// the owner's next job and run its first pass in the same slice. That job
// leaves its queue only once its prologue has passed the fit check.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_slice
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CostWidth = 22,
  parameter int unsigned EndMargin = 16,
  // Width of the PORT_STALL field
  localparam int unsigned StallWidth = 10,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned IndexWidth = StepIndexWidth + 1,
  localparam int unsigned UsedWidth = SliceWidth + 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // verilator lint_off UNUSEDSIGNAL
  // Only the data timeout of the page is read here
  input  page_cfg_t [NumSubch-1:0] page_cfg_i,
  // verilator lint_on UNUSEDSIGNAL

  // Slice grant and window state
  input  logic slice_start_i,
  input  slice_grant_t slice_grant_i,
  input  logic [NumSubch-1:0] mstr_win_i,
  input  logic [NumSubch-1:0] mstr_live_i,
  input  logic [NumSubch-1:0] fenced_i,
  input  logic dly_drop_i,

  // Port stalls of the slice
  input  logic [StallWidth-1:0] port_stall_i,
  input  logic stall_i,
  output logic stall_fault_o,
  output logic stall_event_o,

  // Slice state
  output seq_state_e state_o,
  output seq_state_e state_next_o,
  output subch_id_t owner_o,
  output logic [SliceWidth-1:0] limit_o,
  output logic [UsedWidth-1:0] used_o,
  output job_t job_o,
  output logic new_job_o,
  output logic clean_o,
  output logic [CycleCountWidth-1:0] data_timeout_o,
  output logic slice_busy_o,
  output logic lost_o,
  output logic exec_en_o,
  output logic exec_done_o,
  output logic fit_ok_o,
  output logic ctx_save_o,

  // Job context and dirty record of the owner
  input  logic ctx_active_i,
  input  logic ctx_dirty_i,
  input  logic rec_all_i,
  input  logic rec_swept_i,
  input  dly_field_e rec_field_i,
  input  logic rec_mode_i,
  input  logic pair_valid_i,
  input  logic [IndexWidth-1:0] step_i,
  input  logic end_job_done_i,
  input  logic end_fail_i,
  input  logic end_cleanup_i,
  input  err_info_t end_err_i,

  // Next job of the owner from the scheduler
  input  logic next_valid_i,
  input  job_t next_job_i,
  output logic chain_done_o,
  output logic chain_start_o,

  // Kind and rank order
  input  train_kind_e cur_kind_i,
  input  logic first_found_i,
  input  logic next_found_i,
  input  logic clean_last_i,

  // Table scan and fetch
  output logic scan_start_o,
  input  logic scan_busy_i,
  input  logic [IndexWidth-1:0] pro_end_i,
  input  logic [IndexWidth-1:0] epi_start_i,
  input  logic [IndexWidth-1:0] epi_end_i,
  input  logic [CostWidth-1:0] pro_cost_i,
  input  logic [CostWidth-1:0] epi_cost_i,
  output logic fetch_start_o,
  output logic [IndexWidth-1:0] fetch_first_o,
  output logic [IndexWidth-1:0] fetch_end_o,
  input  logic entry_valid_i,
  input  step_entry_t entry_i,
  output logic entry_pop_o,
  input  logic fetch_idle_i,

  // Command issue
  input  logic cmd_req_ready_i,
  input  logic cmd_idle_i,
  input  logic mrr_timeout_i,
  output logic cmd_flush_o,

  // Shadow reads and delay write walks
  output logic shadow_start_o,
  input  logic shadow_busy_i,
  output logic walk_start_o,
  output dly_op_e walk_op_o,
  output dly_field_e walk_field_o,
  output logic walk_follow_o,
  output logic walk_replay_o,
  output logic walk_flush_o,
  input  logic walk_idle_i,

  // Sweep
  output logic sweep_start_o,
  input  logic sweep_busy_i,
  input  logic sweep_eye_idle_i,
  input  logic sweep_done_i,
  input  logic sweep_yield_i,
  input  logic sweep_fail_i,
  input  dly_field_e sweep_field_i,
  input  logic sweep_walk_start_i,
  input  dly_op_e sweep_walk_op_i,
  input  logic sweep_walk_follow_i,

  // Vref restore of the two-dimensional kinds
  input  logic vref_end_need_i,
  input  logic vref_clean_need_i,
  input  logic [CostWidth-1:0] vref_cost_i,
  input  logic vref_busy_i,
  output logic vref_start_o,

  // Slice end
  output logic slice_done_o,
  output slice_result_t slice_result_o,
  output logic [NumSubch-1:0] mstr_release_o,
  output logic [NumSubch-1:0] fence_o,
  output err_info_t fence_err_o,
  output logic engine_idle_o
);

  // A new kind or rank scans its table and reads the rank's shadow words
  // before its prologue check, so it starts only with room for both
  localparam int unsigned PassStartCost = StepsPerKind + 2 * NumNibbles + 8 + EndMargin;
  // A next job first passes the job-end and hand-off states
  localparam int unsigned ChainStartCost = PassStartCost + 2;
  // A prologue check also pays for the cycles up to the next check, which no
  // entry cost holds: the fetch latency of the prologue, and the fetch and
  // decode of the first body entry (two for a Vref kind) with the sweep's
  // cost stages. Without them a first code step that does not fit leaves an
  // exit that ends past the limit.
  localparam int unsigned BodyStartCost = 8;
  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam logic [IndexWidth-1:0] TableEnd = IndexWidth'(StepsPerKind);
  localparam logic [CostWidth-1:0] PerBitWrites = CostWidth'(NumBits);
  localparam logic [CostWidth-1:0] PerNibbleWrites = CostWidth'(NumNibbles);
  // A pair replay is at most five writes at half the port, then their landing
  localparam logic [CostWidth-1:0] PairReplayCost = CostWidth'(2 * PairLanes + 8);

  function automatic logic [CostWidth-1:0] writeback_cost(logic swept, dly_field_e field);
    if (!swept) begin
      writeback_cost = '0;
    end else if (field == DLY_RD_DQ || field == DLY_WR_DQ) begin
      writeback_cost = PerBitWrites << 1;
    end else if (field == DLY_GATE_COARSE || field == DLY_GATE_FINE) begin
      writeback_cost = PerNibbleWrites << 2;
    end else begin
      writeback_cost = PerNibbleWrites << 1;
    end
  endfunction

  // Slice
  seq_state_e state_q, state_d;
  subch_id_t owner_q;
  logic [SubchIndexWidth-1:0] owner_index;
  logic [SliceWidth-1:0] limit_q;
  logic [UsedWidth-1:0] used_q;
  logic win_seen_q;
  logic released_q;
  job_t job_q;
  logic new_job_q;
  logic cleanup_req_q;
  logic clean_q;
  logic [CycleCountWidth-1:0] data_timeout_q;
  logic [CostWidth:0] need_q;
  logic scanned_q;
  train_kind_e scanned_kind_q;
  logic clean_vref_q;
  logic [StallWidth-1:0] stall_limit_q;
  logic [StallWidth:0] stall_count_q;
  logic stall_fault_q;
  logic chain_pending_q;

  // Slice end
  logic slice_done_q;
  slice_result_t slice_result_q;
  logic [NumSubch-1:0] release_q;
  logic [NumSubch-1:0] fence_q;
  err_info_t fence_err_q;

  // Slice control
  logic owner_live;
  logic slice_busy;
  logic stall_fault;
  logic lost;
  logic exec_en;
  logic exec_pop;
  logic exec_done;
  logic fit_ok;
  logic start_fits;
  logic chain_fits;
  logic end_settled;
  logic chain_done;
  logic chain_start;
  logic [CostWidth-1:0] entry_cost;
  logic scan_start;
  logic shadow_start;
  logic fetch_start;
  logic [IndexWidth-1:0] fetch_first;
  logic [IndexWidth-1:0] fetch_end;
  logic sweep_start;
  logic walk_start;
  dly_op_e walk_op;
  dly_field_e walk_field;
  logic walk_follow;
  logic walk_replay;
  logic entry_pop;
  logic ctx_save;
  logic vref_restore_start;
  // verilator lint_off UNUSEDSIGNAL
  // Views of the body entry, only the wait is needed here
  step_wait_t entry_args;
  // verilator lint_on UNUSEDSIGNAL

  assign owner_index = SubchIndexWidth'(owner_q);

  assign owner_live = mstr_win_i[owner_index] && mstr_live_i[owner_index];
  assign slice_busy = !(state_q inside {ST_IDLE, ST_ABANDON});

  // Port stalls past the limit latched at the grant fence the owner. The
  // command or write on offer is withdrawn in the same cycle, and the slice
  // ends as a lost window once the fence is seen.
  assign stall_fault = slice_busy && owner_live &&
                       (stall_count_q > (StallWidth + 1)'(stall_limit_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_limit_q <= '0;
      stall_count_q <= '0;
      stall_fault_q <= 1'b0;
    end else begin
      stall_fault_q <= stall_fault;
      if (state_q == ST_IDLE && slice_start_i) begin
        stall_limit_q <= port_stall_i;
        stall_count_q <= '0;
      end else if (slice_busy && stall_i &&
                   stall_count_q <= (StallWidth + 1)'(stall_limit_q)) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
    end
  end

  assign stall_fault_o = stall_fault;
  assign stall_event_o = stall_fault && !stall_fault_q;

  // A window is lost when it falls, when the owner is fenced, or when a
  // delay write is dropped, whichever is seen first
  assign lost = slice_busy && (fenced_i[owner_index] || dly_drop_i || (win_seen_q && !owner_live));

  assign exec_en = state_q inside {ST_PRO_RUN, ST_BODY_RUN, ST_PASS_EPI, ST_END_RUN, ST_CLEAN_RUN};
  assign exec_pop = exec_en && entry_valid_i && cmd_req_ready_i;
  assign exec_done = fetch_idle_i && cmd_idle_i;

  assign fit_ok = ((CostWidth + 1)'(used_q) + need_q) <= (CostWidth + 1)'(limit_q);
  assign start_fits = (int'(used_q) + PassStartCost) <= int'(limit_q);
  assign chain_fits = (int'(used_q) + ChainStartCost) <= int'(limit_q);

  // Everything of the job has landed, as at the slice end
  assign end_settled = exec_done && walk_idle_i && sweep_eye_idle_i && !sweep_busy_i && win_seen_q;

  assign entry_args = step_wait_t'(entry_i.args);
  // An MRR holds the next entry until its data is in, for up to the data timeout
  always_comb begin
    unique case (entry_i.op)
      OP_MRW, OP_CMD, OP_WAIT: entry_cost = CostWidth'(entry_args.wait_cycles) + 1'b1;
      OP_MRR: entry_cost = CostWidth'(entry_args.wait_cycles) + CostWidth'(data_timeout_q) + 1'b1;
      default: entry_cost = CostWidth'(1);
    endcase
  end

  // Slice state machine
  always_comb begin
    state_d = state_q;
    scan_start = 1'b0;
    shadow_start = 1'b0;
    fetch_start = 1'b0;
    fetch_first = '0;
    fetch_end = '0;
    sweep_start = 1'b0;
    walk_start = 1'b0;
    walk_op = DLY_OP_RESTORE;
    walk_field = rec_field_i;
    walk_follow = 1'b0;
    walk_replay = 1'b0;
    entry_pop = exec_pop;
    ctx_save = 1'b0;
    vref_restore_start = 1'b0;
    chain_done = 1'b0;
    chain_start = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (slice_start_i) begin
          state_d = ST_LOAD;
        end
      end
      ST_LOAD: begin
        // An empty fetch clears entries left over from an abandoned slice
        fetch_start = 1'b1;
        if (cleanup_req_q || ctx_dirty_i) begin
          state_d = ST_CLEAN_BEGIN;
        end else if (new_job_q || !ctx_active_i) begin
          state_d = first_found_i ? ST_PASS_BEGIN : ST_JOB_END;
        end else begin
          state_d = ST_PASS_BEGIN;
        end
      end

      // Cleanup of the dirty record
      ST_CLEAN_BEGIN: begin
        scan_start = !(scanned_q && scanned_kind_q == cur_kind_i);
        shadow_start = rec_swept_i;
        state_d = ST_CLEAN_SCAN;
      end
      ST_CLEAN_SCAN: begin
        if (!scan_busy_i && !shadow_busy_i && win_seen_q) begin
          state_d = ST_CLEAN_CHECK;
        end
      end
      // The piece was fit-checked whole before its Vref part, so the check is
      // not repeated on the way back, or the piece could split across slices
      ST_CLEAN_CHECK: begin
        if (!fit_ok && !clean_vref_q) begin
          state_d = ST_DRAIN;
        end else if (vref_clean_need_i) begin
          vref_restore_start = 1'b1;
          state_d = ST_CLEAN_VREF;
        end else if (pair_valid_i) begin
          walk_start = 1'b1;
          walk_replay = 1'b1;
          state_d = ST_CLEAN_PAIR;
        end else begin
          walk_start = rec_swept_i;
          fetch_start = 1'b1;
          fetch_first = epi_start_i;
          fetch_end = (rec_mode_i || rec_all_i) ? epi_end_i : epi_start_i;
          state_d = ST_CLEAN_RUN;
        end
      end

      ST_CLEAN_VREF: begin
        if (!vref_busy_i) begin
          state_d = ST_CLEAN_CHECK;
        end
      end

      // A split pair is rolled forward before the swept field is restored
      ST_CLEAN_PAIR: begin
        if (walk_idle_i) begin
          walk_start = rec_swept_i;
          fetch_start = 1'b1;
          fetch_first = epi_start_i;
          fetch_end = (rec_mode_i || rec_all_i) ? epi_end_i : epi_start_i;
          state_d = ST_CLEAN_RUN;
        end
      end
      ST_CLEAN_RUN: begin
        if (exec_done && walk_idle_i) begin
          state_d = (rec_all_i && !clean_last_i && start_fits) ? ST_CLEAN_BEGIN : ST_DRAIN;
        end
      end

      // Prologue of a kind and rank
      ST_PASS_BEGIN: begin
        scan_start = !(scanned_q && scanned_kind_q == cur_kind_i);
        shadow_start = 1'b1;
        state_d = ST_PASS_SCAN;
      end
      ST_PASS_SCAN: begin
        if (!scan_busy_i && !shadow_busy_i && win_seen_q) begin
          state_d = ST_PRO_CHECK;
        end
      end
      ST_PRO_CHECK: begin
        if (fit_ok) begin
          fetch_start = 1'b1;
          fetch_first = '0;
          fetch_end = pro_end_i;
          chain_start = chain_pending_q;
          state_d = ST_PRO_RUN;
        end else begin
          state_d = ST_END;
        end
      end
      ST_PRO_RUN: begin
        if (mrr_timeout_i) begin
          state_d = ST_END;
        end else if (exec_done) begin
          state_d = ST_BODY_FETCH;
        end
      end

      // Sweep entries and other body entries
      ST_BODY_FETCH: begin
        fetch_start = 1'b1;
        if (step_i >= TableEnd) begin
          fetch_first = epi_start_i;
          fetch_end = epi_end_i;
          state_d = ST_PASS_EPI;
        end else begin
          fetch_first = step_i;
          fetch_end = step_i + 1'b1;
          state_d = ST_BODY_DECODE;
        end
      end
      ST_BODY_DECODE: begin
        if (entry_valid_i) begin
          unique case (entry_i.op)
            OP_SWEEP: begin
              entry_pop = 1'b1;
              sweep_start = 1'b1;
              state_d = ST_SWEEP;
            end
            OP_EPILOGUE, OP_END: begin
              fetch_start = 1'b1;
              fetch_first = epi_start_i;
              fetch_end = epi_end_i;
              state_d = ST_PASS_EPI;
            end
            // Vref rows come with the 2D kinds, the entry_i is passed over here
            OP_VREF: begin
              entry_pop = 1'b1;
              state_d   = ST_BODY_FETCH;
            end
            default: state_d = ST_BODY_CHECK;
          endcase
        end
      end
      ST_BODY_CHECK: begin
        state_d = fit_ok ? ST_BODY_RUN : ST_END;
      end
      ST_BODY_RUN: begin
        if (mrr_timeout_i) begin
          state_d = ST_END;
        end else if (exec_done) begin
          state_d = ST_BODY_FETCH;
        end
      end
      ST_SWEEP: begin
        walk_start = sweep_walk_start_i;
        walk_op = sweep_walk_op_i;
        walk_follow = sweep_walk_follow_i;
        walk_field = sweep_field_i;
        if (sweep_done_i) begin
          state_d = ST_BODY_FETCH;
        end else if (sweep_yield_i || sweep_fail_i) begin
          state_d = ST_END;
        end
      end

      // Epilogue of a kind and rank, then the next one
      ST_PASS_EPI: begin
        if (exec_done && walk_idle_i) begin
          if (end_fail_i) begin
            state_d = ST_DRAIN;
          end else if (next_found_i) begin
            state_d = start_fits ? ST_PASS_BEGIN : ST_DRAIN;
          end else begin
            state_d = ST_JOB_END;
          end
        end
      end

      // Job complete: report it and try the next queued job, or end the slice
      ST_JOB_END: begin
        if (end_settled) begin
          if (!end_fail_i && next_valid_i && chain_fits) begin
            chain_done = 1'b1;
            state_d = ST_CHAIN;
          end else begin
            state_d = ST_DRAIN;
          end
        end
      end
      // The order unit sees the next job from here. A job with nothing to run
      // in this build leaves its queue and completes at once.
      ST_CHAIN: begin
        if (first_found_i) begin
          state_d = ST_PASS_BEGIN;
        end else begin
          chain_start = 1'b1;
          state_d = ST_JOB_END;
        end
      end

      // Slice end: write-back and epilogue together, then drain
      // The Vref goes back first, so that its MRW comes before the epilogue
      ST_END: begin
        if (vref_end_need_i) begin
          vref_restore_start = 1'b1;
          state_d = ST_END_VREF;
        end else begin
          walk_start = rec_swept_i;
          fetch_start = 1'b1;
          fetch_first = epi_start_i;
          fetch_end = rec_mode_i ? epi_end_i : epi_start_i;
          state_d = ST_END_RUN;
        end
      end
      ST_END_VREF: begin
        if (!vref_busy_i) begin
          state_d = ST_END;
        end
      end
      ST_END_RUN: begin
        if (exec_done && walk_idle_i) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (exec_done && walk_idle_i && sweep_eye_idle_i && !sweep_busy_i && win_seen_q) begin
          ctx_save = 1'b1;
          state_d  = ST_IDLE;
        end
      end
      ST_ABANDON: begin
        if (walk_idle_i && sweep_eye_idle_i) begin
          ctx_save = 1'b1;
          state_d  = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase

    if (lost) begin
      state_d = ST_ABANDON;
      scan_start = 1'b0;
      shadow_start = 1'b0;
      fetch_start = 1'b0;
      sweep_start = 1'b0;
      walk_start = 1'b0;
      walk_replay = 1'b0;
      ctx_save = 1'b0;
      vref_restore_start = 1'b0;
      chain_done = 1'b0;
      chain_start = 1'b0;
    end
  end

  assign cmd_flush_o  = lost || (state_q == ST_IDLE);
  assign walk_flush_o = lost;

  // Slice registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      owner_q <= '0;
      limit_q <= '0;
      used_q <= '0;
      win_seen_q <= 1'b0;
      released_q <= 1'b0;
      job_q <= '0;
      new_job_q <= 1'b0;
      cleanup_req_q <= 1'b0;
      clean_q <= 1'b0;
      data_timeout_q <= '0;
      need_q <= '0;
      scanned_q <= 1'b0;
      scanned_kind_q <= KIND_WR_LEVEL;
      clean_vref_q <= 1'b0;
      chain_pending_q <= 1'b0;
    end else begin
      state_q <= state_d;

      // A tried job that fails its prologue check stays queued
      if (chain_done) begin
        job_q <= next_job_i;
        chain_pending_q <= 1'b1;
      end
      if (chain_start || state_q == ST_PRO_CHECK || lost || slice_start_i) begin
        chain_pending_q <= 1'b0;
      end

      if (state_q == ST_IDLE) begin
        if (slice_start_i) begin
          owner_q <= slice_grant_i.subch;
          limit_q <= slice_grant_i.limit;
          job_q <= slice_grant_i.job;
          new_job_q <= slice_grant_i.new_job;
          cleanup_req_q <= slice_grant_i.cleanup;
          used_q <= '0;
          win_seen_q <= 1'b0;
          released_q <= 1'b0;
          scanned_q <= 1'b0;
        end
      end else if (used_q != '1) begin
        used_q <= used_q + 1'b1;
      end

      if (slice_busy && owner_live) begin
        win_seen_q <= 1'b1;
      end
      if (ctx_save && state_q == ST_DRAIN) begin
        released_q <= 1'b1;
      end

      if (state_q == ST_LOAD) begin
        clean_q <= (state_d == ST_CLEAN_BEGIN);
        data_timeout_q <= page_cfg_i[owner_index].data_timeout;
      end

      if (scan_start) begin
        scanned_q <= 1'b1;
        scanned_kind_q <= cur_kind_i;
      end

      if (state_q == ST_CLEAN_BEGIN) begin
        clean_vref_q <= 1'b0;
      end else if (state_q == ST_CLEAN_VREF) begin
        clean_vref_q <= 1'b1;
      end

      // Cost of the next piece of work with the slice end behind it
      unique case (state_q)
        ST_CLEAN_SCAN: begin
          need_q <= (CostWidth + 1)'((rec_mode_i || rec_all_i) ? epi_cost_i : '0) +
                    (CostWidth + 1)'(writeback_cost(rec_swept_i, rec_field_i) + EndMargin) +
              (CostWidth + 1)'(pair_valid_i ? PairReplayCost : '0) +
              (CostWidth + 1)'(vref_clean_need_i ? vref_cost_i : '0);
        end
        ST_PASS_SCAN: begin
          need_q <= (CostWidth + 1)'(pro_cost_i) + (CostWidth + 1)'(epi_cost_i) +
                    (CostWidth + 1)'(EndMargin + BodyStartCost);
        end
        ST_BODY_DECODE: begin
          need_q <= (CostWidth + 1)'(entry_cost) + (CostWidth + 1)'(epi_cost_i) +
                    (CostWidth + 1)'(writeback_cost(rec_swept_i, rec_field_i) + EndMargin);
        end
        default: ;
      endcase
    end
  end

  // Slice end outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_done_q <= 1'b0;
      slice_result_q <= '0;
      release_q <= '0;
      fence_q <= '0;
      fence_err_q <= '0;
    end else begin
      slice_done_q <= 1'b0;
      release_q <= '0;
      fence_q <= '0;
      if (ctx_save) begin
        slice_done_q <= 1'b1;
        slice_result_q <= '0;
        slice_result_q.subch <= owner_q;
        if (state_q == ST_ABANDON) begin
          slice_result_q.window_lost <= 1'b1;
        end else begin
          release_q[owner_index] <= 1'b1;
          slice_result_q.job_done <= end_job_done_i;
          slice_result_q.job_failed <= end_fail_i;
          slice_result_q.cleanup_done <= end_cleanup_i;
          slice_result_q.err <= end_err_i;
          if (end_fail_i) begin
            fence_q[owner_index] <= 1'b1;
            fence_err_q <= end_err_i;
          end
        end
      end
    end
  end

  assign slice_done_o = slice_done_q;
  assign slice_result_o = slice_result_q;
  assign mstr_release_o = release_q;
  assign fence_o = fence_q;
  assign fence_err_o = fence_err_q;
  assign chain_done_o = chain_done;
  assign chain_start_o = chain_start;
  assign engine_idle_o = (state_q == ST_IDLE);

  assign state_o = state_q;
  assign state_next_o = state_d;
  assign owner_o = owner_q;
  assign limit_o = limit_q;
  assign used_o = used_q;
  assign job_o = job_q;
  assign new_job_o = new_job_q;
  assign clean_o = clean_q;
  assign data_timeout_o = data_timeout_q;
  assign slice_busy_o = slice_busy;
  assign lost_o = lost;
  assign exec_en_o = exec_en;
  assign exec_done_o = exec_done;
  assign fit_ok_o = fit_ok;
  assign ctx_save_o = ctx_save;
  assign scan_start_o = scan_start;
  assign shadow_start_o = shadow_start;
  assign fetch_start_o = fetch_start;
  assign fetch_first_o = fetch_first;
  assign fetch_end_o = fetch_end;
  assign entry_pop_o = entry_pop;
  assign sweep_start_o = sweep_start;
  assign walk_start_o = walk_start;
  assign walk_op_o = walk_op;
  assign walk_field_o = walk_field;
  assign walk_follow_o = walk_follow;
  assign walk_replay_o = walk_replay;
  assign vref_start_o = vref_restore_start;

  // Assertions
  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)

  // A slice overruns its limit by at most its counted stall cycles, which the
  // handshake unit bounds, so the overrun is a cover here
  `COC_COVER(limit_overrun_c, slice_busy && !released_q && (used_q > UsedWidth'(limit_q)))
  `COC_COVER(stall_fault_c, stall_event_o)

  // The release pulse leaves by rise + limit - 1 plus the counted stall cycles
  `COC_ASSERT(release_by_limit_a,
              ctx_save && state_q == ST_DRAIN && win_seen_q
              |-> (UsedWidth + 2)'(used_q) + (UsedWidth + 2)'(2) <=
                  (UsedWidth + 2)'(limit_q) + (UsedWidth + 2)'(stall_count_q))

  // A next job is tried only in a live window with room for its pass start,
  // and leaves its queue once, after its prologue check or as an empty job
  `COC_ASSERT(chain_done_room_a,
              chain_done_o |-> state_q == ST_JOB_END && owner_live && next_valid_i &&
                               (int'(used_q) + ChainStartCost) <= int'(limit_q))
  `COC_ASSERT(chain_start_once_a, chain_start_o |-> chain_pending_q && owner_live)
  `COC_ASSERT(chain_start_fits_a,
              chain_start_o |-> (state_q == ST_PRO_CHECK && fit_ok) ||
                                (state_q == ST_CHAIN && !first_found_i))
  `COC_ASSERT(chain_done_alone_a, chain_done_o |-> !chain_pending_q)
  `COC_ASSERT(chain_not_clean_a, chain_done_o || chain_start_o |-> !clean_q)
  `COC_COVER(chain_done_c, chain_done_o)
  `COC_COVER(chain_misfit_c, chain_pending_q && state_q == ST_PRO_CHECK && !fit_ok)
  `COC_COVER(chain_empty_c, chain_start_o && state_q == ST_CHAIN)

  `COC_ASSERT(start_when_idle_a, slice_start_i |-> state_q == ST_IDLE)
  `COC_ASSERT(release_owner_a, mstr_release_o != '0 |-> mstr_release_o == (NumSubch'(1) << owner_q))
  `COC_ASSERT(done_with_release_a,
              slice_done_o && !slice_result_o.window_lost |-> mstr_release_o != '0)
  `COC_ASSERT(fence_with_fail_a, fence_o != '0 |-> slice_done_o && slice_result_o.job_failed)
  `COC_ASSERT(load_after_start_a, state_q == ST_LOAD |-> $past(state_q) == ST_IDLE)
  `COC_ASSERT_KNOWN(slice_done_known_a, slice_done_o)
  `COC_ASSERT_KNOWN(release_known_a, mstr_release_o)
  `COC_ASSERT_KNOWN(fence_known_a, fence_o)
  `COC_ASSERT_KNOWN(engine_idle_known_a, engine_idle_o)

endmodule
