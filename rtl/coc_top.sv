// Cochin-PHY training and drift-tracking controller
//
// One scheduler hands the shared sweep-and-compare engine to one subchannel at a
// time, in slices that each run inside a PHY-master window of that subchannel.
// Tracking runs for every subchannel at once and lands its moves in PHY-update
// windows. Both sources meet at the delay port, which checks every write
// against the live window of its own subchannel.

`include "coc_assert.svh"

module coc_top
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned ApbAddrWidth = 16,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  // APB4 completer
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  // DFI PHY-master
  output logic [NumSubch-1:0] dfi_phymstr_req_o,
  output logic [NumSubch-1:0][1:0] dfi_phymstr_type_o,
  output logic [NumSubch-1:0][NumRanks-1:0] dfi_phymstr_cs_state_o,
  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,

  // DFI PHY-update
  output logic [NumSubch-1:0] dfi_phyupd_req_o,
  output logic [NumSubch-1:0][1:0] dfi_phyupd_type_o,
  output logic [NumSubch-1:0][NumRanks-1:0] dfi_phyupd_cs_state_o,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,

  // Read capture
  input  logic [NumSubch-1:0] rd_valid_i,
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i,

  // Training samples
  input  logic [NumSubch-1:0] wl_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb_i,
  input  logic [NumSubch-1:0] gate_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs_i,

  // Phase detector
  input  logic [NumSubch-1:0] pd_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late_i,

  // Command port
  output logic cmd_valid_o,
  input  logic cmd_ready_i,
  output cmd_t cmd_o,
  output logic [DataWidth-1:0] cmd_wdata_o,

  // Delay write port
  output logic dly_valid_o,
  input  logic dly_ready_i,
  output dly_write_t dly_write_o,

  // Status
  output logic [NumSubch-1:0] fenced_o,
  output logic [NumSubch-1:0] busy_o,
  output logic [NumSubch-1:0] trained_o,
  output logic [NumSubch-1:0] tracking_o,
  output logic [NumSubch-1:0] irq_o
);

  logic rst_sync_n;

  // Configuration and tables
  glb_cfg_t glb_cfg;
  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumSubch-1:0] job_submit;
  job_t [NumSubch-1:0] job;
  logic [NumSubch-1:0] recover;
  logic step_rd_req;
  logic [StepAddrWidth-1:0] step_rd_addr;
  step_entry_t step_rd_data;
  mr_entry_t [MrTableDepth-1:0] mr_table;
  logic init_done;
  logic dly_init_done;
  logic eye_init_done;

  // Slices
  logic slice_start;
  slice_grant_t slice_grant;
  logic owner_valid;
  subch_id_t owner;
  logic [NumSubch-1:0] upd_hold;
  logic [NumSubch-1:0] overdue;
  logic slice_done;
  slice_result_t slice_result;
  logic [NumSubch-1:0] mstr_release;
  logic [NumSubch-1:0] seq_fence;
  err_info_t seq_fence_err;
  logic engine_idle;
  logic [NumSubch-1:0] dirty;
  logic next_valid;
  job_t next_job;
  logic chain_done;
  logic chain_start;

  // Windows
  logic [NumSubch-1:0] mstr_win;
  logic [NumSubch-1:0] mstr_live;
  logic [NumSubch-1:0] upd_win;
  logic [NumSubch-1:0] upd_live;
  logic [NumSubch-1:0] mstr_busy;
  logic [NumSubch-1:0] mstr_ready;
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] upd_want;
  logic [NumSubch-1:0] upd_defer;
  logic [NumSubch-1:0] upd_done;

  // Port stalls
  logic seq_dly_stall;
  logic [NumSubch-1:0] trk_dly_stall;
  logic [NumSubch-1:0] seq_stall_fault;
  logic seq_stall_kill;
  logic [NumSubch-1:0] upd_stall_fault;

  // Compare and eye
  logic cmp_start;
  cmp_step_t cmp_step;
  logic cmp_done;
  logic [NumBits-1:0] cmp_pass;
  logic cmp_timeout;
  logic cmp_issued;
  logic cmp_clear;
  logic [CycleCountWidth-1:0] cmp_timeout_limit;
  logic mrr_start;
  logic mrr_valid;
  logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data;
  logic wr_advance;
  logic eye_valid;
  eye_cmd_t eye_cmd;
  logic [NumBits-1:0] eye_pass;
  logic eye_ready;
  logic eye_result_valid;
  eye_result_t eye_result;
  logic eye_done;

  // Delay sources and shadow reads
  logic seq_dly_valid;
  dly_req_t seq_dly_req;
  logic seq_dly_ready;
  logic seq_dly_done;
  logic seq_dly_drop;
  logic trk_dly_valid;
  dly_req_t trk_dly_req;
  logic trk_dly_ready;
  logic trk_dly_done;
  logic trk_dly_drop;
  logic dly_event_valid;
  dly_event_t dly_event;
  logic seq_shadow_req;
  shadow_addr_t seq_shadow_addr;
  logic seq_shadow_gnt;
  logic seq_shadow_valid;
  shadow_word_t seq_shadow_data;
  logic apb_shadow_req;
  shadow_addr_t apb_shadow_addr;
  logic apb_shadow_gnt;
  logic apb_shadow_valid;
  shadow_word_t apb_shadow_data;

  // Tracking inputs from the sequencer
  logic osc_valid;
  osc_tag_t osc_tag;
  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data;

  // Status
  sched_status_t [NumSubch-1:0] sched_status;
  dfi_status_t [NumSubch-1:0] dfi_status;
  seq_status_t [NumSubch-1:0] seq_status;
  track_status_t [NumSubch-1:0] track_status;

  coc_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  coc_regs #(
    .NumSubch    (NumSubch),
    .NumNibbles  (NumNibbles),
    .NumRanks    (NumRanks),
    .CodeWidth   (CodeWidth),
    .ApbAddrWidth(ApbAddrWidth)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .glb_cfg_o        (glb_cfg),
    .page_cfg_o       (page_cfg),
    .job_submit_o     (job_submit),
    .job_o            (job),
    .recover_o        (recover),
    .step_rd_req_i    (step_rd_req),
    .step_rd_addr_i   (step_rd_addr),
    .step_rd_data_o   (step_rd_data),
    .mr_table_o       (mr_table),
    .shadow_rd_req_o  (apb_shadow_req),
    .shadow_rd_addr_o (apb_shadow_addr),
    .shadow_rd_gnt_i  (apb_shadow_gnt),
    .shadow_rd_valid_i(apb_shadow_valid),
    .shadow_rd_data_i (apb_shadow_data),
    .ram_init_done_i  (dly_init_done & eye_init_done),
    .init_done_o      (init_done),
    .engine_idle_i    (engine_idle),
    .owner_valid_i    (owner_valid),
    .owner_i          (owner),
    .sched_status_i   (sched_status),
    .dfi_status_i     (dfi_status),
    .seq_status_i     (seq_status),
    .track_status_i   (track_status),
    .irq_o            (irq_o)
  );

  coc_sched #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .glb_cfg_i       (glb_cfg),
    .page_cfg_i      (page_cfg),
    .job_submit_i    (job_submit),
    .job_i           (job),
    .fenced_i        (fenced),
    .mstr_busy_i     (mstr_busy),
    .mstr_req_i      (dfi_phymstr_req_o),
    .mstr_ready_i    (mstr_ready),
    .upd_req_i       (dfi_phyupd_req_o),
    .dirty_i         (dirty),
    .overdue_i       (overdue),
    .slice_start_o   (slice_start),
    .slice_grant_o   (slice_grant),
    .owner_valid_o   (owner_valid),
    .owner_o         (owner),
    // The announcement reaches the other units only as the update hold
    // verilator lint_off PINCONNECTEMPTY
    .next_candidate_o(),
    // verilator lint_on PINCONNECTEMPTY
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
    .rst_ni                (rst_sync_n),
    .page_cfg_i            (page_cfg),
    .port_stall_i          (glb_cfg.port_stall),
    .recover_i             (recover),
    .dfi_phymstr_req_o     (dfi_phymstr_req_o),
    .dfi_phymstr_type_o    (dfi_phymstr_type_o),
    .dfi_phymstr_cs_state_o(dfi_phymstr_cs_state_o),
    .dfi_phymstr_ack_i     (dfi_phymstr_ack_i),
    .dfi_phyupd_req_o      (dfi_phyupd_req_o),
    .dfi_phyupd_type_o     (dfi_phyupd_type_o),
    .dfi_phyupd_cs_state_o (dfi_phyupd_cs_state_o),
    .dfi_phyupd_ack_i      (dfi_phyupd_ack_i),
    .slice_start_i         (slice_start),
    .slice_grant_i         (slice_grant),
    .upd_hold_i            (upd_hold),
    .mstr_release_i        (mstr_release),
    .seq_fence_i           (seq_fence),
    .seq_fence_err_i       (seq_fence_err),
    .seq_stall_fault_i     (seq_stall_fault),
    .upd_want_i            (upd_want),
    .upd_defer_i           (upd_defer),
    .upd_done_i            (upd_done),
    .upd_stall_i           (trk_dly_stall),
    .upd_stall_fault_o     (upd_stall_fault),
    .mstr_win_o            (mstr_win),
    .mstr_live_o           (mstr_live),
    .upd_win_o             (upd_win),
    .upd_live_o            (upd_live),
    .mstr_busy_o           (mstr_busy),
    .mstr_ready_o          (mstr_ready),
    .fenced_o              (fenced),
    .status_o              (dfi_status)
  );

  coc_seq #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_seq (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .glb_cfg_i          (glb_cfg),
    .page_cfg_i         (page_cfg),
    .slice_start_i      (slice_start),
    .slice_grant_i      (slice_grant),
    .mstr_win_i         (mstr_win),
    .mstr_live_i        (mstr_live),
    .fenced_i           (fenced),
    .slice_done_o       (slice_done),
    .slice_result_o     (slice_result),
    .mstr_release_o     (mstr_release),
    .fence_o            (seq_fence),
    .fence_err_o        (seq_fence_err),
    .step_rd_req_o      (step_rd_req),
    .step_rd_addr_o     (step_rd_addr),
    .step_rd_data_i     (step_rd_data),
    .mr_table_i         (mr_table),
    .cmd_valid_o        (cmd_valid_o),
    .cmd_ready_i        (cmd_ready_i),
    .cmd_o              (cmd_o),
    .cmp_start_o        (cmp_start),
    .cmp_step_o         (cmp_step),
    .cmp_done_i         (cmp_done),
    .cmp_pass_i         (cmp_pass),
    .cmp_timeout_i      (cmp_timeout),
    .cmp_issued_o       (cmp_issued),
    .cmp_clear_o        (cmp_clear),
    .cmp_timeout_limit_o(cmp_timeout_limit),
    .mrr_start_o        (mrr_start),
    .mrr_valid_i        (mrr_valid),
    .mrr_data_i         (mrr_data),
    .eye_valid_o        (eye_valid),
    .eye_cmd_o          (eye_cmd),
    .eye_pass_o         (eye_pass),
    .eye_ready_i        (eye_ready),
    .eye_result_valid_i (eye_result_valid),
    .eye_result_i       (eye_result),
    .eye_done_i         (eye_done),
    .dly_valid_o        (seq_dly_valid),
    .dly_req_o          (seq_dly_req),
    .dly_ready_i        (seq_dly_ready),
    .dly_done_i         (seq_dly_done),
    .dly_drop_i         (seq_dly_drop),
    .dly_stall_i        (seq_dly_stall),
    .stall_fault_o      (seq_stall_fault),
    .stall_kill_o       (seq_stall_kill),
    .shadow_rd_req_o    (seq_shadow_req),
    .shadow_rd_addr_o   (seq_shadow_addr),
    .shadow_rd_gnt_i    (seq_shadow_gnt),
    .shadow_rd_valid_i  (seq_shadow_valid),
    .shadow_rd_data_i   (seq_shadow_data),
    .osc_valid_o        (osc_valid),
    .osc_tag_o          (osc_tag),
    .osc_data_o         (osc_data),
    .next_valid_i       (next_valid),
    .next_job_i         (next_job),
    .chain_done_o       (chain_done),
    .chain_start_o      (chain_start),
    .engine_idle_o      (engine_idle),
    .dirty_o            (dirty),
    .status_o           (seq_status)
  );

  // A write burst leaves with each WR that transfers
  assign wr_advance = cmd_valid_o & cmd_ready_i & (cmd_o.kind == CMD_WR);

  coc_cmp #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles)
  ) u_cmp (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .data_timeout_i(cmp_timeout_limit),
    .rd_valid_i    (rd_valid_i),
    .rd_data_i     (rd_data_i),
    .wl_valid_i    (wl_valid_i),
    .wl_fb_i       (wl_fb_i),
    .gate_valid_i  (gate_valid_i),
    .gate_dqs_i    (gate_dqs_i),
    .start_i       (cmp_start),
    .step_i        (cmp_step),
    .done_o        (cmp_done),
    .pass_o        (cmp_pass),
    .timeout_o     (cmp_timeout),
    .issued_i      (cmp_issued),
    .clear_i       (cmp_clear),
    .wr_advance_i  (wr_advance),
    .wdata_o       (cmd_wdata_o),
    .mrr_start_i   (mrr_start),
    .mrr_valid_o   (mrr_valid),
    .mrr_data_o    (mrr_data)
  );

  coc_eye #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_eye (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .cmd_valid_i   (eye_valid),
    .cmd_i         (eye_cmd),
    .pass_i        (eye_pass),
    .cmd_ready_o   (eye_ready),
    .result_valid_o(eye_result_valid),
    .result_o      (eye_result),
    .done_o        (eye_done),
    .init_done_o   (eye_init_done)
  );

  coc_track #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_track (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .page_cfg_i       (page_cfg),
    .pd_valid_i       (pd_valid_i),
    .pd_early_i       (pd_early_i),
    .pd_late_i        (pd_late_i),
    .mstr_busy_i      (mstr_busy),
    .fenced_i         (fenced),
    .dirty_i          (dirty),
    .upd_win_i        (upd_win),
    .upd_stop_i       (upd_hold),
    .upd_want_o       (upd_want),
    .upd_defer_o      (upd_defer),
    .upd_done_o       (upd_done),
    .overdue_o        (overdue),
    .dly_valid_o      (trk_dly_valid),
    .dly_req_o        (trk_dly_req),
    .dly_ready_i      (trk_dly_ready),
    .dly_done_i       (trk_dly_done),
    .dly_drop_i       (trk_dly_drop),
    .dly_event_valid_i(dly_event_valid),
    .dly_event_i      (dly_event),
    .osc_valid_i      (osc_valid),
    .osc_tag_i        (osc_tag),
    .osc_data_i       (osc_data),
    .status_o         (track_status)
  );

  coc_dly #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_dly (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .seq_valid_i   (seq_dly_valid),
    .seq_req_i     (seq_dly_req),
    .seq_ready_o   (seq_dly_ready),
    .seq_done_o    (seq_dly_done),
    .seq_drop_o    (seq_dly_drop),
    .trk_valid_i   (trk_dly_valid),
    .trk_req_i     (trk_dly_req),
    .trk_ready_o   (trk_dly_ready),
    .trk_done_o    (trk_dly_done),
    .trk_drop_o    (trk_dly_drop),
    .mstr_live_i   (mstr_live),
    .upd_live_i    (upd_live),
    .seq_stall_o   (seq_dly_stall),
    .trk_stall_o   (trk_dly_stall),
    .seq_kill_i    (seq_stall_kill),
    .trk_kill_i    (upd_stall_fault),
    .dly_valid_o   (dly_valid_o),
    .dly_ready_i   (dly_ready_i),
    .dly_write_o   (dly_write_o),
    .event_valid_o (dly_event_valid),
    .event_o       (dly_event),
    .seq_rd_req_i  (seq_shadow_req),
    .seq_rd_addr_i (seq_shadow_addr),
    .seq_rd_gnt_o  (seq_shadow_gnt),
    .seq_rd_valid_o(seq_shadow_valid),
    .seq_rd_data_o (seq_shadow_data),
    .apb_rd_req_i  (apb_shadow_req),
    .apb_rd_addr_i (apb_shadow_addr),
    .apb_rd_gnt_o  (apb_shadow_gnt),
    .apb_rd_valid_o(apb_shadow_valid),
    .apb_rd_data_o (apb_shadow_data),
    .init_done_o   (dly_init_done)
  );

  // Status outputs
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      fenced_o[s]   = fenced[s];
      busy_o[s]     = sched_status[s].job_active;
      trained_o[s]  = seq_status[s].trained;
      tracking_o[s] = track_status[s].tracking;
    end
  end

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(nibble_range_a, NumNibbles >= 2 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)
  `COC_ASSERT_INIT(code_range_a, CodeWidth >= 4 && CodeWidth <= MaxCodeWidth)
  `COC_ASSERT_INIT(bit_range_a, NumBits <= MaxBits)

  // The engine is never enabled before the RAM sweeps end
  `COC_ASSERT(enable_after_init_a, glb_cfg.engine_enable |-> init_done, clk_i, rst_sync_n)

`ifndef SYNTHESIS
  logic cmd_subch_live;
  logic dly_subch_live;

  always_comb begin
    cmd_subch_live = 1'b0;
    dly_subch_live = 1'b0;
    for (int s = 0; s < NumSubch; s++) begin
      if (cmd_o.subch == subch_id_t'(s)) begin
        cmd_subch_live = mstr_live[s];
      end
      if (dly_write_o.subch == subch_id_t'(s)) begin
        dly_subch_live = mstr_live[s] | upd_live[s];
      end
    end
  end
`endif

  // Commands go only to the owner, inside its live window
  `COC_ASSERT(cmd_owner_a, cmd_valid_o |-> owner_valid && cmd_o.subch == owner, clk_i, rst_sync_n)
  `COC_ASSERT(cmd_window_a, cmd_valid_o |-> cmd_subch_live, clk_i, rst_sync_n)

  // Delay writes only inside a live window of their own subchannel
  `COC_ASSERT(dly_window_a, dly_valid_o |-> dly_subch_live, clk_i, rst_sync_n)

  // At most one window open per subchannel
  `COC_ASSERT(window_exclusive_a, (mstr_win & upd_win) == '0, clk_i, rst_sync_n)

endmodule
