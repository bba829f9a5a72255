// Fairness rule of the setting checker
//
// The checker's multiplier works one step of the rule a cycle, and this unit
// supplies the operands and collects the products. A walk starts with one
// product for the whole round, then takes six per page, and the two sides of
// a page's inequality are summed, scaled and compared over two more cycles.

`include "coc_assert.svh"

// verilator lint_off SYNCASYNCNET
module coc_regs_fair
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned MulWidth = 17,
  localparam int unsigned ProductWidth = 2 * MulWidth,
  localparam int unsigned IndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Sums over the enabled pages from the last quantum pass
  input  logic [MulWidth-1:0] quantum_sum_i,
  input  logic [MulWidth-1:0] swing_sum_i,
  input  logic [MulWidth-1:0] handoff_sum_i,
  input  logic [MulWidth-1:0] round_i,
  input  logic misfit_i,

  // Step being issued and the page's terms
  input  fair_step_e step_i,
  input  logic [SliceWidth-1:0] share_i,
  input  logic [13:0] swing_i,
  output logic [MulWidth-1:0] mul_a_o,
  output logic [MulWidth-1:0] mul_b_o,

  // Product of a step, two cycles after its issue
  input  logic use_valid_i,
  input  fair_step_e use_step_i,
  input  logic [IndexWidth-1:0] use_index_i,
  input  logic use_enable_i,
  input  logic [ProductWidth-1:0] product_i,

  // Drops the steps in flight
  input  logic flush_i,

  output logic [NumSubch-1:0] unfair_o
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned WindowShift = 18;
  localparam int unsigned PartShift = 17;
  localparam int unsigned FloorWidth = 34;
  localparam int unsigned DeviationWidth = 30;
  localparam int unsigned SideWidth = 52;

  // Operands
  logic [FloorWidth-1:0] floor_q;
  logic [DeviationWidth-1:0] deviation_q;

  always_comb begin
    unique case (step_i)
      FAIR_ROUND: begin
        mul_a_o = handoff_sum_i;
        mul_b_o = {quantum_sum_i[MulWidth-2:0], 1'b0} + swing_sum_i;
      end
      FAIR_OWN: begin
        mul_a_o = quantum_sum_i - MulWidth'(share_i);
        mul_b_o = MulWidth'(share_i) + MulWidth'(swing_i);
      end
      FAIR_REST: begin
        mul_a_o = MulWidth'(share_i);
        mul_b_o = swing_sum_i - MulWidth'(swing_i);
      end
      FAIR_FLOOR_LOW: begin
        mul_a_o = MulWidth'(share_i);
        mul_b_o = floor_q[PartShift-1:0];
      end
      FAIR_FLOOR_HIGH: begin
        mul_a_o = MulWidth'(share_i);
        mul_b_o = floor_q[FloorWidth-1:PartShift];
      end
      FAIR_ERROR_LOW: begin
        mul_a_o = round_i;
        mul_b_o = deviation_q[PartShift-1:0];
      end
      default: begin
        mul_a_o = round_i;
        mul_b_o = MulWidth'(deviation_q[DeviationWidth-1:PartShift]);
      end
    endcase
  end

  // Products
  logic [FloorWidth:0] window_term;
  logic floor_short_q;
  logic misfit_q;
  logic [DeviationWidth-1:0] own_q;
  logic [SideWidth-1:0] allowed_q;
  logic [SideWidth-1:0] weighted_q;

  assign window_term = (FloorWidth + 1)'(quantum_sum_i) << WindowShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      floor_short_q <= 1'b0;
      misfit_q <= 1'b0;
      own_q <= '0;
      deviation_q <= '0;
      allowed_q <= '0;
      weighted_q <= '0;
    end else if (use_valid_i && !flush_i) begin
      unique case (use_step_i)
        // The misfit flag is kept with the floor, because the next quantum
        // pass rewrites the checker's sums while the last page is compared
        FAIR_ROUND: begin
          floor_short_q <= (FloorWidth + 1)'(product_i) >= window_term;
          floor_q <= FloorWidth'(window_term - (FloorWidth + 1)'(product_i));
          misfit_q <= misfit_i;
        end
        FAIR_OWN: own_q <= DeviationWidth'(product_i);
        FAIR_REST: deviation_q <= own_q + DeviationWidth'(product_i);
        FAIR_FLOOR_LOW: allowed_q <= SideWidth'(product_i);
        FAIR_FLOOR_HIGH: allowed_q <= allowed_q + (SideWidth'(product_i) << PartShift);
        FAIR_ERROR_LOW: weighted_q <= SideWidth'(product_i);
        default: weighted_q <= weighted_q + (SideWidth'(product_i) << PartShift);
      endcase
    end
  end

  // Scale by 20 for the 5% tolerance, then compare
  logic scale_valid_q;
  logic compare_valid_q;
  logic [IndexWidth-1:0] scale_index_q;
  logic [IndexWidth-1:0] compare_index_q;
  logic scale_enable_q;
  logic compare_enable_q;
  logic [SideWidth-1:0] needed_q;
  logic [NumSubch-1:0] unfair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      scale_index_q <= '0;
      compare_index_q <= '0;
      scale_enable_q <= 1'b0;
      compare_enable_q <= 1'b0;
      needed_q <= '0;
      unfair_q <= '0;
    end else begin
      scale_valid_q <= use_valid_i && !flush_i && use_step_i == FAIR_ERROR_HIGH;
      scale_index_q <= use_index_i;
      scale_enable_q <= use_enable_i;
      compare_valid_q <= scale_valid_q && !flush_i;
      compare_index_q <= scale_index_q;
      compare_enable_q <= scale_enable_q;
      needed_q <= (weighted_q << 4) + (weighted_q << 2);
      if (compare_valid_q && !flush_i) begin
        unfair_q[compare_index_q] <= compare_enable_q &&
                                     (misfit_q || floor_short_q || needed_q > allowed_q);
      end
    end
  end

  assign unfair_o = unfair_q;

  `COC_ASSERT_INIT(product_width_a, ProductWidth + PartShift <= SideWidth)
  `COC_ASSERT(index_range_a, use_valid_i |-> 32'(use_index_i) < NumSubch)
  // Shares are at most 4,080 and swings at most 5,150, so 2 * Q + E and Q
  // shifted by the window fit their fields
  `COC_ASSERT(quantum_sum_range_a, 32'(quantum_sum_i) < (1 << 15))
  `COC_ASSERT(swing_sum_range_a, 32'(swing_sum_i) < (1 << 16))
  // Each page's steps arrive in order, one a cycle, so each one finds the
  // register that the step before it filled
  `COC_ASSERT(rest_after_own_a,
              use_valid_i && use_step_i == FAIR_REST |->
              $past(use_valid_i && use_step_i == FAIR_OWN) && $past(use_index_i) == use_index_i)
  `COC_ASSERT(floor_high_after_low_a,
              use_valid_i && use_step_i == FAIR_FLOOR_HIGH |->
              $past(use_valid_i && use_step_i == FAIR_FLOOR_LOW))
  `COC_ASSERT(error_high_after_low_a,
              use_valid_i && use_step_i == FAIR_ERROR_HIGH |->
              $past(use_valid_i && use_step_i == FAIR_ERROR_LOW))
  `COC_ASSERT(error_after_rest_a,
              use_valid_i && use_step_i == FAIR_ERROR_LOW |->
              $past(use_valid_i && use_step_i == FAIR_FLOOR_HIGH, 1) &&
              $past(use_valid_i && use_step_i == FAIR_REST, 3))
  `COC_ASSERT(compare_after_scale_a, compare_valid_q |-> $past(scale_valid_q))
  `COC_COVER(unfair_page_c, compare_valid_q && compare_enable_q && needed_q > allowed_q)
  `COC_COVER(floor_short_c, compare_valid_q && floor_short_q)

endmodule
