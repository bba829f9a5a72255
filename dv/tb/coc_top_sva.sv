// Port properties of coc_top

module coc_top_sva
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic [NumSubch-1:0] dfi_phymstr_req_i,
  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,
  input  logic [NumSubch-1:0] dfi_phyupd_req_i,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,

  input  logic cmd_valid_i,
  input  logic cmd_ready_i,
  input  cmd_t cmd_i,
  input  logic [DataWidth-1:0] cmd_wdata_i,

  input  logic dly_valid_i,
  input  logic dly_ready_i,
  input  dly_write_t dly_write_i,

  input  logic pready_i,
  input  logic pslverr_i,
  input  logic [NumSubch-1:0] fenced_i,
  input  logic [NumSubch-1:0] busy_i,
  input  logic [NumSubch-1:0] trained_i,
  input  logic [NumSubch-1:0] tracking_i,
  input  logic [NumSubch-1:0] irq_i
);

  // Window of the addressed subchannel in this cycle
  logic cmd_in_range;
  logic cmd_window;
  logic dly_in_range;
  logic dly_window;
  logic dly_mstr_ack;
  logic dly_upd_ack;

  assign cmd_in_range = cmd_i.subch < NumSubch;
  assign cmd_window = cmd_in_range && dfi_phymstr_req_i[cmd_i.subch] &&
                      dfi_phymstr_ack_i[cmd_i.subch];
  assign dly_in_range = dly_write_i.subch < NumSubch;
  assign dly_mstr_ack = dly_in_range && dfi_phymstr_ack_i[dly_write_i.subch];
  assign dly_upd_ack = dly_in_range && dfi_phyupd_ack_i[dly_write_i.subch];
  assign dly_window = dly_in_range &&
                      ((dfi_phymstr_req_i[dly_write_i.subch] && dly_mstr_ack) ||
                       (dfi_phyupd_req_i[dly_write_i.subch] && dly_upd_ack));

  // Previous cycle of each port
  logic cmd_stalled_q;
  cmd_t cmd_q;
  logic [DataWidth-1:0] cmd_wdata_q;
  logic cmd_ack_q;
  logic dly_stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_stalled_q <= 1'b0;
      cmd_q <= '0;
      cmd_wdata_q <= '0;
      cmd_ack_q <= 1'b0;
      dly_stalled_q <= 1'b0;
    end else begin
      cmd_stalled_q <= cmd_valid_i && !cmd_ready_i;
      cmd_q <= cmd_i;
      cmd_wdata_q <= cmd_wdata_i;
      cmd_ack_q <= cmd_window;
      dly_stalled_q <= dly_valid_i && !dly_ready_i;
    end
  end

  logic cmd_ack_fell;
  logic cmd_held;

  assign cmd_ack_fell = cmd_ack_q && cmd_q.subch < NumSubch && !dfi_phymstr_ack_i[cmd_q.subch];
  assign cmd_held = cmd_valid_i && cmd_i == cmd_q &&
                    (cmd_i.kind != CMD_WR || cmd_wdata_i == cmd_wdata_q);

  // Ownership and windows
  cmd_only_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> cmd_window)
    else coc_tb_pkg::tb_fail($sformatf("assertion cmd_only_in_window: subch %0d kind %s",
                                       cmd_i.subch, cmd_i.kind.name()));

  cmd_rank_in_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i |-> cmd_i.rank < NumRanks)
    else coc_tb_pkg::tb_fail("assertion cmd_rank_in_range");

  dly_only_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dly_valid_i |-> dly_window)
    else coc_tb_pkg::tb_fail($sformatf("assertion dly_only_in_window: subch %0d field %s",
                                       dly_write_i.subch, dly_write_i.field.name()));

  dly_target_in_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dly_valid_i |-> dly_write_i.rank < NumRanks && dly_write_i.nibble < NumNibbles &&
                    dly_write_i.field <= DLY_HOST_VREF)
    else coc_tb_pkg::tb_fail("assertion dly_target_in_range");

  dly_code_width: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dly_valid_i |-> (dly_write_i.code >> CodeWidth) == '0)
    else coc_tb_pkg::tb_fail($sformatf("assertion dly_code_width: code 0x%0h",
                                       dly_write_i.code));

  for (genvar s = 0; s < NumSubch; s++) begin : gen_subch
    one_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dfi_phymstr_req_i[s] && dfi_phyupd_req_i[s]))
      else coc_tb_pkg::tb_fail($sformatf("assertion one_request: subch %0d", s));
  end

  // Command stability until transfer. A stalled valid may also fall at a
  // port-stall fence, which shows as the subchannel fenced in the next cycle.
  logic cmd_withdrawn;
  logic cmd_withdrawn_q;
  subch_id_t cmd_withdrawn_subch_q;

  assign cmd_withdrawn = cmd_stalled_q && !cmd_held && !cmd_ack_fell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_withdrawn_q <= 1'b0;
      cmd_withdrawn_subch_q <= '0;
    end else begin
      cmd_withdrawn_q <= cmd_withdrawn;
      cmd_withdrawn_subch_q <= cmd_q.subch;
    end
  end

  cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_withdrawn |-> !cmd_valid_i && cmd_q.subch < NumSubch)
    else coc_tb_pkg::tb_fail("assertion cmd_stable");

  cmd_withdrawn_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_withdrawn_q |-> fenced_i[cmd_withdrawn_subch_q])
    else coc_tb_pkg::tb_fail("assertion cmd_withdrawn_fenced");

  // Delay writes: sequencer and tracking writes alternate while both wait, so
  // a refused write may give way for one cycle to a write of another
  // subchannel. It must be on offer again, unchanged, two cycles after the
  // refusal at the latest, unless its acknowledge has fallen or its
  // subchannel has been fenced. One tracker per window kind.
  logic [1:0] dly_refused;
  logic [1:0] dly_pend_q;
  logic [1:0][1:0] dly_pend_age_q;
  dly_write_t [1:0] dly_pend_write_q;
  logic [1:0] dly_pend_shown;
  logic [1:0] dly_pend_gone;

  assign dly_refused[0] = dly_valid_i && !dly_ready_i && dly_mstr_ack;
  assign dly_refused[1] = dly_valid_i && !dly_ready_i && dly_upd_ack;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      dly_pend_shown[k] = dly_valid_i && dly_write_i == dly_pend_write_q[k];
      dly_pend_gone[k] = dly_pend_write_q[k].subch >= NumSubch ||
                         fenced_i[dly_pend_write_q[k].subch] ||
                         ((k == 0) ? !dfi_phymstr_ack_i[dly_pend_write_q[k].subch] :
                                     !dfi_phyupd_ack_i[dly_pend_write_q[k].subch]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dly_pend_q <= '0;
      dly_pend_age_q <= '0;
      dly_pend_write_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (dly_refused[k]) begin
          dly_pend_q[k] <= 1'b1;
          dly_pend_age_q[k] <= '0;
          dly_pend_write_q[k] <= dly_write_i;
        end else if (dly_pend_q[k] && (dly_pend_shown[k] || dly_pend_gone[k])) begin
          dly_pend_q[k] <= 1'b0;
        end else if (dly_pend_q[k] && dly_pend_age_q[k] != 2'd3) begin
          dly_pend_age_q[k] <= dly_pend_age_q[k] + 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : gen_dly_kind
    dly_gives_way: assert property (@(posedge clk_i) disable iff (!rst_ni)
      dly_pend_q[k] && !dly_pend_shown[k] && dly_valid_i |->
        dly_write_i.subch != dly_pend_write_q[k].subch)
      else coc_tb_pkg::tb_fail($sformatf("assertion dly_gives_way: subch %0d", dly_write_i.subch));

    dly_offered_again: assert property (@(posedge clk_i) disable iff (!rst_ni)
      dly_pend_q[k] && dly_pend_age_q[k] >= 2'd2 |-> dly_pend_gone[k])
      else coc_tb_pkg::tb_fail($sformatf("assertion dly_offered_again: subch %0d field %s",
                                         dly_pend_write_q[k].subch,
                                         dly_pend_write_q[k].field.name()));
  end

  // Valid withdrawn without a transfer
  cmd_withdrawn_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_stalled_q && !cmd_valid_i);
  dly_withdrawn_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dly_stalled_q && !dly_valid_i);

  // Known outputs out of reset
  outputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({cmd_valid_i, dly_valid_i, dfi_phymstr_req_i, dfi_phyupd_req_i, pready_i,
                 fenced_i, busy_i, trained_i, tracking_i, irq_i}))
    else coc_tb_pkg::tb_fail("assertion outputs_known");

  // Outputs low in every cycle the block spends in reset. rst_ni here is the
  // block's own reset, which follows the port by two rising edges.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_outputs_low: assert (!cmd_valid_i && !dly_valid_i && dfi_phymstr_req_i == '0 &&
                                 dfi_phyupd_req_i == '0 && !pready_i && !pslverr_i &&
                                 fenced_i == '0 && busy_i == '0 && trained_i == '0 &&
                                 tracking_i == '0 && irq_i == '0)
        else coc_tb_pkg::tb_fail("assertion reset_outputs_low");
    end
  end

endmodule
