// Formal wrapper of two coc_dfi copies: subchannel 0 never changes subchannel 1

module coc_formal_isolation
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned NumRanks = 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Inputs of copy A, and of copy B where B may differ
  input  page_cfg_t [NumSubch-1:0] page_cfg_a_i,
  input  page_cfg_t page_cfg_b_i,
  input  logic [NumSubch-1:0] recover_a_i,
  input  logic recover_b_i,
  input  logic [NumSubch-1:0] mstr_ack_a_i,
  input  logic mstr_ack_b_i,
  input  logic [NumSubch-1:0] upd_ack_a_i,
  input  logic upd_ack_b_i,
  input  logic slice_start_a_i,
  input  slice_grant_t slice_grant_a_i,
  input  logic slice_start_b_i,
  input  slice_grant_t slice_grant_b_i,
  input  logic [NumSubch-1:0] next_candidate_a_i,
  input  logic next_candidate_b_i,
  input  logic [NumSubch-1:0] release_a_i,
  input  logic release_b_i,
  input  logic [NumSubch-1:0] seq_fence_a_i,
  input  logic seq_fence_b_i,
  input  err_info_t seq_fence_err_i,
  input  logic [NumSubch-1:0] upd_want_a_i,
  input  logic upd_want_b_i,
  input  logic [NumSubch-1:0] upd_defer_a_i,
  input  logic upd_defer_b_i,
  input  logic [NumSubch-1:0] upd_done_a_i,
  input  logic upd_done_b_i,
  input  logic [9:0] port_stall_i,
  input  logic [NumSubch-1:0] seq_stall_fault_a_i,
  input  logic seq_stall_fault_b_i,
  input  logic [NumSubch-1:0] upd_stall_a_i,
  input  logic upd_stall_b_i
);

  // Copy B sees the inputs of subchannel 1 unchanged and its own inputs for
  // subchannel 0
  page_cfg_t [NumSubch-1:0] page_cfg_b;
  logic [NumSubch-1:0] recover_b;
  logic [NumSubch-1:0] mstr_ack_b;
  logic [NumSubch-1:0] upd_ack_b;
  logic [NumSubch-1:0] next_candidate_b;
  logic [NumSubch-1:0] release_b;
  logic [NumSubch-1:0] seq_fence_b;
  logic [NumSubch-1:0] upd_want_b;
  logic [NumSubch-1:0] upd_defer_b;
  logic [NumSubch-1:0] upd_done_b;
  logic [NumSubch-1:0] seq_stall_fault_b;
  logic [NumSubch-1:0] upd_stall_b;

  always_comb begin
    page_cfg_b = page_cfg_a_i;
    page_cfg_b[0] = page_cfg_b_i;
    recover_b = {recover_a_i[1], recover_b_i};
    mstr_ack_b = {mstr_ack_a_i[1], mstr_ack_b_i};
    upd_ack_b = {upd_ack_a_i[1], upd_ack_b_i};
    next_candidate_b = {next_candidate_a_i[1], next_candidate_b_i};
    release_b = {release_a_i[1], release_b_i};
    seq_fence_b = {seq_fence_a_i[1], seq_fence_b_i};
    upd_want_b = {upd_want_a_i[1], upd_want_b_i};
    upd_defer_b = {upd_defer_a_i[1], upd_defer_b_i};
    upd_done_b = {upd_done_a_i[1], upd_done_b_i};
    seq_stall_fault_b = {seq_stall_fault_a_i[1], seq_stall_fault_b_i};
    upd_stall_b = {upd_stall_a_i[1], upd_stall_b_i};
  end

  // Slice starts for subchannel 1 are the same in both copies
  logic start_one_a;
  logic start_one_b;

  assign start_one_a = slice_start_a_i && slice_grant_a_i.subch == subch_id_t'(1);
  assign start_one_b = slice_start_b_i && slice_grant_b_i.subch == subch_id_t'(1);

  always_comb begin
    assume (start_one_a == start_one_b);
    assume (!start_one_a || slice_grant_a_i == slice_grant_b_i);
  end

  typedef struct packed {
    logic mstr_req;
    logic [1:0] mstr_type;
    logic [NumRanks-1:0] mstr_cs;
    logic upd_req;
    logic [1:0] upd_type;
    logic [NumRanks-1:0] upd_cs;
    logic mstr_win;
    logic mstr_live;
    logic upd_win;
    logic upd_live;
    logic mstr_busy;
    logic mstr_ready;
    logic fenced;
    dfi_status_t status;
  } view_t;

  view_t [1:0] view;

  for (genvar c = 0; c < 2; c++) begin : g_copy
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
    dfi_status_t [NumSubch-1:0] status;

    coc_dfi #(
      .NumSubch(NumSubch),
      .NumRanks(NumRanks)
    ) u_dfi (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .page_cfg_i            (c == 0 ? page_cfg_a_i : page_cfg_b),
      .port_stall_i          (port_stall_i),
      .recover_i             (c == 0 ? recover_a_i : recover_b),
      .dfi_phymstr_req_o     (mstr_req),
      .dfi_phymstr_type_o    (mstr_type),
      .dfi_phymstr_cs_state_o(mstr_cs),
      .dfi_phymstr_ack_i     (c == 0 ? mstr_ack_a_i : mstr_ack_b),
      .dfi_phyupd_req_o      (upd_req),
      .dfi_phyupd_type_o     (upd_type),
      .dfi_phyupd_cs_state_o (upd_cs),
      .dfi_phyupd_ack_i      (c == 0 ? upd_ack_a_i : upd_ack_b),
      .slice_start_i         (c == 0 ? slice_start_a_i : slice_start_b_i),
      .slice_grant_i         (c == 0 ? slice_grant_a_i : slice_grant_b_i),
      .upd_hold_i            (c == 0 ? next_candidate_a_i : next_candidate_b),
      .mstr_release_i        (c == 0 ? release_a_i : release_b),
      .seq_fence_i           (c == 0 ? seq_fence_a_i : seq_fence_b),
      .seq_fence_err_i       (seq_fence_err_i),
      .seq_stall_fault_i     (c == 0 ? seq_stall_fault_a_i : seq_stall_fault_b),
      .upd_want_i            (c == 0 ? upd_want_a_i : upd_want_b),
      .upd_defer_i           (c == 0 ? upd_defer_a_i : upd_defer_b),
      .upd_done_i            (c == 0 ? upd_done_a_i : upd_done_b),
      .upd_stall_i           (c == 0 ? upd_stall_a_i : upd_stall_b),
      .upd_stall_fault_o     (),
      .mstr_win_o            (mstr_win),
      .mstr_live_o           (mstr_live),
      .upd_win_o             (upd_win),
      .upd_live_o            (upd_live),
      .mstr_busy_o           (mstr_busy),
      .mstr_ready_o          (mstr_ready),
      .fenced_o              (fenced),
      .status_o              (status)
    );

    assign view[c] = '{
        mstr_req: mstr_req[1],
        mstr_type: mstr_type[1],
        mstr_cs: mstr_cs[1],
        upd_req: upd_req[1],
        upd_type: upd_type[1],
        upd_cs: upd_cs[1],
        mstr_win: mstr_win[1],
        mstr_live: mstr_live[1],
        upd_win: upd_win[1],
        upd_live: upd_live[1],
        mstr_busy: mstr_busy[1],
        mstr_ready: mstr_ready[1],
        fenced: fenced[1],
        status: status[1]
    };
  end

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

  // Everything subchannel 1 shows is the same in both copies
  always_comb begin
    assert (view[0] == view[1]);
  end

`ifdef COC_FORMAL_LEMMAS
  // The whole state of subchannel 1 is the same in both copies
  always_comb begin
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.state_q == g_copy[1].u_dfi.g_subch[1].u_mstr.state_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.count_q == g_copy[1].u_dfi.g_subch[1].u_mstr.count_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.req_q == g_copy[1].u_dfi.g_subch[1].u_mstr.req_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.win_q == g_copy[1].u_dfi.g_subch[1].u_mstr.win_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.type_q == g_copy[1].u_dfi.g_subch[1].u_mstr.type_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.cs_q == g_copy[1].u_dfi.g_subch[1].u_mstr.cs_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.seq_pending_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.seq_pending_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.seq_cause_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.seq_cause_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.recover_armed_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.recover_armed_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.low_count_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.low_count_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.recovered_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.recovered_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.state_q == g_copy[1].u_dfi.g_subch[1].u_upd.state_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.count_q == g_copy[1].u_dfi.g_subch[1].u_upd.count_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.req_q == g_copy[1].u_dfi.g_subch[1].u_upd.req_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.win_q == g_copy[1].u_dfi.g_subch[1].u_upd.win_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.type_q == g_copy[1].u_dfi.g_subch[1].u_upd.type_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.cs_q == g_copy[1].u_dfi.g_subch[1].u_upd.cs_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.refused_q ==
            g_copy[1].u_dfi.g_subch[1].u_upd.refused_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.timed_out_q ==
            g_copy[1].u_dfi.g_subch[1].u_upd.timed_out_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_mstr.release_timeout_q ==
            g_copy[1].u_dfi.g_subch[1].u_mstr.release_timeout_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.stall_limit_q ==
            g_copy[1].u_dfi.g_subch[1].u_upd.stall_limit_q);
    assert (g_copy[0].u_dfi.g_subch[1].u_upd.stall_count_q ==
            g_copy[1].u_dfi.g_subch[1].u_upd.stall_count_q);
    assert (g_copy[0].u_dfi.g_subch[1].fence_event_q == g_copy[1].u_dfi.g_subch[1].fence_event_q);
    assert (g_copy[0].u_dfi.g_subch[1].cause_q == g_copy[1].u_dfi.g_subch[1].cause_q);
  end
`endif

endmodule
