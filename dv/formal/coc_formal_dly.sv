// Formal wrapper of coc_dfi and coc_dly: windows, stall counts and re-offers

module coc_formal_dly
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned NumNibbles = 2,
  parameter int unsigned NumRanks = 1,
  parameter int unsigned CodeWidth = 4
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t [NumSubch-1:0] page_cfg_i,
  input  logic [NumSubch-1:0] recover_i,
  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,
  input  logic slice_start_i,
  input  slice_grant_t slice_grant_i,
  input  logic [NumSubch-1:0] next_candidate_i,
  input  logic [NumSubch-1:0] mstr_release_i,
  input  logic [NumSubch-1:0] seq_fence_i,
  input  err_info_t seq_fence_err_i,
  input  logic [NumSubch-1:0] upd_want_i,
  input  logic [NumSubch-1:0] upd_defer_i,
  input  logic [NumSubch-1:0] upd_done_i,
  input  logic [9:0] port_stall_i,
  input  logic [NumSubch-1:0] seq_stall_fault_i,

  input  logic seq_valid_i,
  input  dly_req_t seq_req_i,
  input  logic trk_valid_i,
  input  dly_req_t trk_req_i,
  input  logic dly_ready_i,
  input  logic seq_rd_req_i,
  input  shadow_addr_t seq_rd_addr_i,
  input  logic apb_rd_req_i,
  input  shadow_addr_t apb_rd_addr_i
);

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
  logic seq_stall;
  logic [NumSubch-1:0] trk_stall;
  logic [NumSubch-1:0] upd_stall_fault;

  coc_dfi #(
    .NumSubch(NumSubch),
    .NumRanks(NumRanks)
  ) u_dfi (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .page_cfg_i            (page_cfg_i),
    .port_stall_i          (port_stall_i),
    .recover_i             (recover_i),
    .dfi_phymstr_req_o     (mstr_req),
    .dfi_phymstr_type_o    (mstr_type),
    .dfi_phymstr_cs_state_o(mstr_cs),
    .dfi_phymstr_ack_i     (dfi_phymstr_ack_i),
    .dfi_phyupd_req_o      (upd_req),
    .dfi_phyupd_type_o     (upd_type),
    .dfi_phyupd_cs_state_o (upd_cs),
    .dfi_phyupd_ack_i      (dfi_phyupd_ack_i),
    .slice_start_i         (slice_start_i),
    .slice_grant_i         (slice_grant_i),
    .upd_hold_i            (next_candidate_i),
    .mstr_release_i        (mstr_release_i),
    .seq_fence_i           (seq_fence_i),
    .seq_fence_err_i       (seq_fence_err_i),
    .seq_stall_fault_i     (seq_stall_fault_i),
    .upd_want_i            (upd_want_i),
    .upd_defer_i           (upd_defer_i),
    .upd_done_i            (upd_done_i),
    .upd_stall_i           (trk_stall),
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

  logic seq_ready;
  logic seq_done;
  logic seq_drop;
  logic trk_ready;
  logic trk_done;
  logic trk_drop;
  logic dly_valid;
  dly_write_t dly_write;
  logic event_valid;
  dly_event_t dly_event;
  logic seq_rd_gnt;
  logic seq_rd_valid;
  shadow_word_t seq_rd_data;
  logic apb_rd_gnt;
  logic apb_rd_valid;
  shadow_word_t apb_rd_data;
  logic init_done;

  coc_dly #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_dly (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .seq_valid_i   (seq_valid_i),
    .seq_req_i     (seq_req_i),
    .seq_ready_o   (seq_ready),
    .seq_done_o    (seq_done),
    .seq_drop_o    (seq_drop),
    .trk_valid_i   (trk_valid_i),
    .trk_req_i     (trk_req_i),
    .trk_ready_o   (trk_ready),
    .trk_done_o    (trk_done),
    .trk_drop_o    (trk_drop),
    .mstr_live_i   (mstr_live),
    .upd_live_i    (upd_live),
    .seq_stall_o   (seq_stall),
    .trk_stall_o   (trk_stall),
    .seq_kill_i    (|seq_stall_fault_i),
    .trk_kill_i    (upd_stall_fault),
    .dly_valid_o   (dly_valid),
    .dly_ready_i   (dly_ready_i),
    .dly_write_o   (dly_write),
    .event_valid_o (event_valid),
    .event_o       (dly_event),
    .seq_rd_req_i  (seq_rd_req_i),
    .seq_rd_addr_i (seq_rd_addr_i),
    .seq_rd_gnt_o  (seq_rd_gnt),
    .seq_rd_valid_o(seq_rd_valid),
    .seq_rd_data_o (seq_rd_data),
    .apb_rd_req_i  (apb_rd_req_i),
    .apb_rd_addr_i (apb_rd_addr_i),
    .apb_rd_gnt_o  (apb_rd_gnt),
    .apb_rd_valid_o(apb_rd_valid),
    .apb_rd_data_o (apb_rd_data),
    .init_done_o   (init_done)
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

  // Both sources name subchannels of the build, as the sequencer and
  // tracking do
  always_comb begin
    assume (!seq_valid_i || 32'(seq_req_i.write.subch) < NumSubch);
    assume (!trk_valid_i || 32'(trk_req_i.write.subch) < NumSubch);
  end

  // Delay transfers only inside a granted window of their own subchannel
  logic [NumSubch-1:0] granted;
  logic [NumSubch-1:0] target;

  assign granted = (mstr_req & dfi_phymstr_ack_i) | (upd_req & dfi_phyupd_ack_i);

  always_comb begin
    target = '0;
    for (int s = 0; s < NumSubch; s++) begin
      target[s] = (dly_write.subch == subch_id_t'(s));
    end
  end

  always_comb begin
    assert (!(dly_valid && dly_ready_i) || ((target & granted) != '0));
    assert (!dly_valid || ((target & granted) != '0));
  end

  // Stall counts against the rule seen at the ports. A write of a window waits
  // from its first cycle on offer until it transfers, its window is gone or a
  // fence drops it, and each cycle of the wait counts while the window is
  // live, except a first cycle on offer when the other kind had no write on
  // offer in the cycle before, and the cycle right after a transfer of the
  // same kind.
  logic [NumSubch-1:0] mstr_offer;
  logic [NumSubch-1:0] upd_offer;
  logic [NumSubch-1:0] mstr_gone;
  logic [NumSubch-1:0] upd_gone;
  logic [NumSubch-1:0] mstr_wait;
  logic [NumSubch-1:0] upd_wait;
  logic [NumSubch-1:0] mstr_count;
  logic [NumSubch-1:0] upd_count;
  logic [NumSubch-1:0] mstr_live_q;
  logic [NumSubch-1:0] upd_live_q;
  logic [NumSubch-1:0] mstr_waited_q;
  logic [NumSubch-1:0] upd_waited_q;
  logic mstr_offer_q;
  logic upd_offer_q;
  logic mstr_xfer_q;
  logic upd_xfer_q;

  assign mstr_offer = dly_valid ? (target & mstr_live) : '0;
  assign upd_offer = dly_valid ? (target & upd_live) : '0;

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      mstr_gone[s] = (|seq_stall_fault_i) || (!mstr_live[s] && !mstr_live_q[s]);
      upd_gone[s] = upd_stall_fault[s] || (!upd_live[s] && !upd_live_q[s]);
      mstr_wait[s] = !(mstr_offer[s] && dly_ready_i) && !mstr_gone[s] &&
                     (mstr_offer[s] || mstr_waited_q[s]);
      upd_wait[s] = !(upd_offer[s] && dly_ready_i) && !upd_gone[s] &&
                    (upd_offer[s] || upd_waited_q[s]);
      mstr_count[s] = mstr_live[s] && mstr_wait[s] && !mstr_xfer_q &&
                      !(mstr_offer[s] && !mstr_waited_q[s] && !upd_offer_q);
      upd_count[s] = upd_live[s] && upd_wait[s] && !upd_xfer_q &&
                     !(upd_offer[s] && !upd_waited_q[s] && !mstr_offer_q);
    end
  end

  // Free slice starts can open both windows of a subchannel here, which the
  // scheduler never does, and then the ports cannot tell the two streams
  // apart. The model forgets its waits then, and the check rests until both
  // port slots have emptied.
  logic both_live;
  logic blind_q;

  assign both_live = (mstr_live & upd_live) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstr_live_q <= '0;
      upd_live_q <= '0;
      mstr_waited_q <= '0;
      upd_waited_q <= '0;
      mstr_offer_q <= 1'b0;
      upd_offer_q <= 1'b0;
      mstr_xfer_q <= 1'b0;
      upd_xfer_q <= 1'b0;
      blind_q <= 1'b0;
    end else begin
      mstr_live_q <= mstr_live;
      upd_live_q <= upd_live;
      mstr_waited_q <= (both_live || blind_q) ? '0 : mstr_wait;
      upd_waited_q <= (both_live || blind_q) ? '0 : upd_wait;
      mstr_offer_q <= |mstr_offer;
      upd_offer_q <= |upd_offer;
      mstr_xfer_q <= dly_ready_i && (|mstr_offer);
      upd_xfer_q <= dly_ready_i && (|upd_offer);
      blind_q <= both_live || (blind_q && (u_dly.c_valid_q != '0));
    end
  end

  always_comb begin
    if (rst_ni && !both_live && !blind_q) begin
      assert (seq_stall == (|mstr_count));
      assert (trk_stall == upd_count);
    end
  end

  // A refused write is on offer again, unchanged, within two cycles, unless
  // its window has gone or its subchannel is fenced. One tracker per window
  // kind, because the two kinds alternate at the port.
  logic [1:0] held_q;
  logic [1:0][1:0] held_age_q;
  dly_write_t [1:0] held_write_q;
  logic [1:0] held_shown;
  logic [1:0] held_gone;
  logic [1:0] held_kill;
  logic [1:0] held_killed_q;
  logic [1:0] refused;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      held_shown[k] = dly_valid && dly_write == held_write_q[k];
      // The kill inputs are free here and need not name the write's subchannel
      held_kill[k] = (k == 0) ? (|seq_stall_fault_i) : upd_stall_fault[held_write_q[k].subch];
      held_gone[k] = fenced[held_write_q[k].subch] || held_kill[k] || held_killed_q[k] ||
                     ((k == 0) ? !mstr_live[held_write_q[k].subch] : !upd_live[held_write_q[k].subch]);
    end
    refused[0] = dly_valid && !dly_ready_i && mstr_live[dly_write.subch] && !both_live;
    refused[1] = dly_valid && !dly_ready_i && upd_live[dly_write.subch] && !both_live;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_age_q <= '0;
      held_write_q <= '0;
      held_killed_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        held_killed_q[k] <= held_q[k] && (held_kill[k] || held_killed_q[k]);
        if (refused[k]) begin
          held_q[k] <= 1'b1;
          held_age_q[k] <= '0;
          held_write_q[k] <= dly_write;
          held_killed_q[k] <= 1'b0;
        end else if (held_q[k] && (held_shown[k] || held_gone[k] || both_live)) begin
          held_q[k] <= 1'b0;
        end else if (held_q[k] && held_age_q[k] != 2'd3) begin
          held_age_q[k] <= held_age_q[k] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        assert (!held_q[k] || held_age_q[k] <= 2'd1 || held_gone[k] || both_live);
      end
    end
  end

  // Each slot that holds a write is offered at least every other cycle
  logic [1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        passed_q[i] <= u_dly.c_valid_q[i] && 32'(u_dly.sel) != i && !u_dly.c_leave[i];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < 2; i++) begin
        assert (!passed_q[i] || 32'(u_dly.sel) == i);
      end
    end
  end

  // Shares at stage A. An APB read is held until granted, as coc_regs holds
  // it, and is granted at the latest in the 17th cycle of its request. The
  // sequencer never waits two cycles in a row, and tracking does only around
  // a reserve cycle.
  logic apb_waiting_q;
  logic [4:0] apb_age_q;
  logic seq_waited_q;
  logic trk_waited_q;
  logic apb_take_q;
  logic seq_held;
  logic trk_held;

  assign seq_held = u_dly.want[0] && !u_dly.seq_ready_o;
  assign trk_held = u_dly.want[1] && !u_dly.trk_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_waiting_q <= 1'b0;
      apb_age_q <= '0;
      seq_waited_q <= 1'b0;
      trk_waited_q <= 1'b0;
      apb_take_q <= 1'b0;
    end else begin
      apb_waiting_q <= apb_rd_req_i && !apb_rd_gnt;
      if (init_done && apb_rd_req_i && !apb_rd_gnt) begin
        if (apb_age_q != 5'd31) begin
          apb_age_q <= apb_age_q + 1'b1;
        end
      end else begin
        apb_age_q <= '0;
      end
      seq_waited_q <= seq_held;
      trk_waited_q <= trk_held;
      apb_take_q <= u_dly.apb_take;
    end
  end

  always_comb begin
    if (rst_ni && apb_waiting_q) begin
      assume (apb_rd_req_i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (apb_age_q <= 5'd16);
      assert (!(seq_waited_q && seq_held));
      assert (!(trk_waited_q && trk_held) || u_dly.apb_take || apb_take_q);
    end
  end

endmodule
