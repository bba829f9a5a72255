// Edge-search state of one bit: update per code and result at the sweep end
//
// The scan runs from code zero with hysteresis H and keeps the longest closed
// run, the run still open, the raw streak ending at the current code and the
// streak starting at code zero, plus the last passing code before the first H
// failures. At the sweep end these give the same interval as a scan rotated to
// start after the last run of H failures: the run open at the top code, or the
// raw passes ending there, continue across code zero up to that last passing
// code unless H failures meet at the wrap.

`include "coc_assert.svh"

module coc_eye_bit #(
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned StateWidth = 10 + 4 * CodeWidth,
  localparam int unsigned HystWidth = 3,
  localparam int unsigned LengthWidth = CodeWidth + 1
) (
  input  logic [StateWidth-1:0] state_i,
  input  logic clear_i,
  input  logic pass_i,
  input  logic [CodeWidth-1:0] code_i,
  input  logic [HystWidth-1:0] hysteresis_i,
  input  logic transition_i,
  output logic [StateWidth-1:0] state_o,
  output logic empty_o,
  output logic [CodeWidth-1:0] center_o,
  output logic [LengthWidth-1:0] width_o,
  output logic [CodeWidth-1:0] start_o
);

  localparam int unsigned StreakWidth = HystWidth;
  localparam logic [StreakWidth-1:0] StreakMax = '1;
  localparam logic [LengthWidth-1:0] NumCodes = LengthWidth'(2 ** CodeWidth);

  // An all-zero word is the state before code zero
  typedef struct packed {
    logic run_open;
    logic streak_pass;
    logic [StreakWidth-1:0] streak;
    logic [CodeWidth-1:0] run_start;
    logic lead_done;
    logic [CodeWidth-1:0] lead_end;
    logic lead_pass;
    logic [StreakWidth-1:0] lead_count;
    logic [CodeWidth-1:0] best_start;
    logic [CodeWidth-1:0] best_len;
  } bit_state_t;

  bit_state_t state;
  logic [HystWidth-1:0] hysteresis;

  assign state = clear_i ? '0 : bit_state_t'(state_i);
  assign hysteresis = (hysteresis_i == '0) ? HystWidth'(1'b1) : hysteresis_i;

  // Update with the pass result of one code

  bit_state_t next;
  logic [StreakWidth-1:0] streak;
  logic reached;
  logic [CodeWidth-1:0] close_len;

  assign streak = (state.streak != '0 && state.streak_pass == pass_i) ?
                  ((state.streak == StreakMax) ? StreakMax : state.streak + StreakWidth'(1'b1)) :
                  StreakWidth'(1'b1);
  assign reached = streak >= hysteresis;

  // The run ends H codes back, the last pass before the failures
  assign close_len = code_i + CodeWidth'(1'b1) - CodeWidth'(hysteresis) - state.run_start;

  always_comb begin
    next = state;
    next.streak_pass = pass_i;
    next.streak = streak;

    // Streak from code zero, kept up to the largest H
    if (code_i == '0) begin
      next.lead_pass  = pass_i;
      next.lead_count = StreakWidth'(1'b1);
    end else if (CodeWidth'(state.lead_count) == code_i && state.lead_pass == pass_i &&
                 state.lead_count != StreakMax) begin
      next.lead_count = state.lead_count + StreakWidth'(1'b1);
    end

    // Last pass before the first H failures
    if (!state.lead_done) begin
      if (pass_i) begin
        next.lead_end = code_i;
      end else if (reached) begin
        next.lead_done = 1'b1;
      end
    end

    // Runs with hysteresis, a tie keeps the earlier run
    if (!state.run_open) begin
      if (pass_i && reached) begin
        next.run_open  = 1'b1;
        next.run_start = code_i - CodeWidth'(hysteresis) + CodeWidth'(1'b1);
      end
    end else if (!pass_i && reached) begin
      next.run_open = 1'b0;
      if (close_len > state.best_len) begin
        next.best_start = state.run_start;
        next.best_len   = close_len;
      end
    end
  end

  assign state_o = StateWidth'(next);

  // Result at the end of the sweep

  logic [StreakWidth-1:0] tail_pass;
  logic [StreakWidth-1:0] tail_fail;
  logic [StreakWidth-1:0] lead_pass;
  logic [StreakWidth-1:0] lead_fail;
  logic wrap_fail;
  logic wrap_pass;
  logic whole;
  logic top_valid;
  logic [CodeWidth-1:0] top_start;
  logic [LengthWidth-1:0] top_len;
  logic top_wins;
  logic [CodeWidth-1:0] pick_start;
  logic [LengthWidth-1:0] pick_len;
  logic [CodeWidth-1:0] half_len;

  assign tail_pass = state.streak_pass ? state.streak : '0;
  assign tail_fail = state.streak_pass ? '0 : state.streak;
  assign lead_pass = state.lead_pass ? state.lead_count : '0;
  assign lead_fail = state.lead_pass ? '0 : state.lead_count;

  // H failures across the wrap, H passes across the wrap
  assign wrap_fail = ({1'b0, tail_fail} + {1'b0, lead_fail}) >= {1'b0, hysteresis};
  assign wrap_pass = ({1'b0, tail_pass} + {1'b0, lead_pass}) >= {1'b0, hysteresis};

  // No H failures anywhere on the circle
  assign whole = !state.lead_done && !wrap_fail &&
                 (state.run_open || state.best_len != '0 || wrap_pass);

  // Candidate run through the top code
  always_comb begin
    top_valid = 1'b0;
    top_start = state.run_start;
    top_len   = '0;
    if (wrap_fail) begin
      top_valid = state.run_open;
      top_len   = NumCodes - LengthWidth'(state.run_start) - LengthWidth'(tail_fail);
    end else if (state.lead_done) begin
      if (state.run_open) begin
        top_valid = 1'b1;
        top_len = NumCodes - LengthWidth'(state.run_start) + LengthWidth'(state.lead_end) +
                  LengthWidth'(1'b1);
      end else if (tail_pass != '0 && wrap_pass) begin
        top_valid = 1'b1;
        top_start = CodeWidth'(NumCodes - LengthWidth'(tail_pass));
        top_len   = LengthWidth'(tail_pass) + LengthWidth'(state.lead_end) + LengthWidth'(1'b1);
      end
    end
  end

  // The closed run started at a smaller code, so it keeps a tie
  assign top_wins   = top_valid && (top_len > LengthWidth'(state.best_len));
  assign pick_start = top_wins ? top_start : state.best_start;
  assign pick_len   = top_wins ? top_len : LengthWidth'(state.best_len);
  assign half_len   = CodeWidth'((pick_len - LengthWidth'(1'b1)) >> 1);

  always_comb begin
    if (whole) begin
      empty_o  = transition_i;
      center_o = '0;
      width_o  = NumCodes;
      start_o  = '0;
    end else if (pick_len != '0) begin
      empty_o  = 1'b0;
      center_o = transition_i ? pick_start : pick_start + half_len;
      width_o  = pick_len;
      start_o  = pick_start;
    end else begin
      empty_o  = 1'b1;
      center_o = '0;
      width_o  = '0;
      start_o  = '0;
    end
  end

  `COC_ASSERT_INIT(state_width_a, $unsigned($bits(bit_state_t)) == StateWidth)

endmodule
