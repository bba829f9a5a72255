// Sequencer of Cochin-PHY
//
// Runs the training kinds of the owner's job inside its slice: for each kind
// and rank the table's prologue, the sweep entries and the epilogue. We resume
// where the last slice stopped, check before every piece of work that it and
// the slice end still fit in the limit, and at the slice end restore the swept
// field from the shadow, run the epilogue and release. A lost window abandons
// the slice at once and leaves the dirty record for a cleanup window.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
// The engine enable is applied by the scheduler, so no global field is read
// here and glb_cfg_i stays unused.
// verilator lint_off UNUSEDSIGNAL
module coc_seq
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  glb_cfg_t glb_cfg_i,
  input  page_cfg_t [NumSubch-1:0] page_cfg_i,

  // Slice grant and window state
  input  logic slice_start_i,
  input  slice_grant_t slice_grant_i,
  input  logic [NumSubch-1:0] mstr_win_i,
  input  logic [NumSubch-1:0] mstr_live_i,
  input  logic [NumSubch-1:0] fenced_i,
  output logic slice_done_o,
  output slice_result_t slice_result_o,
  output logic [NumSubch-1:0] mstr_release_o,
  output logic [NumSubch-1:0] fence_o,
  output err_info_t fence_err_o,

  // Tables
  output logic step_rd_req_o,
  output logic [StepAddrWidth-1:0] step_rd_addr_o,
  input  step_entry_t step_rd_data_i,
  input  mr_entry_t [MrTableDepth-1:0] mr_table_i,

  // Command port, valid already gated by the owner's live acknowledge
  output logic cmd_valid_o,
  input  logic cmd_ready_i,
  output cmd_t cmd_o,

  // Compare unit
  output logic cmp_start_o,
  output cmp_step_t cmp_step_o,
  input  logic cmp_done_i,
  input  logic [NumBits-1:0] cmp_pass_i,
  input  logic cmp_timeout_i,
  output logic mrr_start_o,
  input  logic mrr_valid_i,
  input  logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data_i,

  // Eye unit
  output logic eye_valid_o,
  output eye_cmd_t eye_cmd_o,
  output logic [NumBits-1:0] eye_pass_o,
  input  logic eye_ready_i,
  input  logic eye_result_valid_i,
  input  eye_result_t eye_result_i,
  input  logic eye_done_i,

  // Delay writes and shadow reads through coc_dly
  output logic dly_valid_o,
  output dly_req_t dly_req_o,
  input  logic dly_ready_i,
  input  logic dly_done_i,
  input  logic dly_drop_i,
  output logic shadow_rd_req_o,
  output shadow_addr_t shadow_rd_addr_o,
  input  logic shadow_rd_gnt_i,
  input  logic shadow_rd_valid_i,
  input  shadow_word_t shadow_rd_data_i,

  // Oscillator counts and job ends for coc_track
  output logic osc_valid_o,
  output osc_tag_t osc_tag_o,
  output logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_o,
  output logic [NumSubch-1:0] job_end_o,

  output logic engine_idle_o,
  output logic [NumSubch-1:0] dirty_o,
  output seq_status_t [NumSubch-1:0] status_o
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned CostWidth = 22;
  localparam int unsigned IndexWidth = StepIndexWidth + 1;
  localparam int unsigned UsedWidth = SliceWidth + 1;
  // Cycles of a slice end beyond the costed writes and entries: table fetch
  // fill, delay-port completion latency and the release
  localparam int unsigned EndMargin = 16;
  // A new kind or rank scans its table and reads the rank's shadow words
  // before its prologue check, so it starts only with room for both
  localparam int unsigned PassStartCost = StepsPerKind + 2 * NumNibbles + 8 + EndMargin;
  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam logic [IndexWidth-1:0] TableEnd = IndexWidth'(StepsPerKind);
  localparam logic [CostWidth-1:0] PerBitWrites = CostWidth'(NumBits);
  localparam logic [CostWidth-1:0] PerNibbleWrites = CostWidth'(NumNibbles);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_CLEAN_BEGIN,
    ST_CLEAN_SCAN,
    ST_CLEAN_CHECK,
    ST_CLEAN_RUN,
    ST_PASS_BEGIN,
    ST_PASS_SCAN,
    ST_PRO_CHECK,
    ST_PRO_RUN,
    ST_BODY_FETCH,
    ST_BODY_DECODE,
    ST_BODY_CHECK,
    ST_BODY_RUN,
    ST_SWEEP,
    ST_PASS_EPI,
    ST_END,
    ST_END_RUN,
    ST_DRAIN,
    ST_ABANDON
  } seq_state_e;

  // Per-kind behaviour of the shared sweep machinery
  typedef struct packed {
    cmp_src_e source;
    logic transition_search;
    logic osc_baseline;
  } kind_info_t;

  function automatic kind_info_t kind_info(train_kind_e kind);
    kind_info = '{source: CMP_SRC_READ, transition_search: 1'b0, osc_baseline: 1'b0};
    unique case (kind)
      KIND_WR_LEVEL:
      kind_info = '{source: CMP_SRC_WLFB, transition_search: 1'b1, osc_baseline: 1'b1};
      KIND_RD_GATE:
      kind_info = '{source: CMP_SRC_GATE, transition_search: 1'b1, osc_baseline: 1'b0};
      KIND_WR_CENTER, KIND_WR_VREF: kind_info.osc_baseline = 1'b1;
      default: ;
    endcase
  endfunction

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
  // verilator lint_off UNUSEDSIGNAL
  // The class does not change what the sequencer does
  job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic new_job_q;
  logic cleanup_req_q;
  logic clean_q;
  logic [CycleCountWidth-1:0] data_timeout_q;
  logic [CostWidth:0] need_q;
  logic scanned_q;
  train_kind_e scanned_kind_q;

  // Job context of the owner
  logic active_q;
  train_kind_e kind_q;
  rank_id_t rank_q;
  logic [IndexWidth-1:0] step_q;
  logic [CodeWidth:0] code_q;
  logic sweep_q;
  logic base_valid_q;

  // Dirty record of the owner
  logic rec_all_q;
  train_kind_e rec_kind_q;
  rank_id_t rec_rank_q;
  logic rec_swept_q;
  dly_field_e rec_field_q;
  logic rec_mode_q;

  // Slice end
  logic end_job_done_q;
  logic end_fail_q;
  logic end_cleanup_q;
  err_info_t end_err_q;
  logic slice_done_q;
  slice_result_t slice_result_q;
  logic [NumSubch-1:0] release_q;
  logic [NumSubch-1:0] fence_q;
  err_info_t fence_err_q;
  logic [NumSubch-1:0] job_end_q;

  // Context view
  logic ctx_active;
  train_kind_e ctx_kind;
  rank_id_t ctx_rank;
  logic [IndexWidth-1:0] ctx_step;
  logic [CodeWidth:0] ctx_code;
  logic ctx_sweep;
  logic ctx_base_valid;
  logic [NumNibbles-1:0][CodeWidth-1:0] ctx_base_rd_dqs;
  logic [NumNibbles-1:0][CodeWidth-1:0] ctx_base_wr_dqs;
  logic ctx_rec_all;
  train_kind_e ctx_rec_kind;
  rank_id_t ctx_rec_rank;
  logic ctx_rec_swept;
  dly_field_e ctx_rec_field;
  logic ctx_rec_mode;
  logic ctx_save;

  // Table
  logic scan_start;
  logic scan_busy;
  logic [IndexWidth-1:0] pro_end;
  logic [IndexWidth-1:0] epi_start;
  logic [IndexWidth-1:0] epi_end;
  logic [CostWidth-1:0] pro_cost;
  logic [CostWidth-1:0] epi_cost;
  logic fetch_start;
  logic [IndexWidth-1:0] fetch_first;
  logic [IndexWidth-1:0] fetch_end;
  logic entry_valid;
  step_entry_t entry;
  logic entry_pop;
  logic fetch_idle;

  // Command issue
  logic cmd_req_valid;
  step_entry_t cmd_req_entry;
  logic cmd_req_burst;
  logic [ColumnWidth-1:0] cmd_req_column;
  logic cmd_req_ready;
  logic cmd_idle;
  logic mrr_timeout;
  logic cmd_flush;

  // Delay writes
  logic shadow_start;
  logic shadow_busy;
  logic base_write;
  nibble_id_t base_nibble;
  logic [CodeWidth-1:0] base_rd_dqs;
  logic [CodeWidth-1:0] base_wr_dqs;
  logic result_clear;
  logic result_capture;
  logic walk_start;
  dly_op_e walk_op;
  dly_field_e walk_field;
  logic walk_follow;
  logic walk_idle;
  logic walk_flush;
  logic empty_found;
  logic empty_dead;
  nibble_id_t empty_nibble;
  bit_id_t empty_bit;

  // Sweep
  logic sweep_start;
  logic sweep_busy;
  logic sweep_step_open;
  logic sweep_eye_idle;
  logic sweep_done;
  logic sweep_yield;
  logic sweep_fail;
  err_cause_e sweep_fail_cause;
  dly_field_e sweep_field;
  logic [CodeWidth:0] sweep_code;
  logic sweep_walk_start;
  dly_op_e sweep_walk_op;
  logic sweep_walk_follow;
  logic [CodeWidth-1:0] sweep_walk_code;
  logic burst_valid;
  step_entry_t burst_entry;
  logic [ColumnWidth-1:0] burst_column;

  // Slice control
  train_kind_e cur_kind;
  rank_id_t cur_rank;
  kind_info_t cur_info;
  logic owner_live;
  logic slice_busy;
  logic lost;
  logic exec_en;
  logic exec_pop;
  logic exec_done;
  logic fit_ok;
  logic start_fits;
  logic [NumRanks-1:0] rank_mask;
  logic first_found;
  train_kind_e first_kind;
  rank_id_t first_rank;
  logic next_found;
  train_kind_e next_kind;
  rank_id_t next_rank;
  logic clean_last;
  train_kind_e clean_next_kind;
  rank_id_t clean_next_rank;
  logic [CostWidth-1:0] entry_cost;
  // verilator lint_off UNUSEDSIGNAL
  // Views of the body entry, only the wait and the swept field are needed here
  step_wait_t entry_args;
  step_sweep_t entry_sweep;
  // verilator lint_on UNUSEDSIGNAL

  assign owner_index = SubchIndexWidth'(owner_q);
  assign cur_kind = clean_q ? rec_kind_q : kind_q;
  assign cur_rank = clean_q ? rec_rank_q : rank_q;
  assign cur_info = kind_info(cur_kind);
  assign owner_live = mstr_win_i[owner_index] && mstr_live_i[owner_index];
  assign slice_busy = !(state_q inside {ST_IDLE, ST_ABANDON});

  // A window is lost when it falls, when the owner is fenced, or when a
  // delay write is dropped, whichever is seen first
  assign lost = slice_busy && (fenced_i[owner_index] || dly_drop_i || (win_seen_q && !owner_live));

  assign exec_en = state_q inside {ST_PRO_RUN, ST_BODY_RUN, ST_PASS_EPI, ST_END_RUN, ST_CLEAN_RUN};
  assign exec_pop = exec_en && entry_valid && cmd_req_ready;
  assign exec_done = fetch_idle && cmd_idle;

  assign fit_ok = ((CostWidth + 1)'(used_q) + need_q) <= (CostWidth + 1)'(limit_q);
  assign start_fits = (int'(used_q) + PassStartCost) <= int'(limit_q);

  assign entry_args = step_wait_t'(entry.args);
  assign entry_sweep = step_sweep_t'(entry.args);
  assign entry_cost = (entry.op inside {OP_MRW, OP_MRR, OP_CMD, OP_WAIT}) ?
                      CostWidth'(entry_args.wait_cycles) + 1'b1 : CostWidth'(1);

  // Kind and rank order of the job
  assign rank_mask = job_q.ranks[NumRanks-1:0];

  always_comb begin
    first_found = 1'b0;
    first_kind  = KIND_WR_LEVEL;
    first_rank  = '0;
    for (int r = NumRanks - 1; r >= 0; r--) begin
      if (rank_mask[r]) begin
        first_rank = rank_id_t'(r);
      end
    end
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (job_q.kinds[k]) begin
        first_found = (rank_mask != '0);
        first_kind  = train_kind_e'(k);
      end
    end

    next_found = 1'b0;
    next_kind  = kind_q;
    next_rank  = first_rank;
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (job_q.kinds[k] && k > int'(kind_q)) begin
        next_found = 1'b1;
        next_kind  = train_kind_e'(k);
      end
    end
    for (int r = NumRanks - 1; r >= 0; r--) begin
      if (rank_mask[r] && r > int'(rank_q)) begin
        next_found = 1'b1;
        next_kind  = kind_q;
        next_rank  = rank_id_t'(r);
      end
    end
  end

  // Cleanup after reset visits every kind and every rank of the build
  always_comb begin
    clean_last = (int'(rec_rank_q) == NumRanks - 1) && (int'(rec_kind_q) == NumKinds - 1);
    clean_next_kind = rec_kind_q;
    clean_next_rank = rec_rank_q + 1'b1;
    if (int'(rec_rank_q) == NumRanks - 1) begin
      clean_next_kind = train_kind_e'(int'(rec_kind_q) + 1);
      clean_next_rank = '0;
    end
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
    walk_field = rec_field_q;
    walk_follow = 1'b0;
    entry_pop = exec_pop;
    ctx_save = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (slice_start_i) begin
          state_d = ST_LOAD;
        end
      end
      ST_LOAD: begin
        // An empty fetch clears entries left over from an abandoned slice
        fetch_start = 1'b1;
        if (cleanup_req_q || ctx_rec_all || ctx_rec_swept || ctx_rec_mode) begin
          state_d = ST_CLEAN_BEGIN;
        end else if (new_job_q || !ctx_active) begin
          state_d = first_found ? ST_PASS_BEGIN : ST_DRAIN;
        end else begin
          state_d = ST_PASS_BEGIN;
        end
      end

      // Cleanup of the dirty record
      ST_CLEAN_BEGIN: begin
        scan_start = !(scanned_q && scanned_kind_q == cur_kind);
        shadow_start = rec_swept_q;
        state_d = ST_CLEAN_SCAN;
      end
      ST_CLEAN_SCAN: begin
        if (!scan_busy && !shadow_busy && win_seen_q) begin
          state_d = ST_CLEAN_CHECK;
        end
      end
      ST_CLEAN_CHECK: begin
        if (fit_ok) begin
          walk_start = rec_swept_q;
          fetch_start = 1'b1;
          fetch_first = epi_start;
          fetch_end = (rec_mode_q || rec_all_q) ? epi_end : epi_start;
          state_d = ST_CLEAN_RUN;
        end else begin
          state_d = ST_DRAIN;
        end
      end
      ST_CLEAN_RUN: begin
        if (exec_done && walk_idle) begin
          state_d = (rec_all_q && !clean_last && start_fits) ? ST_CLEAN_BEGIN : ST_DRAIN;
        end
      end

      // Prologue of a kind and rank
      ST_PASS_BEGIN: begin
        scan_start = !(scanned_q && scanned_kind_q == cur_kind);
        shadow_start = 1'b1;
        state_d = ST_PASS_SCAN;
      end
      ST_PASS_SCAN: begin
        if (!scan_busy && !shadow_busy && win_seen_q) begin
          state_d = ST_PRO_CHECK;
        end
      end
      ST_PRO_CHECK: begin
        if (fit_ok) begin
          fetch_start = 1'b1;
          fetch_first = '0;
          fetch_end = pro_end;
          state_d = ST_PRO_RUN;
        end else begin
          state_d = ST_END;
        end
      end
      ST_PRO_RUN: begin
        if (mrr_timeout) begin
          state_d = ST_END;
        end else if (exec_done) begin
          state_d = ST_BODY_FETCH;
        end
      end

      // Sweep entries and other body entries
      ST_BODY_FETCH: begin
        fetch_start = 1'b1;
        if (step_q >= TableEnd) begin
          fetch_first = epi_start;
          fetch_end = epi_end;
          state_d = ST_PASS_EPI;
        end else begin
          fetch_first = step_q;
          fetch_end = step_q + 1'b1;
          state_d = ST_BODY_DECODE;
        end
      end
      ST_BODY_DECODE: begin
        if (entry_valid) begin
          unique case (entry.op)
            OP_SWEEP: begin
              entry_pop = 1'b1;
              sweep_start = 1'b1;
              state_d = ST_SWEEP;
            end
            OP_EPILOGUE, OP_END: begin
              fetch_start = 1'b1;
              fetch_first = epi_start;
              fetch_end = epi_end;
              state_d = ST_PASS_EPI;
            end
            // Vref rows come with the 2D kinds, the entry is passed over here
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
        if (mrr_timeout) begin
          state_d = ST_END;
        end else if (exec_done) begin
          state_d = ST_BODY_FETCH;
        end
      end
      ST_SWEEP: begin
        walk_start = sweep_walk_start;
        walk_op = sweep_walk_op;
        walk_follow = sweep_walk_follow;
        walk_field = sweep_field;
        if (sweep_done) begin
          state_d = ST_BODY_FETCH;
        end else if (sweep_yield || sweep_fail) begin
          state_d = ST_END;
        end
      end

      // Epilogue of a kind and rank, then the next one
      ST_PASS_EPI: begin
        if (exec_done && walk_idle) begin
          if (end_fail_q) begin
            state_d = ST_DRAIN;
          end else if (next_found && start_fits) begin
            state_d = ST_PASS_BEGIN;
          end else begin
            state_d = ST_DRAIN;
          end
        end
      end

      // Slice end: write-back and epilogue together, then drain
      ST_END: begin
        walk_start = rec_swept_q;
        fetch_start = 1'b1;
        fetch_first = epi_start;
        fetch_end = rec_mode_q ? epi_end : epi_start;
        state_d = ST_END_RUN;
      end
      ST_END_RUN: begin
        if (exec_done && walk_idle) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (exec_done && walk_idle && sweep_eye_idle && !sweep_busy && win_seen_q) begin
          ctx_save = 1'b1;
          state_d  = ST_IDLE;
        end
      end
      ST_ABANDON: begin
        if (walk_idle && sweep_eye_idle) begin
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
      ctx_save = 1'b0;
    end
  end

  assign cmd_flush  = lost || (state_q == ST_IDLE);
  assign walk_flush = lost;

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
    end else begin
      state_q <= state_d;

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
        scanned_kind_q <= cur_kind;
      end

      // Cost of the next piece of work with the slice end behind it
      unique case (state_q)
        ST_CLEAN_SCAN: begin
          need_q <= (CostWidth + 1)'((rec_mode_q || rec_all_q) ? epi_cost : '0) +
                    (CostWidth + 1)'(writeback_cost(rec_swept_q, rec_field_q) + EndMargin);
        end
        ST_PASS_SCAN: begin
          need_q <= (CostWidth + 1)'(pro_cost) + (CostWidth + 1)'(epi_cost + EndMargin);
        end
        ST_BODY_DECODE: begin
          need_q <= (CostWidth + 1)'(entry_cost) + (CostWidth + 1)'(epi_cost) +
                    (CostWidth + 1)'(writeback_cost(rec_swept_q, rec_field_q) + EndMargin);
        end
        default: ;
      endcase
    end
  end

  // Job context and dirty record of the owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      kind_q <= KIND_WR_LEVEL;
      rank_q <= '0;
      step_q <= '0;
      code_q <= '0;
      sweep_q <= 1'b0;
      base_valid_q <= 1'b0;
      rec_all_q <= 1'b0;
      rec_kind_q <= KIND_WR_LEVEL;
      rec_rank_q <= '0;
      rec_swept_q <= 1'b0;
      rec_field_q <= DLY_RD_DQ;
      rec_mode_q <= 1'b0;
      end_job_done_q <= 1'b0;
      end_fail_q <= 1'b0;
      end_cleanup_q <= 1'b0;
      end_err_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          end_job_done_q <= 1'b0;
          end_fail_q <= 1'b0;
          end_cleanup_q <= 1'b0;
          end_err_q <= '0;
        end
        ST_LOAD: begin
          active_q <= ctx_active;
          kind_q <= ctx_kind;
          rank_q <= ctx_rank;
          step_q <= ctx_step;
          code_q <= ctx_code;
          sweep_q <= ctx_sweep;
          base_valid_q <= ctx_base_valid;
          rec_all_q <= ctx_rec_all;
          rec_kind_q <= ctx_rec_kind;
          rec_rank_q <= ctx_rec_rank;
          rec_swept_q <= ctx_rec_swept;
          rec_field_q <= ctx_rec_field;
          rec_mode_q <= ctx_rec_mode;
          if (state_d != ST_CLEAN_BEGIN && (new_job_q || !ctx_active)) begin
            active_q <= first_found;
            kind_q <= first_kind;
            rank_q <= first_rank;
            step_q <= '0;
            code_q <= '0;
            sweep_q <= 1'b0;
            base_valid_q <= 1'b0;
            end_job_done_q <= !first_found;
          end
        end
        ST_CLEAN_RUN: begin
          if (exec_done && walk_idle) begin
            rec_swept_q <= 1'b0;
            if (rec_all_q && !clean_last) begin
              rec_kind_q <= clean_next_kind;
              rec_rank_q <= clean_next_rank;
            end else begin
              rec_all_q <= 1'b0;
              rec_mode_q <= 1'b0;
              end_cleanup_q <= 1'b1;
            end
          end
        end
        ST_PASS_SCAN: begin
          if (!shadow_busy) begin
            base_valid_q <= 1'b1;
          end
        end
        ST_PRO_CHECK: begin
          if (fit_ok) begin
            rec_mode_q <= 1'b1;
            rec_kind_q <= kind_q;
            rec_rank_q <= rank_q;
          end
        end
        ST_PRO_RUN, ST_BODY_RUN: begin
          if (exec_done) begin
            if (step_q < pro_end) begin
              step_q <= pro_end;
            end else if (state_q == ST_BODY_RUN) begin
              step_q <= step_q + 1'b1;
            end
          end
        end
        ST_BODY_DECODE: begin
          if (entry_valid && entry.op == OP_VREF) begin
            step_q <= step_q + 1'b1;
          end
          if (entry_valid && entry.op == OP_SWEEP) begin
            rec_swept_q <= 1'b1;
            rec_field_q <= entry_sweep.field;
            if (!sweep_q) begin
              code_q <= '0;
            end
            sweep_q <= 1'b1;
          end
        end
        ST_SWEEP: begin
          code_q <= sweep_code;
          if (sweep_done) begin
            step_q <= step_q + 1'b1;
            code_q <= '0;
            sweep_q <= 1'b0;
            rec_swept_q <= 1'b0;
          end
        end
        ST_PASS_EPI: begin
          if (exec_done && walk_idle) begin
            rec_mode_q  <= 1'b0;
            rec_swept_q <= 1'b0;
            if (!end_fail_q) begin
              if (next_found) begin
                kind_q <= next_kind;
                rank_q <= next_rank;
                step_q <= '0;
                code_q <= '0;
                sweep_q <= 1'b0;
                base_valid_q <= 1'b0;
              end else begin
                active_q <= 1'b0;
                end_job_done_q <= 1'b1;
              end
            end
          end
        end
        ST_END_RUN: begin
          if (exec_done && walk_idle) begin
            rec_mode_q  <= 1'b0;
            rec_swept_q <= 1'b0;
          end
        end
        ST_ABANDON: begin
          if (sweep_q) begin
            code_q <= sweep_code;
          end
        end
        default: ;
      endcase

      // Failures end the job after the write-back and epilogue
      if (slice_busy && !end_fail_q) begin
        if (state_q == ST_SWEEP && sweep_fail) begin
          end_fail_q <= 1'b1;
          active_q <= 1'b0;
          end_err_q <= '{
              cause: sweep_fail_cause,
              kind: cur_kind,
              rank: cur_rank,
              nibble: (sweep_fail_cause == ERR_DATA_TIMEOUT) ? '0 : empty_nibble,
              bit_sel: (sweep_fail_cause == ERR_DATA_TIMEOUT) ? '0 : empty_bit
          };
        end else if (mrr_timeout && !clean_q) begin
          end_fail_q <= 1'b1;
          active_q <= 1'b0;
          end_err_q <= '{
              cause: ERR_DATA_TIMEOUT,
              kind: cur_kind,
              rank: cur_rank,
              nibble: '0,
              bit_sel: '0
          };
        end
      end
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
      job_end_q <= '0;
    end else begin
      slice_done_q <= 1'b0;
      release_q <= '0;
      fence_q <= '0;
      job_end_q <= '0;
      if (ctx_save) begin
        slice_done_q <= 1'b1;
        slice_result_q <= '0;
        slice_result_q.subch <= owner_q;
        if (state_q == ST_ABANDON) begin
          slice_result_q.window_lost <= 1'b1;
        end else begin
          release_q[owner_index] <= 1'b1;
          slice_result_q.job_done <= end_job_done_q;
          slice_result_q.job_failed <= end_fail_q;
          slice_result_q.cleanup_done <= end_cleanup_q;
          slice_result_q.err <= end_err_q;
          job_end_q[owner_index] <= end_job_done_q || end_fail_q;
          if (end_fail_q) begin
            fence_q[owner_index] <= 1'b1;
            fence_err_q <= end_err_q;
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
  assign job_end_o = job_end_q;
  assign engine_idle_o = (state_q == ST_IDLE);

  coc_seq_ctx #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_ctx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .owner_i       (owner_q),
    .active_o      (ctx_active),
    .kind_o        (ctx_kind),
    .rank_o        (ctx_rank),
    .step_o        (ctx_step),
    .code_o        (ctx_code),
    .sweep_o       (ctx_sweep),
    .base_valid_o  (ctx_base_valid),
    .base_rd_dqs_o (ctx_base_rd_dqs),
    .base_wr_dqs_o (ctx_base_wr_dqs),
    .rec_all_o     (ctx_rec_all),
    .rec_kind_o    (ctx_rec_kind),
    .rec_rank_o    (ctx_rec_rank),
    .rec_swept_o   (ctx_rec_swept),
    .rec_field_o   (ctx_rec_field),
    .rec_mode_o    (ctx_rec_mode),
    .save_i        (ctx_save),
    .active_i      (active_q),
    .kind_i        (kind_q),
    .rank_i        (rank_q),
    .step_i        (step_q),
    .code_i        (code_q),
    .sweep_i       (sweep_q),
    .base_valid_i  (base_valid_q),
    .rec_all_i     (rec_all_q),
    .rec_kind_i    (rec_kind_q),
    .rec_rank_i    (rec_rank_q),
    .rec_swept_i   (rec_swept_q),
    .rec_field_i   (rec_field_q),
    .rec_mode_i    (rec_mode_q),
    .base_write_i  (base_write && !clean_q),
    .base_nibble_i (base_nibble),
    .base_rd_dqs_i (base_rd_dqs),
    .base_wr_dqs_i (base_wr_dqs),
    .slice_active_i(state_q != ST_IDLE),
    .slice_dirty_i (rec_all_q || rec_swept_q || rec_mode_q),
    .job_done_i    (ctx_save && state_q == ST_DRAIN && end_job_done_q),
    .job_failed_i  (ctx_save && state_q == ST_DRAIN && end_fail_q),
    .err_i         (end_err_q),
    .fenced_i      (fenced_i),
    .dirty_o       (dirty_o),
    .status_o      (status_o)
  );

  coc_seq_table #(
    .CostWidth(CostWidth)
  ) u_table (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .scan_start_i  (scan_start),
    .scan_kind_i   (cur_kind),
    .scan_busy_o   (scan_busy),
    .pro_end_o     (pro_end),
    .epi_start_o   (epi_start),
    .epi_end_o     (epi_end),
    .pro_cost_o    (pro_cost),
    .epi_cost_o    (epi_cost),
    .fetch_start_i (fetch_start),
    .fetch_kind_i  (cur_kind),
    .fetch_first_i (fetch_first),
    .fetch_end_i   (fetch_end),
    .entry_valid_o (entry_valid),
    .entry_o       (entry),
    .entry_pop_i   (entry_pop),
    .fetch_idle_o  (fetch_idle),
    .step_rd_req_o (step_rd_req_o),
    .step_rd_addr_o(step_rd_addr_o),
    .step_rd_data_i(step_rd_data_i)
  );

  // Sweep bursts and table entries share the command issue
  always_comb begin
    if (state_q == ST_SWEEP) begin
      cmd_req_valid  = burst_valid;
      cmd_req_entry  = burst_entry;
      cmd_req_burst  = 1'b1;
      cmd_req_column = burst_column;
    end else begin
      cmd_req_valid  = exec_en && entry_valid;
      cmd_req_entry  = entry;
      cmd_req_burst  = 1'b0;
      cmd_req_column = '0;
    end
  end

  coc_seq_cmd #(
    .NumNibbles(NumNibbles)
  ) u_cmd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .owner_i       (owner_q),
    .rank_i        (cur_rank),
    .live_i        (mstr_live_i[owner_index]),
    .baseline_i    (cur_info.osc_baseline),
    .data_timeout_i(data_timeout_q),
    .flush_i       (cmd_flush),
    .mr_table_i    (mr_table_i),
    .req_valid_i   (cmd_req_valid),
    .req_entry_i   (cmd_req_entry),
    .req_burst_i   (cmd_req_burst),
    .req_column_i  (cmd_req_column),
    .req_ready_o   (cmd_req_ready),
    .idle_o        (cmd_idle),
    .mrr_timeout_o (mrr_timeout),
    .cmd_valid_o   (cmd_valid_o),
    .cmd_ready_i   (cmd_ready_i),
    .cmd_o         (cmd_o),
    .mrr_start_o   (mrr_start_o),
    .mrr_valid_i   (mrr_valid_i),
    .mrr_data_i    (mrr_data_i),
    .osc_valid_o   (osc_valid_o),
    .osc_tag_o     (osc_tag_o),
    .osc_data_o    (osc_data_o)
  );

  coc_seq_dly #(
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_dly (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .owner_i          (owner_q),
    .rank_i           (cur_rank),
    .live_i           (mstr_live_i[owner_index]),
    .flush_i          (walk_flush),
    .shadow_start_i   (shadow_start),
    .shadow_busy_o    (shadow_busy),
    .base_valid_i     (base_valid_q),
    .base_rd_dqs_i    (ctx_base_rd_dqs),
    .base_wr_dqs_i    (ctx_base_wr_dqs),
    .base_write_o     (base_write),
    .base_nibble_o    (base_nibble),
    .base_rd_dqs_o    (base_rd_dqs),
    .base_wr_dqs_o    (base_wr_dqs),
    .shadow_rd_req_o  (shadow_rd_req_o),
    .shadow_rd_addr_o (shadow_rd_addr_o),
    .shadow_rd_gnt_i  (shadow_rd_gnt_i),
    .shadow_rd_valid_i(shadow_rd_valid_i),
    .shadow_rd_data_i (shadow_rd_data_i),
    .result_clear_i   (result_clear),
    .result_valid_i   (eye_result_valid_i && result_capture),
    .result_i         (eye_result_i),
    .walk_start_i     (walk_start),
    .walk_op_i        (walk_op),
    .walk_field_i     (walk_field),
    .walk_code_i      (sweep_walk_code),
    .walk_follow_i    (walk_follow),
    .walk_idle_o      (walk_idle),
    .empty_found_o    (empty_found),
    .empty_dead_o     (empty_dead),
    .empty_nibble_o   (empty_nibble),
    .empty_bit_o      (empty_bit),
    .dly_valid_o      (dly_valid_o),
    .dly_req_o        (dly_req_o),
    .dly_ready_i      (dly_ready_i),
    .dly_done_i       (dly_done_i),
    .dly_drop_i       (dly_drop_i)
  );

  coc_seq_sweep #(
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth),
    .CostWidth (CostWidth),
    .EndMargin (EndMargin)
  ) u_sweep (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .owner_i         (owner_q),
    .source_i        (cur_info.source),
    .transition_i    (cur_info.transition_search),
    .data_timeout_i  (data_timeout_q),
    .start_i         (sweep_start),
    .entry_i         (entry),
    .start_code_i    (sweep_q ? code_q : '0),
    .abort_i         (lost),
    .used_i          (CostWidth'(used_q)),
    .limit_i         (CostWidth'(limit_q)),
    .epi_cost_i      (epi_cost),
    .busy_o          (sweep_busy),
    .step_open_o     (sweep_step_open),
    .eye_idle_o      (sweep_eye_idle),
    .done_o          (sweep_done),
    .yield_o         (sweep_yield),
    .fail_o          (sweep_fail),
    .fail_cause_o    (sweep_fail_cause),
    .field_o         (sweep_field),
    .code_o          (sweep_code),
    .walk_start_o    (sweep_walk_start),
    .walk_op_o       (sweep_walk_op),
    .walk_follow_o   (sweep_walk_follow),
    .walk_code_o     (sweep_walk_code),
    .walk_idle_i     (walk_idle),
    .empty_found_i   (empty_found),
    .empty_dead_i    (empty_dead),
    .result_clear_o  (result_clear),
    .result_capture_o(result_capture),
    .burst_valid_o   (burst_valid),
    .burst_entry_o   (burst_entry),
    .burst_column_o  (burst_column),
    .burst_ready_i   (cmd_req_ready),
    .cmp_start_o     (cmp_start_o),
    .cmp_step_o      (cmp_step_o),
    .cmp_done_i      (cmp_done_i),
    .cmp_pass_i      (cmp_pass_i),
    .cmp_timeout_i   (cmp_timeout_i),
    .eye_valid_o     (eye_valid_o),
    .eye_cmd_o       (eye_cmd_o),
    .eye_pass_o      (eye_pass_o),
    .eye_ready_i     (eye_ready_i),
    .eye_done_i      (eye_done_i)
  );

  // Assertions
  `COC_ASSERT_INIT(nibble_range_a, NumNibbles >= 2 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)
  `COC_ASSERT_INIT(code_range_a, CodeWidth >= 4 && CodeWidth <= MaxCodeWidth)
  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)

  // Commands only to the owner, only while it is live
  `COC_ASSERT(cmd_owner_live_a,
              cmd_valid_o |-> slice_busy && mstr_live_i[owner_index] && cmd_o.subch == owner_q)

  // Delay writes only inside a slice and only for the owner
  `COC_ASSERT(dly_in_slice_a, dly_valid_o |-> slice_busy && dly_req_o.write.subch == owner_q)
  `COC_ASSERT(shadow_in_slice_a, shadow_rd_req_o |-> state_q != ST_IDLE)

  // A started code step completes, fails on a data timeout, or is abandoned
  `COC_ASSERT(step_completes_a,
              sweep_step_open && state_q == ST_SWEEP && state_d != ST_SWEEP |-> lost || sweep_fail)
  `COC_ASSERT(step_only_in_sweep_a, sweep_step_open |-> state_q inside {ST_SWEEP, ST_ABANDON})

  // Command-port stalls are legal and unbounded, so the limit is a cover here:
  // tests with a prompt command port and delay port should never hit it
  `COC_COVER(limit_overrun_c, slice_busy && !released_q && (used_q > UsedWidth'(limit_q)))

  `COC_ASSERT(start_when_idle_a, slice_start_i |-> state_q == ST_IDLE)
  `COC_ASSERT(release_owner_a, mstr_release_o != '0 |-> mstr_release_o == (NumSubch'(1) << owner_q))
  `COC_ASSERT(done_with_release_a,
              slice_done_o && !slice_result_o.window_lost |-> mstr_release_o != '0)
  `COC_ASSERT(fence_with_fail_a, fence_o != '0 |-> slice_done_o && slice_result_o.job_failed)
  `COC_ASSERT(cmp_in_slice_a, cmp_start_o |-> slice_busy || state_q == ST_ABANDON)
  `COC_ASSERT_KNOWN(slice_done_known_a, slice_done_o)
  `COC_ASSERT_KNOWN(release_known_a, mstr_release_o)
  `COC_ASSERT_KNOWN(fence_known_a, fence_o)
  `COC_ASSERT_KNOWN(engine_idle_known_a, engine_idle_o)
  `COC_ASSERT_KNOWN(dirty_known_a, dirty_o)

endmodule
