// Read-gate edge search of the sequencer
//
// A gate stage is a linear search, so it keeps its own per-nibble state
// instead of the eye unit's circular one. A nibble's edge is the first step
// from which H steps in a row pass. The state of every subchannel is kept
// here, because a stage can span many slices. The coarse edges stay here as
// part of the job context until the fine stage commits, because nothing is
// committed between the two stages.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_gate
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,
  input  logic [2:0] hysteresis_i,

  // Stage start and step results of the owner
  input  logic clear_i,
  input  logic step_valid_i,
  input  logic [CodeWidth:0] step_i,
  input  logic [NumNibbles-1:0] pass_i,
  input  logic coarse_stage_i,

  // Edges of the owner
  output logic [NumNibbles-1:0] found_o,
  output logic [NumNibbles-1:0][CodeWidth:0] edge_o,
  output logic all_found_o,
  output logic [NumNibbles-1:0][CodeWidth-1:0] coarse_o
);

  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  typedef logic [CodeWidth:0] step_t;

  logic [SubchIndexWidth-1:0] owner;
  logic [2:0] hysteresis;

  logic [NumSubch-1:0][NumNibbles-1:0] found_q;
  logic [NumSubch-1:0][NumNibbles-1:0][2:0] streak_q;
  step_t [NumSubch-1:0][NumNibbles-1:0] edge_q;
  logic [NumSubch-1:0][NumNibbles-1:0][CodeWidth-1:0] coarse_q;

  assign owner = SubchIndexWidth'(owner_i);
  assign hysteresis = (hysteresis_i == '0) ? 3'd1 : hysteresis_i;

  // Streaks of passing steps, the edge at the first one that reaches H
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q  <= '0;
      streak_q <= '0;
    end else if (clear_i) begin
      found_q[owner]  <= '0;
      streak_q[owner] <= '0;
    end else if (step_valid_i) begin
      for (int n = 0; n < NumNibbles; n++) begin
        if (!found_q[owner][n]) begin
          if (!pass_i[n]) begin
            streak_q[owner][n] <= '0;
          end else if (streak_q[owner][n] + 1'b1 >= hysteresis) begin
            found_q[owner][n] <= 1'b1;
          end else begin
            streak_q[owner][n] <= streak_q[owner][n] + 1'b1;
          end
        end
      end
    end
  end

  // Edge step, datapath qualified by found_q
  always_ff @(posedge clk_i) begin
    if (step_valid_i && !clear_i) begin
      for (int n = 0; n < NumNibbles; n++) begin
        if (!found_q[owner][n] && pass_i[n] && streak_q[owner][n] + 1'b1 >= hysteresis) begin
          edge_q[owner][n] <= step_i - step_t'(streak_q[owner][n]);
        end
      end
    end
  end

  // Coarse edges c1 of the owner, kept for its fine stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q <= '0;
    end else if (step_valid_i && coarse_stage_i) begin
      for (int n = 0; n < NumNibbles; n++) begin
        if (!found_q[owner][n] && pass_i[n] && streak_q[owner][n] + 1'b1 >= hysteresis) begin
          coarse_q[owner][n] <= CodeWidth'(step_i - step_t'(streak_q[owner][n]));
        end
      end
    end
  end

  assign found_o = found_q[owner];
  assign edge_o = edge_q[owner];
  assign all_found_o = &found_q[owner];
  assign coarse_o = coarse_q[owner];

  // Assertions
  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT(owner_in_range_a, int'(owner_i) < NumSubch)
  `COC_ASSERT(clear_not_step_a, !(clear_i && step_valid_i))
  `COC_ASSERT(coarse_in_range_a,
              step_valid_i && coarse_stage_i |-> step_i < (CodeWidth + 1)'(1 << CodeWidth))
  `COC_ASSERT(streak_below_h_a, step_valid_i |-> streak_q[owner][0] < hysteresis)

endmodule
