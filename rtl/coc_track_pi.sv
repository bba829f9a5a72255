// Shared PI datapath of read DQS tracking
//
// One nibble enters per cycle with its interval error and integrator. We
// multiply in the first stage, update the integrator in the second,
// add the output in the third, and in the fourth apply the dead band, round
// to whole code steps and apply the step limit. A move cut by the step limit
// hands back the old integrator. A kill removes in-flight results that a
// commit or a fence has made stale.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_track_pi
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned DiffWidth = 21,
  parameter int unsigned IntegWidth = 24,
  parameter int unsigned FracBits = 18,
  parameter int unsigned GainWidth = 8,
  parameter int unsigned StepWidth = 4,
  parameter int unsigned MoveWidth = 5
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic in_valid_i,
  input  subch_id_t in_subch_i,
  input  nibble_id_t in_nibble_i,
  input  logic signed [DiffWidth-1:0] in_diff_i,
  input  logic signed [IntegWidth-1:0] in_integ_i,
  input  logic [GainWidth-1:0] in_kp_i,
  input  logic [GainWidth-1:0] in_ki_i,
  input  logic [StepWidth-1:0] in_dead_band_i,
  input  logic [StepWidth-1:0] in_step_i,

  // Stale results
  input  logic [NumSubch-1:0] kill_subch_i,
  input  logic kill_valid_i,
  input  subch_id_t kill_subch_id_i,
  input  nibble_id_t kill_nibble_i,

  output logic out_valid_o,
  output subch_id_t out_subch_o,
  output nibble_id_t out_nibble_o,
  output logic signed [IntegWidth-1:0] out_integ_o,
  output logic signed [MoveWidth-1:0] out_move_o
);

  localparam int unsigned ProductWidth = DiffWidth + GainWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned MagWidth = SumWidth - FracBits;
  localparam int unsigned SubchSel = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  // Largest move that still has the right sign in CodeWidth-bit two's complement
  localparam int unsigned MoveMax = (((1 << (CodeWidth - 1)) - 1) < ((1 << StepWidth) - 1)) ?
                                    ((1 << (CodeWidth - 1)) - 1) : ((1 << StepWidth) - 1);

  // A written integrator lies between the old one and an output at most 15.5
  // steps away from zero, so it stays within 16 steps
  localparam int unsigned IntegBound = 16 << FracBits;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  function automatic logic killed(input subch_id_t subch, input nibble_id_t nibble,
                                  input logic [NumSubch-1:0] kill_subch, input logic kill_valid,
                                  input subch_id_t kill_id, input nibble_id_t kill_nibble);
    return kill_subch[subch[SubchSel-1:0]] | (kill_valid & kill_id == subch &
                                              kill_nibble == nibble);
  endfunction

  // Stage 1, products
  logic mul_valid_q;
  subch_id_t mul_subch_q;
  nibble_id_t mul_nibble_q;
  product_t mul_prop_q;
  product_t mul_incr_q;
  logic signed [IntegWidth-1:0] mul_integ_q;
  logic [StepWidth-1:0] mul_dead_band_q;
  logic [StepWidth-1:0] mul_step_q;

  product_t prop;
  product_t incr;

  assign prop = product_t'(in_diff_i) * product_t'($signed({1'b0, in_kp_i}));
  assign incr = product_t'(in_diff_i) * product_t'($signed({1'b0, in_ki_i}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= in_valid_i & ~killed(in_subch_i, in_nibble_i, kill_subch_i, kill_valid_i,
                                          kill_subch_id_i, kill_nibble_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      mul_subch_q <= in_subch_i;
      mul_nibble_q <= in_nibble_i;
      mul_prop_q <= prop;
      mul_incr_q <= incr;
      mul_integ_q <= in_integ_i;
      mul_dead_band_q <= in_dead_band_i;
      mul_step_q <= in_step_i;
    end
  end

  // Stage 2, integrator at full width until the move decides whether it is kept
  logic int_valid_q;
  subch_id_t int_subch_q;
  nibble_id_t int_nibble_q;
  product_t int_prop_q;
  sum_t int_integ_q;
  logic signed [IntegWidth-1:0] int_old_q;
  logic [StepWidth-1:0] int_dead_band_q;
  logic [StepWidth-1:0] int_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_valid_q <= 1'b0;
    end else begin
      int_valid_q <= mul_valid_q & ~killed(mul_subch_q, mul_nibble_q, kill_subch_i, kill_valid_i,
                                           kill_subch_id_i, kill_nibble_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      int_subch_q <= mul_subch_q;
      int_nibble_q <= mul_nibble_q;
      int_prop_q <= mul_prop_q;
      int_integ_q <= sum_t'(mul_integ_q) + sum_t'(mul_incr_q);
      int_old_q <= mul_integ_q;
      int_dead_band_q <= mul_dead_band_q;
      int_step_q <= mul_step_q;
    end
  end

  // Stage 3, output sum
  logic sum_valid_q;
  subch_id_t sum_subch_q;
  nibble_id_t sum_nibble_q;
  sum_t sum_q;
  sum_t sum_integ_q;
  logic signed [IntegWidth-1:0] sum_old_q;
  logic [StepWidth-1:0] sum_dead_band_q;
  logic [StepWidth-1:0] sum_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= int_valid_q & ~killed(int_subch_q, int_nibble_q, kill_subch_i, kill_valid_i,
                                           kill_subch_id_i, kill_nibble_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (int_valid_q) begin
      sum_subch_q <= int_subch_q;
      sum_nibble_q <= int_nibble_q;
      sum_q <= sum_t'(int_prop_q) + int_integ_q;
      sum_integ_q <= int_integ_q;
      sum_old_q <= int_old_q;
      sum_dead_band_q <= int_dead_band_q;
      sum_step_q <= int_step_q;
    end
  end

  // Stage 4, dead band, round to steps and step limit
  logic negative;
  sum_t base;
  sum_t rounded;
  logic [MagWidth-1:0] base_steps;
  logic [MagWidth-1:0] out_mag;
  logic [StepWidth-1:0] step_limit;
  logic beyond;
  logic limited;
  logic [StepWidth-1:0] move_mag;
  logic signed [MoveWidth-1:0] move;

  // A negative u is taken as ~u, which is |u| - 1, so neither the rounding nor
  // the dead band needs a negation in front of it. Half away from zero is then
  // ~u + half + 1, and |u| past the dead band is ~u at or above it.
  always_comb begin
    negative = sum_q < 0;
    base = negative ? ~sum_q : sum_q;
    rounded = base + sum_t'((1 << (FracBits - 1)) + (negative ? 1 : 0));
    out_mag = MagWidth'($unsigned(rounded) >> FracBits);

    step_limit = (32'(sum_step_q) > MoveMax) ? StepWidth'(MoveMax) : sum_step_q;
    base_steps = MagWidth'($unsigned(base) >> FracBits);
    if (negative) begin
      beyond = base_steps >= MagWidth'(sum_dead_band_q);
    end else begin
      beyond = base_steps > MagWidth'(sum_dead_band_q) ||
               (base_steps == MagWidth'(sum_dead_band_q) && base[FracBits-1:0] != '0);
    end
    limited = beyond & (out_mag > MagWidth'(step_limit));
    if (!beyond) begin
      move_mag = '0;
    end else if (limited) begin
      move_mag = step_limit;
    end else begin
      move_mag = StepWidth'(out_mag);
    end
    move = negative ? -$signed(MoveWidth'(move_mag)) : $signed(MoveWidth'(move_mag));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= sum_valid_q & ~killed(sum_subch_q, sum_nibble_q, kill_subch_i, kill_valid_i,
                                           kill_subch_id_i, kill_nibble_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      out_subch_o  <= sum_subch_q;
      out_nibble_o <= sum_nibble_q;
      out_integ_o  <= limited ? sum_old_q : IntegWidth'(sum_integ_q);
      out_move_o   <= move;
    end
  end

  `COC_ASSERT_INIT(move_width_a, MoveWidth >= StepWidth + 1)
  `COC_ASSERT_INIT(frac_bits_a, FracBits >= 1 && FracBits < SumWidth)
  `COC_ASSERT_INIT(integ_width_a, IntegWidth >= FracBits + 5)

  logic move_in_range;

  assign move_in_range = out_move_o <= $signed(
      MoveWidth'(MoveMax)
  ) && out_move_o >= -$signed(
      MoveWidth'(MoveMax)
  );

  `COC_ASSERT(move_step_a, out_valid_o |-> move_in_range)
  `COC_ASSERT(move_limit_a, sum_valid_q |-> move_mag <= sum_step_q)
  `COC_ASSERT(
      integ_range_a,
      sum_valid_q && !limited |-> sum_integ_q < sum_t'(IntegBound) && sum_integ_q > -sum_t'(IntegBound))
  `COC_ASSERT_KNOWN(out_valid_known_a, out_valid_o)

endmodule
// verilator lint_on SYNCASYNCNET
