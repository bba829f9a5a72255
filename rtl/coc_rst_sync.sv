// Reset synchronizer, assert and release both at a rising edge of clk_i

`include "coc_assert.svh"

module coc_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  localparam int unsigned Stages = 2;

  // The stages sample rst_ni with no clear of their own, so the block's reset
  // asserts and releases only just after a rising edge. The memory controller
  // and the PHY are not reset and sample our outputs at every edge. The last
  // stage drives the clears of the block, while the first stage and the
  // assertions' disable conditions read the same vector synchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[Stages-2:0], rst_ni};
  end

  assign rst_no = sync_q[Stages-1];

  // Stage order
  `COC_ASSERT(assert_order_a, !sync_q[0] |=> !sync_q[1], clk_i, 1'b1)
  `COC_ASSERT(release_order_a, sync_q[0] |=> sync_q[1], clk_i, 1'b1)

endmodule
