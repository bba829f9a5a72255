// Formal wrapper of coc_top: window and ownership properties at the ports

module coc_formal_top
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned NumNibbles = 2,
  parameter int unsigned NumRanks = 1,
  parameter int unsigned CodeWidth = 4,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,

  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,

  input  logic [NumSubch-1:0] rd_valid_i,
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i,
  input  logic [NumSubch-1:0] wl_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb_i,
  input  logic [NumSubch-1:0] gate_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs_i,
  input  logic [NumSubch-1:0] pd_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late_i,

  input  logic cmd_ready_i,
  input  logic dly_ready_i
);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [NumSubch-1:0] mstr_req;
  logic [NumSubch-1:0][1:0] mstr_type;
  logic [NumSubch-1:0][NumRanks-1:0] mstr_cs;
  logic [NumSubch-1:0] upd_req;
  logic [NumSubch-1:0][1:0] upd_type;
  logic [NumSubch-1:0][NumRanks-1:0] upd_cs;
  logic cmd_valid;
  cmd_t cmd;
  logic [DataWidth-1:0] cmd_wdata;
  logic dly_valid;
  dly_write_t dly_write;
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] busy;
  logic [NumSubch-1:0] trained;
  logic [NumSubch-1:0] tracking;
  logic [NumSubch-1:0] irq;

  coc_top #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_dut (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .psel_i                (psel_i),
    .penable_i             (penable_i),
    .pwrite_i              (pwrite_i),
    .paddr_i               (paddr_i),
    .pwdata_i              (pwdata_i),
    .pstrb_i               (pstrb_i),
    .pprot_i               (pprot_i),
    .prdata_o              (prdata),
    .pready_o              (pready),
    .pslverr_o             (pslverr),
    .dfi_phymstr_req_o     (mstr_req),
    .dfi_phymstr_type_o    (mstr_type),
    .dfi_phymstr_cs_state_o(mstr_cs),
    .dfi_phymstr_ack_i     (dfi_phymstr_ack_i),
    .dfi_phyupd_req_o      (upd_req),
    .dfi_phyupd_type_o     (upd_type),
    .dfi_phyupd_cs_state_o (upd_cs),
    .dfi_phyupd_ack_i      (dfi_phyupd_ack_i),
    .rd_valid_i            (rd_valid_i),
    .rd_data_i             (rd_data_i),
    .wl_valid_i            (wl_valid_i),
    .wl_fb_i               (wl_fb_i),
    .gate_valid_i          (gate_valid_i),
    .gate_dqs_i            (gate_dqs_i),
    .pd_valid_i            (pd_valid_i),
    .pd_early_i            (pd_early_i),
    .pd_late_i             (pd_late_i),
    .cmd_valid_o           (cmd_valid),
    .cmd_ready_i           (cmd_ready_i),
    .cmd_o                 (cmd),
    .cmd_wdata_o           (cmd_wdata),
    .dly_valid_o           (dly_valid),
    .dly_ready_i           (dly_ready_i),
    .dly_write_o           (dly_write),
    .fenced_o              (fenced),
    .busy_o                (busy),
    .trained_o             (trained),
    .tracking_o            (tracking),
    .irq_o                 (irq)
  );

  // Reset in the first cycle, free afterwards. The synchronizer stages have
  // no clear, so the first cycle also starts with them low, as after a reset
  // held for two edges at power-on.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_dut.u_rst_sync.sync_q == '0);
    end
  end

  // Granted windows, one bit per subchannel
  logic [NumSubch-1:0] mstr_granted;
  logic [NumSubch-1:0] upd_granted;
  logic [NumSubch-1:0] dly_target;
  logic [NumSubch-1:0] cmd_target;

  assign mstr_granted = mstr_req & dfi_phymstr_ack_i;
  assign upd_granted = upd_req & dfi_phyupd_ack_i;

  // Compare state of the last owner: a step, an armed MRR capture or
  // anything in the pipeline
  localparam int unsigned CmpOwnerWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  logic cmp_held;

  assign cmp_held = u_dut.u_cmp.active_q || u_dut.u_cmp.mrr_armed_q || u_dut.u_cmp.s1_valid_q ||
                    u_dut.u_cmp.s1_mrr_q || u_dut.u_cmp.s2_valid_q || u_dut.u_cmp.s3_last_q ||
                    u_dut.u_cmp.mrr_valid_o;

  // An out-of-range subchannel selects no bit and fails the checks below
  always_comb begin
    dly_target = '0;
    cmd_target = '0;
    for (int s = 0; s < NumSubch; s++) begin
      dly_target[s] = (dly_write.subch == subch_id_t'(s));
      cmd_target[s] = (cmd.subch == subch_id_t'(s));
    end
  end

`ifdef COC_FORMAL_WINDOW
  // Delay transfers only inside a granted window of their own subchannel
  always_comb begin
    assert (!(dly_valid && dly_ready_i) || ((dly_target & (mstr_granted | upd_granted)) != '0));
  end

  // The valid alone already obeys the rule
  always_comb begin
    assert (!dly_valid || ((dly_target & (mstr_granted | upd_granted)) != '0));
  end
`endif

`ifdef COC_FORMAL_LEMMAS
  // Invariants that make the port rules inductive: a window flag implies
  // its request, and every queued write and grant names a subchannel of
  // the build. A raised PHY-master request belongs to the scheduler's owner.
  // State codes of the units' local enums are their positions (M_REQ 1,
  // M_WIN 2, ENG_SLICE 1) and must follow the RTL.
  for (genvar s = 0; s < NumSubch; s++) begin : g_lemma
    logic [2:0] mstr_state;

    assign mstr_state = u_dut.u_dfi.g_subch[s].u_mstr.state_q;

    always_comb begin
      assert (u_dut.u_dfi.g_subch[s].u_mstr.req_q == (mstr_state == 3'd1 || mstr_state == 3'd2));
      assert (u_dut.u_dfi.g_subch[s].u_mstr.win_q == (mstr_state == 3'd2));
      assert (!u_dut.u_dfi.g_subch[s].u_upd.win_q || u_dut.u_dfi.g_subch[s].u_upd.req_q);
      assert (!u_dut.u_dfi.g_subch[s].u_mstr.req_q ||
              (u_dut.u_sched.owner_valid_q && 32'(u_dut.u_sched.owner_q) == s));
    end
  end

  always_comb begin
    assert (u_dut.u_sched.owner_valid_q == (u_dut.u_sched.state_q == 2'd1));
    assert (!u_dut.u_sched.start_q ||
            (u_dut.u_sched.owner_valid_q &&
             subch_id_t'(u_dut.u_sched.owner_q) == u_dut.u_sched.grant_q.subch));
    assert (32'(u_dut.u_sched.grant_q.subch) < NumSubch);
  end

  // The sequencer runs a slice only while the scheduler holds it for the
  // same owner, and is idle around each grant and slice end. No command is
  // pending while it is idle or abandoning a lost window.
  logic seq_idle;
  logic seq_owner_match;

  assign seq_idle = (u_dut.u_seq.u_slice.state_q == ST_IDLE);
  assign seq_owner_match = u_dut.u_sched.owner_valid_q &&
                           subch_id_t'(u_dut.u_sched.owner_q) == u_dut.u_seq.u_slice.owner_q;

  always_comb begin
    assert (seq_idle || (seq_owner_match && !u_dut.u_sched.start_q &&
                         !u_dut.u_sched.done_seen_q));
    assert (!u_dut.u_seq.u_slice.slice_done_q || (seq_idle && seq_owner_match &&
                                          !u_dut.u_sched.start_q &&
                                          !u_dut.u_sched.done_seen_q));
    assert (!u_dut.u_sched.start_q || (seq_idle && !u_dut.u_seq.u_slice.slice_done_q));
    assert (!u_dut.u_sched.done_seen_q || (seq_idle && !u_dut.u_seq.u_slice.slice_done_q));
    assert (!(seq_idle || u_dut.u_seq.u_slice.state_q == ST_ABANDON) || !u_dut.u_seq.u_cmd.pend_q);
    // The Vref row loop (VR_IDLE 0, VR_RESTORE 14, VR_RESTORE_WAIT 15,
    // VR_ROLL 16, and the commit states while it rolls a group forward) runs
    // only while the slice waits for it
    assert (u_dut.u_seq.u_vref.state_q == 5'd0 ||
            ((u_dut.u_seq.u_vref.state_q >= 5'd14 || u_dut.u_seq.u_vref.rolling_q) ?
             u_dut.u_seq.u_slice.state_q inside {ST_END_VREF, ST_CLEAN_VREF} :
             u_dut.u_seq.u_slice.state_q == ST_SWEEP));
    assert (!u_dut.u_seq.u_vref.rolling_q || u_dut.u_seq.u_vref.state_q != 5'd0);
    assert (u_dut.u_seq.u_vref.state_q != 5'd16 || u_dut.u_seq.u_vref.rolling_q);
    assert (32'(u_dut.u_seq.u_slice.owner_q) < NumSubch);
    assert (!u_dut.u_seq.u_dly.out_valid_q ||
            32'(u_dut.u_seq.u_dly.out_req_q.write.subch) < NumSubch);
    assert (!u_dut.u_track.req_valid_q || 32'(u_dut.u_track.req_q.write.subch) < NumSubch);
    for (int i = 0; i < 2; i++) begin
      assert (!u_dut.u_dly.b_valid_q[i] || 32'(u_dut.u_dly.b_req_q[i].write.subch) < NumSubch);
      assert (!u_dut.u_dly.c_valid_q[i] || 32'(u_dut.u_dly.c_write_q[i].subch) < NumSubch);
    end
  end
`endif

`ifdef COC_FORMAL_OWNER
  // At most one PHY-master request
  always_comb begin
    assert ((mstr_req & (mstr_req - 1'b1)) == '0);
  end

  // Commands only inside the addressed subchannel's granted PHY-master window
  always_comb begin
    assert (!cmd_valid || ((cmd_target & mstr_granted) != '0));
  end

  // and only to the scheduler's owner
  always_comb begin
    assert (!cmd_valid || (u_dut.owner_valid && cmd.subch == u_dut.owner));
  end

  // Whatever the compare holds belongs to the slice's owner and never
  // outlives a lost window. It may outlive a slice end by one cycle (an MRR
  // capture left armed by its data timeout), so the slice may be idle. This
  // helper makes the next property inductive.
  always_comb begin
    assert (!cmp_held || (u_dut.u_cmp.owner_q == CmpOwnerWidth'(u_dut.u_seq.u_slice.owner_q) &&
                          u_dut.u_seq.u_slice.state_q != ST_ABANDON));
  end

  // A step or MRR for another subchannel finds nothing of the last owner's
  // in the compare (owner_change_idle_a)
  always_comb begin
    assert (!((u_dut.u_cmp.start_i || u_dut.u_cmp.mrr_start_i) && !u_dut.u_cmp.clear_i &&
              CmpOwnerWidth'(u_dut.u_cmp.step_i.subch) != u_dut.u_cmp.owner_q) || !cmp_held);
  end

  // and an MRR never meets a step of another subchannel (mrr_owner_a)
  always_comb begin
    assert (!(u_dut.u_cmp.mrr_start_i && u_dut.u_cmp.active_q) ||
            CmpOwnerWidth'(u_dut.u_cmp.step_i.subch) == u_dut.u_cmp.owner_q);
  end
`endif

endmodule
