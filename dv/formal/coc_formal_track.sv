// Formal wrapper of coc_track: step limit and rank order of tracking writes, page writes in any cycle

module coc_formal_track
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned NumNibbles = 2,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 4
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t [NumSubch-1:0] page_cfg_i,
  input  logic [NumSubch-1:0] pd_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late_i,
  input  logic [NumSubch-1:0] mstr_busy_i,
  input  logic [NumSubch-1:0] fenced_i,
  input  logic [NumSubch-1:0] dirty_i,
  input  logic [NumSubch-1:0] upd_win_i,
  input  logic [NumSubch-1:0] upd_stop_i,
  input  logic dly_ready_i,
  input  logic dly_done_i,
  input  logic dly_drop_i,
  input  logic dly_event_valid_i,
  input  dly_event_t dly_event_i,
  input  logic osc_valid_i,
  input  osc_tag_t osc_tag_i,
  input  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_i
);

  // Largest move that keeps its sign in a CodeWidth-bit code
  localparam int unsigned CodeMoveMax = (1 << (CodeWidth - 1)) - 1;
  localparam int unsigned RankSel = (NumRanks > 1) ? $clog2(NumRanks) : 1;

  logic [NumSubch-1:0] upd_want;
  logic [NumSubch-1:0] upd_done;
  logic dly_valid;
  dly_req_t dly_req;
  track_status_t [NumSubch-1:0] status;

  coc_track #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .page_cfg_i       (page_cfg_i),
    .pd_valid_i       (pd_valid_i),
    .pd_early_i       (pd_early_i),
    .pd_late_i        (pd_late_i),
    .mstr_busy_i      (mstr_busy_i),
    .fenced_i         (fenced_i),
    .dirty_i          (dirty_i),
    .upd_win_i        (upd_win_i),
    .upd_stop_i       (upd_stop_i),
    .upd_want_o       (upd_want),
    .upd_defer_o      (),
    .upd_done_o       (upd_done),
    .overdue_o        (),
    .dly_valid_o      (dly_valid),
    .dly_req_o        (dly_req),
    .dly_ready_i      (dly_ready_i),
    .dly_done_i       (dly_done_i),
    .dly_drop_i       (dly_drop_i),
    .dly_event_valid_i(dly_event_valid_i),
    .dly_event_i      (dly_event_i),
    .osc_valid_i      (osc_valid_i),
    .osc_tag_i        (osc_tag_i),
    .osc_data_i       (osc_data_i),
    .status_o         (status)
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

  // The delay unit reports events only for subchannels, ranks and nibbles of
  // the build, and the sequencer tags counts the same way
  always_comb begin
    assume (!dly_event_valid_i || (32'(dly_event_i.subch) < NumSubch &&
                                   32'(dly_event_i.rank) < NumRanks &&
                                   32'(dly_event_i.nibble) < NumNibbles));
    assume (!osc_valid_i || (32'(osc_tag_i.subch) < NumSubch &&
                             32'(osc_tag_i.rank) < NumRanks));
  end

  // Move carried by the write
  logic signed [CodeWidth-1:0] move;
  logic [CodeWidth-1:0] move_mag;
  logic subch_ok;

  assign move = $signed(dly_req.write.code[CodeWidth-1:0]);
  assign move_mag = move[CodeWidth-1] ? CodeWidth'(-move) : CodeWidth'(move);
  assign subch_ok = 32'(dly_req.write.subch) < NumSubch;

  // Limit of the write the unit issues in this cycle. The unit issues a write
  // one cycle before it is first offered and holds it while the port is not
  // ready. A read DQS move writes every rank and keeps the limit of its first
  // write, from the cycle its PI result becomes pending. Issue and pending
  // result are taken from inside the unit.
  logic [NumSubch-1:0][NumNibbles-1:0] open_q;
  logic [NumSubch-1:0][NumNibbles-1:0][3:0] open_limit_q;
  logic [3:0] offer_limit_q;
  logic [3:0] step;
  logic [3:0] issue_limit;
  logic issue;
  logic issue_rd;

  assign issue = u_dut.req_load;
  assign issue_rd = u_dut.issue_rd;

  always_comb begin
    step = '0;
    for (int s = 0; s < NumSubch; s++) begin
      if (u_dut.req_next.write.subch == subch_id_t'(s)) begin
        step = page_cfg_i[s].track_step;
      end
    end
    issue_limit = (32'(step) > CodeMoveMax) ? 4'(CodeMoveMax) : step;
    for (int s = 0; s < NumSubch; s++) begin
      for (int n = 0; n < NumNibbles; n++) begin
        if (issue_rd && open_q[s][n] && u_dut.req_next.write.subch == subch_id_t'(s) &&
            u_dut.req_next.write.nibble == nibble_id_t'(n)) begin
          issue_limit = open_limit_q[s][n];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_limit_q <= '0;
      offer_limit_q <= '0;
    end else begin
      if (issue) begin
        offer_limit_q <= issue_limit;
      end
      for (int s = 0; s < NumSubch; s++) begin
        for (int n = 0; n < NumNibbles; n++) begin
          if (issue_rd && u_dut.req_next.write.subch == subch_id_t'(s) &&
              u_dut.req_next.write.nibble == nibble_id_t'(n)) begin
            open_q[s][n] <= 1'b1;
            open_limit_q[s][n] <= issue_limit;
          end
          // A disable or fence keeps a started move and its limit
          if (u_dut.integ_we[s][n] && u_dut.pi_out_move != '0) begin
            open_q[s][n] <= 1'b0;
          end
        end
      end
    end
  end

  // Every tracking write is a delta within the step limit of its move
  always_comb begin
    assert (!dly_valid || (subch_ok && dly_req.op == DLY_OP_DELTA &&
                           32'(move_mag) <= 32'(offer_limit_q) &&
                           (32'(dly_req.write.code) >> CodeWidth) == 0));
  end

  // Highest rank of each nibble's read DQS move written in the running batch.
  // A write dropped at a fence is written again in a later batch, so the
  // record starts afresh with every batch.
  logic [NumSubch-1:0][NumNibbles-1:0] written_q;
  logic [NumSubch-1:0][NumNibbles-1:0][RankSel-1:0] top_q;
  logic [NumRanks-1:0] issue_pending;
  logic [NumRanks-1:0] below;
  logic [NumRanks-1:0] done;
  logic issue_written;
  logic [RankSel-1:0] issue_top;
  logic [RankSel-1:0] issue_rank;

  assign issue_rank = RankSel'(u_dut.req_next.write.rank);

  always_comb begin
    issue_pending = '0;
    issue_written = 1'b0;
    issue_top = '0;
    for (int s = 0; s < NumSubch; s++) begin
      for (int n = 0; n < NumNibbles; n++) begin
        if (u_dut.req_next.write.subch == subch_id_t'(s) &&
            u_dut.req_next.write.nibble == nibble_id_t'(n)) begin
          issue_pending = u_dut.pend_rank_q[s][n];
          issue_written = written_q[s][n];
          issue_top = top_q[s][n];
        end
      end
    end
    for (int r = 0; r < NumRanks; r++) begin
      below[r] = RankSel'(r) < issue_rank;
      done[r]  = issue_written && RankSel'(r) <= issue_top;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
      top_q <= '0;
    end else begin
      for (int s = 0; s < NumSubch; s++) begin
        for (int n = 0; n < NumNibbles; n++) begin
          if (!u_dut.draining[s]) begin
            written_q[s][n] <= 1'b0;
          end else if (issue_rd && u_dut.req_next.write.subch == subch_id_t'(s) &&
                       u_dut.req_next.write.nibble == nibble_id_t'(n)) begin
            written_q[s][n] <= 1'b1;
            top_q[s][n] <= issue_rank;
          end
        end
      end
    end
  end

  // Within a batch the writes of a read DQS move go to ascending ranks, and
  // none leaves a lower rank that still owes the move behind
  always_comb begin
    assert (!issue_rd || ((issue_pending & below & ~done) == '0 &&
                          (!issue_written || issue_rank > issue_top)));
  end

endmodule
