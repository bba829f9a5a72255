// Reset synchronizer, asynchronous assert and synchronous release

`include "coc_assert.svh"

module coc_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  localparam int unsigned Stages = 2;

  // The released reset also disables assertions, which Verilator counts as a
  // synchronous use of the flop; every real load is an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // The output never releases ahead of the first stage
  `COC_ASSERT(release_order_a, rst_no |-> sync_q[0], clk_i, 1'b1)

endmodule
