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
// The engine enable is applied by the scheduler, so only the port-stall limit
// is read from glb_cfg_i.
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
  output logic cmp_issued_o,
  output logic cmp_clear_o,
  output logic [CycleCountWidth-1:0] cmp_timeout_limit_o,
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
  input  logic dly_stall_i,

  // Port stall past the limit, for coc_dfi and coc_dly
  output logic [NumSubch-1:0] stall_fault_o,
  output logic stall_kill_o,
  output logic shadow_rd_req_o,
  output shadow_addr_t shadow_rd_addr_o,
  input  logic shadow_rd_gnt_i,
  input  logic shadow_rd_valid_i,
  input  shadow_word_t shadow_rd_data_i,

  // Oscillator counts and job ends for coc_track
  output logic osc_valid_o,
  output osc_tag_t osc_tag_o,
  output logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_o,

  // Next job of the owner, taken inside its slice
  input  logic next_valid_i,
  input  job_t next_job_i,
  output logic chain_done_o,
  output logic chain_start_o,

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
  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  // Per-kind behaviour of the shared sweep machinery
  typedef struct packed {
    cmp_src_e source;
    logic transition_search;
    logic osc_baseline;
  } kind_info_t;

  function automatic kind_info_t kind_info(train_kind_e train_kind);
    kind_info = '{source: CMP_SRC_READ, transition_search: 1'b0, osc_baseline: 1'b0};
    unique case (train_kind)
      KIND_WR_LEVEL:
      kind_info = '{source: CMP_SRC_WLFB, transition_search: 1'b1, osc_baseline: 1'b1};
      KIND_RD_GATE:
      kind_info = '{source: CMP_SRC_GATE, transition_search: 1'b1, osc_baseline: 1'b0};
      KIND_WR_CENTER, KIND_WR_VREF: kind_info.osc_baseline = 1'b1;
      default: ;
    endcase
  endfunction

  // Slice
  seq_state_e state;
  seq_state_e state_next;
  subch_id_t owner;
  logic [SubchIndexWidth-1:0] owner_index;
  logic [SliceWidth-1:0] limit;
  logic [UsedWidth-1:0] used;
  job_t job;
  logic new_job;
  logic clean;
  logic [CycleCountWidth-1:0] data_timeout;
  logic [CycleCountWidth-1:0] data_wait;
  logic slice_busy;
  logic lost;
  logic port_stall;
  logic stall_fault;
  logic stall_event;
  err_info_t stall_err;
  logic owner_live;
  logic flush_drop;
  logic exec_en;
  logic exec_done;
  logic fit_ok;

  // Job context of the owner
  logic active;
  train_kind_e kind;
  rank_id_t rank;
  logic [IndexWidth-1:0] step;
  logic [CodeWidth:0] code;
  logic sweep;
  logic base_valid;

  // Dirty record of the owner
  logic rec_all;
  train_kind_e rec_kind;
  rank_id_t rec_rank;
  logic rec_swept;
  dly_field_e rec_field;
  logic rec_mode;

  // Slice end
  logic end_job_done;
  logic end_fail;
  logic end_cleanup;
  err_info_t end_err;

  // Kind and rank order
  logic first_found;
  train_kind_e first_kind;
  rank_id_t first_rank;
  logic next_found;
  train_kind_e next_kind;
  rank_id_t next_rank;
  logic clean_last;
  train_kind_e clean_next_kind;
  rank_id_t clean_next_rank;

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
  logic cmd_req_last;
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
  logic walk_replay;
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
  logic [CodeWidth:0] sweep_walk_code;

  // Read-gate edge search
  logic gate_clear;
  logic gate_step;
  logic [NumNibbles-1:0] gate_pass;
  logic [2:0] gate_hysteresis;
  logic [NumNibbles-1:0] gate_found;
  logic [NumNibbles-1:0][CodeWidth:0] gate_edge;
  logic gate_all_found;
  logic [NumNibbles-1:0][CodeWidth-1:0] gate_coarse;
  logic gate_coarse_stage;

  // Pair record
  logic pair_set;
  seq_pair_t pair_new;
  logic pair_rearm;
  logic pair_issued;
  logic writes_idle;
  logic pair_valid;
  seq_pair_t pair_record;
  logic [NumSubch-1:0] pair_dirty;
  logic burst_valid;
  step_entry_t burst_entry;
  logic [ColumnWidth-1:0] burst_column;
  logic burst_last;


  // Vref rows of the two-dimensional kinds
  logic vref_found;
  logic [IndexWidth-1:0] vref_index;
  step_vref_t vref_entry;
  logic vref_valid;
  logic vref_shared;
  logic row_sweep;
  step_entry_t pass_entry;
  logic vref_run;
  logic vref_restore_start;
  logic vref_restore_busy;
  logic vref_end_need;
  logic vref_clean_need;
  logic [CostWidth-1:0] vref_restore_cost;
  logic [CostWidth-1:0] vref_clean_cost;
  logic vref_walk_offset;
  logic [BitsPerNibble-1:0] vref_result_landed;
  logic [NumSubch-1:0] vref_group_dirty;
  eye_result_t dly_result;
  logic vref_kind;
  logic sweep_skip;
  logic skip_done_q;
  logic ctx_dirty;
  logic [CodeWidth-1:0] default_vref;
  logic mrw_xfer;
  logic vref_done;
  logic vref_yield;
  logic vref_fail;
  err_cause_e vref_fail_cause;
  nibble_id_t vref_fail_nibble;
  logic vref_eye_idle;
  logic vref_sweep_start;
  step_entry_t vref_sweep_entry;
  logic [CodeWidth:0] vref_sweep_code;
  logic vref_walk_start;
  dly_op_e vref_walk_op;
  dly_field_e vref_walk_field;
  logic [CodeWidth-1:0] vref_walk_code;
  logic vref_walk_vref;
  logic [NumNibbles-1:0][CodeWidth-1:0] vref_codes;
  logic vref_result_clear;
  logic vref_result_capture;
  logic vref_cmd_valid;
  step_entry_t vref_cmd_entry;
  logic vref_cmd_data_valid;
  logic [MrDataWidth-1:0] vref_cmd_data;
  logic vref_eye_valid;
  eye_cmd_t vref_eye_cmd;
  logic sweep_eye_valid;
  eye_cmd_t sweep_eye_cmd;
  logic pass_done;
  logic pass_yield;
  logic pass_fail;
  err_cause_e pass_fail_cause;
  logic [CostWidth-1:0] end_cost;
  logic [CostWidth-1:0] swept_cost;

  // Current kind and rank, of the dirty record during a cleanup
  train_kind_e cur_kind;
  rank_id_t cur_rank;
  kind_info_t cur_info;

  assign owner_index = SubchIndexWidth'(owner);

  // Port stalls of the slice. A command or write on offer is withdrawn in the
  // cycle of a port-stall fence.
  assign port_stall = (cmd_valid_o && !cmd_ready_i) || dly_stall_i;
  assign owner_live = mstr_live_i[owner_index] && !stall_fault;
  assign stall_fault_o = stall_fault ? (NumSubch'(1) << owner_index) : '0;
  assign stall_kill_o = stall_fault;
  assign cmp_timeout_limit_o = data_wait;

  // Read data and MRR data wait alike, and a data timeout of 0 acts as 1. The
  // fit checks cost the timeout as latched.
  assign data_wait = (data_timeout == '0) ? CycleCountWidth'(1) : data_timeout;

  always_comb begin
    stall_err = '0;
    stall_err.cause = ERR_PORT_STALL;
    stall_err.kind = cur_kind;
    stall_err.rank = cur_rank;
  end
  assign cur_kind = clean ? rec_kind : kind;
  assign cur_rank = clean ? rec_rank : rank;
  assign cur_info = kind_info(cur_kind);

  // The row sweep of a Vref kind is the sweep entry right after its Vref entry,
  // and the kind fixes its swept field
  assign vref_kind = (cur_kind == KIND_RD_VREF || cur_kind == KIND_WR_VREF);
  assign vref_valid = vref_found && vref_kind;
  assign vref_shared = (cur_kind == KIND_WR_VREF);
  assign row_sweep = vref_valid && (step == vref_index + 1'b1) && (entry.op == OP_SWEEP);

  always_comb begin
    step_sweep_t args;
    args = step_sweep_t'(entry.args);
    if (row_sweep) begin
      args.field = vref_shared ? DLY_WR_DQ : DLY_RD_DQS;
    end
    pass_entry = '{op: entry.op, args: StepArgWidth'(args)};
  end

  // A Vref kind whose table has no Vref entry passes over its sweep entries
  assign sweep_skip = sweep_start && vref_kind && !vref_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_done_q <= 1'b0;
    end else begin
      skip_done_q <= sweep_skip && !lost;
    end
  end

  // Sweep results of the pass come from the row loop while it runs
  assign pass_done = vref_run ? vref_done : (sweep_done || skip_done_q);
  assign pass_yield = vref_run ? vref_yield : sweep_yield;
  assign pass_fail = vref_run ? vref_fail : sweep_fail;
  assign pass_fail_cause = vref_run ? vref_fail_cause : sweep_fail_cause;

  always_comb begin
    if (!rec_swept) begin
      swept_cost = '0;
    end else if (rec_field == DLY_RD_DQ || rec_field == DLY_WR_DQ) begin
      swept_cost = CostWidth'(2 * BitsPerNibble * NumNibbles);
    end else begin
      swept_cost = CostWidth'(2 * NumNibbles);
    end
  end
  assign end_cost = epi_cost + swept_cost;
  assign ctx_dirty = ctx_rec_all || ctx_rec_swept || ctx_rec_mode || pair_valid ||
                     vref_group_dirty[owner_index];

  coc_seq_slice #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CostWidth (CostWidth),
    .EndMargin (EndMargin)
  ) u_slice (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .page_cfg_i         (page_cfg_i),
    .slice_start_i      (slice_start_i),
    .slice_grant_i      (slice_grant_i),
    .mstr_win_i         (mstr_win_i),
    .mstr_live_i        (mstr_live_i),
    .fenced_i           (fenced_i),
    .dly_drop_i         (dly_drop_i),
    .port_stall_i       (glb_cfg_i.port_stall),
    .stall_i            (port_stall),
    .stall_fault_o      (stall_fault),
    .stall_event_o      (stall_event),
    .state_o            (state),
    .state_next_o       (state_next),
    .owner_o            (owner),
    .limit_o            (limit),
    .used_o             (used),
    .job_o              (job),
    .new_job_o          (new_job),
    .clean_o            (clean),
    .data_timeout_o     (data_timeout),
    .slice_busy_o       (slice_busy),
    .lost_o             (lost),
    .exec_en_o          (exec_en),
    .exec_done_o        (exec_done),
    .fit_ok_o           (fit_ok),
    .ctx_save_o         (ctx_save),
    .ctx_active_i       (ctx_active),
    .ctx_dirty_i        (ctx_dirty),
    .rec_all_i          (rec_all),
    .rec_swept_i        (rec_swept),
    .rec_field_i        (rec_field),
    .rec_mode_i         (rec_mode),
    .pair_valid_i       (pair_valid),
    .step_i             (step),
    .end_job_done_i     (end_job_done),
    .end_fail_i         (end_fail),
    .end_cleanup_i      (end_cleanup),
    .end_err_i          (end_err),
    .next_valid_i       (next_valid_i),
    .next_job_i         (next_job_i),
    .chain_done_o       (chain_done_o),
    .chain_start_o      (chain_start_o),
    .cur_kind_i         (cur_kind),
    .first_found_i      (first_found),
    .next_found_i       (next_found),
    .clean_last_i       (clean_last),
    .scan_start_o       (scan_start),
    .scan_busy_i        (scan_busy),
    .pro_end_i          (pro_end),
    .epi_start_i        (epi_start),
    .epi_end_i          (epi_end),
    .pro_cost_i         (pro_cost),
    .epi_cost_i         (epi_cost),
    .fetch_start_o      (fetch_start),
    .fetch_first_o      (fetch_first),
    .fetch_end_o        (fetch_end),
    .entry_valid_i      (entry_valid),
    .entry_i            (entry),
    .entry_pop_o        (entry_pop),
    .fetch_idle_i       (fetch_idle),
    .cmd_req_ready_i    (cmd_req_ready),
    .cmd_idle_i         (cmd_idle),
    .mrr_timeout_i      (mrr_timeout),
    .cmd_flush_o        (cmd_flush),
    .shadow_start_o     (shadow_start),
    .shadow_busy_i      (shadow_busy),
    .walk_start_o       (walk_start),
    .walk_op_o          (walk_op),
    .walk_field_o       (walk_field),
    .walk_follow_o      (walk_follow),
    .walk_replay_o      (walk_replay),
    .walk_flush_o       (walk_flush),
    .walk_idle_i        (walk_idle),
    .sweep_start_o      (sweep_start),
    .sweep_busy_i       (sweep_busy),
    .sweep_eye_idle_i   (sweep_eye_idle && vref_eye_idle),
    .sweep_done_i       (pass_done),
    .sweep_yield_i      (pass_yield),
    .sweep_fail_i       (pass_fail),
    .sweep_field_i      (sweep_field),
    .sweep_walk_start_i (sweep_walk_start),
    .sweep_walk_op_i    (sweep_walk_op),
    .sweep_walk_follow_i(sweep_walk_follow),
    .vref_end_need_i    (vref_end_need),
    .vref_clean_need_i  (vref_clean_need),
    .vref_cost_i        (vref_clean_cost),
    .vref_busy_i        (vref_restore_busy),
    .vref_start_o       (vref_restore_start),
    .slice_done_o       (slice_done_o),
    .slice_result_o     (slice_result_o),
    .mstr_release_o     (mstr_release_o),
    .fence_o            (fence_o),
    .fence_err_o        (fence_err_o),
    .engine_idle_o      (engine_idle_o)
  );

  coc_seq_job #(
    .CodeWidth(CodeWidth)
  ) u_job (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .state_i           (state),
    .state_next_i      (state_next),
    .slice_busy_i      (slice_busy),
    .new_job_i         (new_job),
    .clean_i           (clean),
    .exec_done_i       (exec_done),
    .walk_idle_i       (walk_idle),
    .shadow_busy_i     (shadow_busy),
    .fit_ok_i          (fit_ok),
    .walk_start_i      (walk_start),
    .pro_end_i         (pro_end),
    .entry_valid_i     (entry_valid),
    .entry_i           (pass_entry),
    .mrr_timeout_i     (mrr_timeout),
    .chain_done_i      (chain_done_o),
    .chain_start_i     (chain_start_o),
    .sweep_code_i      (sweep_code),
    .sweep_done_i      (pass_done),
    .sweep_fail_i      (pass_fail),
    .sweep_fail_cause_i(pass_fail_cause),
    .empty_nibble_i    (vref_run ? vref_fail_nibble : empty_nibble),
    .empty_bit_i       (vref_run ? '0 : empty_bit),
    .cur_kind_i        (cur_kind),
    .cur_rank_i        (cur_rank),
    .first_found_i     (first_found),
    .first_kind_i      (first_kind),
    .first_rank_i      (first_rank),
    .next_found_i      (next_found),
    .next_kind_i       (next_kind),
    .next_rank_i       (next_rank),
    .clean_last_i      (clean_last),
    .clean_next_kind_i (clean_next_kind),
    .clean_next_rank_i (clean_next_rank),
    .ctx_active_i      (ctx_active),
    .ctx_kind_i        (ctx_kind),
    .ctx_rank_i        (ctx_rank),
    .ctx_step_i        (ctx_step),
    .ctx_code_i        (ctx_code),
    .ctx_sweep_i       (ctx_sweep),
    .ctx_base_valid_i  (ctx_base_valid),
    .ctx_rec_all_i     (ctx_rec_all),
    .ctx_rec_kind_i    (ctx_rec_kind),
    .ctx_rec_rank_i    (ctx_rec_rank),
    .ctx_rec_swept_i   (ctx_rec_swept),
    .ctx_rec_field_i   (ctx_rec_field),
    .ctx_rec_mode_i    (ctx_rec_mode),
    .active_o          (active),
    .kind_o            (kind),
    .rank_o            (rank),
    .step_o            (step),
    .code_o            (code),
    .sweep_o           (sweep),
    .base_valid_o      (base_valid),
    .rec_all_o         (rec_all),
    .rec_kind_o        (rec_kind),
    .rec_rank_o        (rec_rank),
    .rec_swept_o       (rec_swept),
    .rec_field_o       (rec_field),
    .rec_mode_o        (rec_mode),
    .end_job_done_o    (end_job_done),
    .end_fail_o        (end_fail),
    .end_cleanup_o     (end_cleanup),
    .end_err_o         (end_err)
  );

  coc_seq_order #(
    .NumRanks(NumRanks)
  ) u_order (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job),
    .kind_i           (kind),
    .rank_i           (rank),
    .rec_kind_i       (rec_kind),
    .rec_rank_i       (rec_rank),
    .first_found_o    (first_found),
    .first_kind_o     (first_kind),
    .first_rank_o     (first_rank),
    .next_found_o     (next_found),
    .next_kind_o      (next_kind),
    .next_rank_o      (next_rank),
    .clean_last_o     (clean_last),
    .clean_next_kind_o(clean_next_kind),
    .clean_next_rank_o(clean_next_rank)
  );

  coc_seq_ctx #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_ctx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .owner_i       (owner),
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
    .active_i      (active),
    .kind_i        (kind),
    .rank_i        (rank),
    .step_i        (step),
    .code_i        (code),
    .sweep_i       (sweep),
    .base_valid_i  (base_valid),
    .rec_all_i     (rec_all),
    .rec_kind_i    (rec_kind),
    .rec_rank_i    (rec_rank),
    .rec_swept_i   (rec_swept),
    .rec_field_i   (rec_field),
    .rec_mode_i    (rec_mode),
    .base_write_i  (base_write && !clean),
    .base_nibble_i (base_nibble),
    .base_rd_dqs_i (base_rd_dqs),
    .base_wr_dqs_i (base_wr_dqs),
    .slice_active_i(state != ST_IDLE),
    .slice_dirty_i (rec_all || rec_swept || rec_mode),
    .job_done_i    ((ctx_save && state == ST_DRAIN && end_job_done) || chain_done_o),
    .job_failed_i  (ctx_save && state == ST_DRAIN && end_fail),
    .err_i         (end_err),
    .stall_event_i (stall_event),
    .stall_err_i   (stall_err),
    .fenced_i      (fenced_i),
    .pair_dirty_i  (pair_dirty | vref_group_dirty),
    .dirty_o       (dirty_o),
    .status_o      (status_o)
  );

  coc_seq_table #(
    .CostWidth(CostWidth)
  ) u_table (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .data_timeout_i(data_timeout),
    .scan_start_i  (scan_start),
    .scan_kind_i   (cur_kind),
    .scan_busy_o   (scan_busy),
    .pro_end_o     (pro_end),
    .epi_start_o   (epi_start),
    .epi_end_o     (epi_end),
    .pro_cost_o    (pro_cost),
    .epi_cost_o    (epi_cost),
    .vref_found_o  (vref_found),
    .vref_index_o  (vref_index),
    .vref_o        (vref_entry),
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
    if (vref_cmd_valid) begin
      cmd_req_valid  = 1'b1;
      cmd_req_entry  = vref_cmd_entry;
      cmd_req_burst  = 1'b0;
      cmd_req_last   = 1'b0;
      cmd_req_column = '0;
    end else if (state == ST_SWEEP) begin
      cmd_req_valid  = burst_valid;
      cmd_req_entry  = burst_entry;
      cmd_req_burst  = 1'b1;
      cmd_req_last   = burst_last;
      cmd_req_column = burst_column;
    end else begin
      cmd_req_valid  = exec_en && entry_valid;
      cmd_req_entry  = entry;
      cmd_req_burst  = 1'b0;
      cmd_req_last   = 1'b0;
      cmd_req_column = '0;
    end
  end

  coc_seq_cmd #(
    .NumNibbles(NumNibbles)
  ) u_cmd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .owner_i       (owner),
    .rank_i        (cur_rank),
    .live_i        (owner_live),
    .baseline_i    (cur_info.osc_baseline),
    .data_timeout_i(data_wait),
    .flush_i       (cmd_flush),
    .mr_table_i    (mr_table_i),
    .req_valid_i   (cmd_req_valid),
    .req_entry_i   (cmd_req_entry),
    .req_burst_i   (cmd_req_burst),
    .req_last_i    (cmd_req_last),
    .req_column_i  (cmd_req_column),
    .mrw_valid_i   (vref_cmd_valid && vref_cmd_data_valid),
    .mrw_data_i    (vref_cmd_data),
    .req_ready_o   (cmd_req_ready),
    .idle_o        (cmd_idle),
    .mrr_timeout_o (mrr_timeout),
    .last_xfer_o   (cmp_issued_o),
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

  // A step or MRR capture of an owner that lost the engine ends in the cycle
  // the window is lost, and the compare stays clear until the next slice runs
  assign cmp_clear_o = lost || !slice_busy;

  coc_seq_dly #(
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_dly (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .owner_i          (owner),
    .rank_i           (cur_rank),
    .live_i           (owner_live),
    .flush_i          (walk_flush),
    .shadow_start_i   (shadow_start),
    .shadow_busy_o    (shadow_busy),
    .base_valid_i     (base_valid),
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
    .result_clear_i   (result_clear || vref_result_clear),
    .result_valid_i   (eye_result_valid_i && (result_capture || vref_result_capture)),
    .result_i         (dly_result),
    .walk_start_i     (walk_start || vref_walk_start),
    .walk_op_i        (vref_walk_start ? vref_walk_op : walk_op),
    .walk_field_i     (vref_walk_start ? vref_walk_field : walk_field),
    .walk_code_i      (vref_walk_start ? {1'b0, vref_walk_code} : sweep_walk_code),
    .walk_follow_i    (walk_follow && !vref_walk_start),
    .walk_replay_i    (walk_replay && !vref_walk_start),
    .walk_vref_i      (vref_walk_start && vref_walk_vref),
    .walk_offset_i    (vref_walk_offset),
    .vref_codes_i     (vref_codes),
    .walk_idle_o      (walk_idle),
    .empty_found_o    (empty_found),
    .empty_dead_o     (empty_dead),
    .empty_nibble_o   (empty_nibble),
    .empty_bit_o      (empty_bit),
    .gate_found_i     (gate_found),
    .gate_edge_i      (gate_edge),
    .gate_coarse_i    (gate_coarse),
    .pair_set_o       (pair_set),
    .pair_o           (pair_new),
    .pair_rearm_o     (pair_rearm),
    .pair_issued_o    (pair_issued),
    .writes_idle_o    (writes_idle),
    .flush_drop_o     (flush_drop),
    .pair_i           (pair_record),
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
    .owner_i         (owner),
    .source_i        (cur_info.source),
    .transition_i    (cur_info.transition_search),
    .data_timeout_i  (data_timeout),
    .start_i         ((sweep_start && !row_sweep && !sweep_skip) || vref_sweep_start),
    .entry_i         (vref_run ? vref_sweep_entry : entry),
    .start_code_i    (vref_run ? vref_sweep_code : (sweep ? code : '0)),
    .row_mode_i      (vref_run),
    .abort_i         (lost),
    .used_i          (CostWidth'(used)),
    .limit_i         (CostWidth'(limit)),
    .epi_cost_i      (vref_run ? epi_cost + vref_restore_cost : epi_cost),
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
    .burst_last_o    (burst_last),
    .burst_ready_i   (cmd_req_ready),
    .cmp_start_o     (cmp_start_o),
    .cmp_step_o      (cmp_step_o),
    .cmp_done_i      (cmp_done_i),
    .cmp_pass_i      (cmp_pass_i),
    .cmp_timeout_i   (cmp_timeout_i),
    .eye_valid_o     (sweep_eye_valid),
    .eye_cmd_o       (sweep_eye_cmd),
    .eye_pass_o      (eye_pass_o),
    .eye_ready_i     (eye_ready_i),
    .eye_done_i      (eye_done_i),
    .gate_clear_o    (gate_clear),
    .gate_step_o     (gate_step),
    .gate_pass_o     (gate_pass),
    .hysteresis_o    (gate_hysteresis),
    .gate_all_found_i(gate_all_found)
  );

  assign gate_coarse_stage = (sweep_field == DLY_GATE_COARSE);

  coc_seq_gate #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_gate (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .owner_i       (owner),
    .hysteresis_i  (gate_hysteresis),
    .clear_i       (gate_clear),
    .step_valid_i  (gate_step),
    .step_i        (sweep_code),
    .pass_i        (gate_pass),
    .coarse_stage_i(gate_coarse_stage),
    .found_o       (gate_found),
    .edge_o        (gate_edge),
    .all_found_o   (gate_all_found),
    .coarse_o      (gate_coarse)
  );

  coc_seq_pair #(
    .NumSubch(NumSubch)
  ) u_pair (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .owner_i      (owner),
    .set_i        (pair_set),
    .pair_i       (pair_new),
    .rearm_i      (pair_rearm),
    .issued_i     (pair_issued),
    .drop_i       (dly_drop_i || flush_drop),
    .writes_idle_i(writes_idle),
    .valid_o      (pair_valid),
    .pair_o       (pair_record),
    .dirty_o      (pair_dirty)
  );

  // Results that a roll-forward passes over reach the delay walks as empty
  always_comb begin
    dly_result = eye_result_i;
    dly_result.empty = eye_result_i.empty | vref_result_landed;
  end

  assign eye_valid_o = sweep_eye_valid || vref_eye_valid;

  // Commit group record and default host Vref of the owner
  assign default_vref = page_cfg_i[owner_index].host_vref[CodeWidth-1:0];
  assign mrw_xfer = cmd_valid_o && cmd_ready_i && cmd_o.kind == CMD_MRW;
  assign eye_cmd_o = vref_eye_valid ? vref_eye_cmd : sweep_eye_cmd;

  coc_seq_vref #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth),
    .CostWidth (CostWidth),
    .EndMargin (EndMargin)
  ) u_vref (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .owner_i           (owner),
    .rank_i            (cur_rank),
    .shared_i          (vref_shared),
    .vref_valid_i      (vref_valid),
    .vref_i            (vref_entry),
    .start_i           (sweep_start && row_sweep),
    .resume_i          (sweep),
    .entry_i           (pass_entry),
    .start_code_i      (code),
    .abort_i           (lost),
    .used_i            (CostWidth'(used)),
    .limit_i           (CostWidth'(limit)),
    .end_cost_i        (end_cost),
    .run_o             (vref_run),
    .done_o            (vref_done),
    .yield_o           (vref_yield),
    .fail_o            (vref_fail),
    .fail_cause_o      (vref_fail_cause),
    .fail_nibble_o     (vref_fail_nibble),
    .eye_idle_o        (vref_eye_idle),
    .restore_cost_o    (vref_restore_cost),
    .clean_begin_i     (state == ST_CLEAN_BEGIN),
    .clean_check_i     (state == ST_CLEAN_CHECK),
    .default_vref_i    (default_vref),
    .end_need_o        (vref_end_need),
    .clean_need_o      (vref_clean_need),
    .clean_cost_o      (vref_clean_cost),
    .restore_start_i   (vref_restore_start),
    .restore_busy_o    (vref_restore_busy),
    .done_i            (dly_done_i),
    .drop_i            (dly_drop_i),
    .mrw_xfer_i        (mrw_xfer),
    .result_landed_o   (vref_result_landed),
    .group_dirty_o     (vref_group_dirty),
    .sweep_start_o     (vref_sweep_start),
    .sweep_entry_o     (vref_sweep_entry),
    .sweep_code_o      (vref_sweep_code),
    .sweep_done_i      (vref_run && sweep_done),
    .sweep_yield_i     (vref_run && sweep_yield),
    .sweep_fail_i      (vref_run && sweep_fail),
    .sweep_fail_cause_i(sweep_fail_cause),
    .sweep_eye_idle_i  (sweep_eye_idle),
    .walk_start_o      (vref_walk_start),
    .walk_op_o         (vref_walk_op),
    .walk_field_o      (vref_walk_field),
    .walk_code_o       (vref_walk_code),
    .walk_vref_o       (vref_walk_vref),
    .walk_offset_o     (vref_walk_offset),
    .vref_codes_o      (vref_codes),
    .walk_idle_i       (walk_idle),
    .result_clear_o    (vref_result_clear),
    .result_capture_o  (vref_result_capture),
    .cmd_valid_o       (vref_cmd_valid),
    .cmd_entry_o       (vref_cmd_entry),
    .cmd_data_valid_o  (vref_cmd_data_valid),
    .cmd_data_o        (vref_cmd_data),
    .cmd_ready_i       (cmd_req_ready),
    .cmd_idle_i        (cmd_idle),
    .eye_valid_o       (vref_eye_valid),
    .eye_cmd_o         (vref_eye_cmd),
    .eye_ready_i       (eye_ready_i),
    .eye_done_i        (eye_done_i),
    .eye_result_valid_i(eye_result_valid_i),
    .eye_result_i      (eye_result_i)
  );

  // Assertions
  `COC_ASSERT_INIT(nibble_range_a, NumNibbles >= 2 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)
  `COC_ASSERT_INIT(code_range_a, CodeWidth >= 4 && CodeWidth <= MaxCodeWidth)
  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)

  // Commands only to the owner, only while it is live
  `COC_ASSERT(cmd_owner_live_a,
              cmd_valid_o |-> slice_busy && mstr_live_i[owner_index] && cmd_o.subch == owner)

  // Delay writes only inside a slice and only for the owner
  `COC_ASSERT(dly_in_slice_a, dly_valid_o |-> slice_busy && dly_req_o.write.subch == owner)
  `COC_ASSERT(shadow_in_slice_a, shadow_rd_req_o |-> state != ST_IDLE)

  // A started code step completes, fails on a data timeout, or is abandoned
  `COC_ASSERT(step_completes_a,
              sweep_step_open && state == ST_SWEEP && state_next != ST_SWEEP |-> lost || pass_fail)
  `COC_ASSERT(step_only_in_sweep_a, sweep_step_open |-> state inside {ST_SWEEP, ST_ABANDON})

  `COC_ASSERT(cmp_in_slice_a, cmp_start_o |-> slice_busy)
  `COC_ASSERT_KNOWN(dirty_known_a, dirty_o)

endmodule
