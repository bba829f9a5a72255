// Streaming eye search over the codes of a sweep
//
// Each subchannel and nibble owns one word of a 1R1W RAM with the edge-search
// state of its four bits. A code command walks the subchannel's nibbles one a
// cycle, reading a word and writing the updated word in the next cycle, and a
// finish command walks them again and streams one result per nibble. A start
// only flags the subchannel, so that its next code clears the state in passing.
// A row command of the Vref kinds walks the nibbles like a finish and hands
// bit 0's interval of each nibble to coc_eye_fold instead of streaming it.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_eye
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic cmd_valid_i,
  input  eye_cmd_t cmd_i,
  input  logic [NumBits-1:0] pass_i,
  output logic cmd_ready_o,

  output logic result_valid_o,
  output eye_result_t result_o,
  output logic done_o,

  output logic init_done_o
);

  localparam int unsigned NumCodes = 2 ** CodeWidth;
  localparam int unsigned Depth = NumSubch * NumNibbles;
  localparam int unsigned AddrWidth = $unsigned($clog2(Depth));
  localparam int unsigned NibbleWidth = $unsigned($clog2(NumNibbles));
  localparam int unsigned SubchSelWidth = (NumSubch > 1) ? $unsigned($clog2(NumSubch)) : 1;
  localparam int unsigned HystWidth = 3;
  localparam int unsigned LengthWidth = CodeWidth + 1;
  localparam int unsigned BitStateWidth = 10 + 4 * CodeWidth;
  localparam int unsigned WordWidth = BitsPerNibble * BitStateWidth;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [1:0] {
    EYE_INIT,
    EYE_IDLE,
    EYE_WALK,
    EYE_FOLD
  } eye_state_e;

  // Command walk over the nibbles

  eye_state_e state_q;
  eye_state_e state_d;
  addr_t init_addr_q;
  eye_op_e op_q;
  logic [CodeWidth-1:0] code_q;
  logic [HystWidth-1:0] hysteresis_q;
  logic transition_q;
  logic clear_q;
  logic [NibbleWidth-1:0] nibble_q;
  addr_t addr_q;
  logic [NumBits-1:0] pass_q;
  logic [NumSubch-1:0] fresh_q;
  logic [NumSubch-1:0] fresh_d;

  logic accept;
  logic walk_last;
  logic read;
  logic fold_start;
  logic fold_busy;
  logic [SubchSelWidth-1:0] cmd_subch;

  assign cmd_subch = SubchSelWidth'(cmd_i.subch);
  assign walk_last = (state_q == EYE_WALK) && (nibble_q == NibbleWidth'(NumNibbles - 1));
  assign cmd_ready_o = (state_q == EYE_IDLE) || (walk_last && op_q != EYE_OP_ROW);
  assign accept = cmd_valid_i && cmd_ready_o;
  assign read = (state_q == EYE_WALK);
  assign fold_start = accept && cmd_i.op == EYE_OP_FINISH && cmd_i.fold;
  assign init_done_o = (state_q != EYE_INIT);

  always_comb begin
    state_d = state_q;
    case (state_q)
      EYE_INIT: begin
        if (init_addr_q == addr_t'(Depth - 1)) begin
          state_d = EYE_IDLE;
        end
      end
      EYE_IDLE, EYE_WALK: begin
        if (fold_start) begin
          state_d = EYE_FOLD;
        end else if (accept && cmd_i.op != EYE_OP_START) begin
          state_d = EYE_WALK;
        end else if (walk_last) begin
          state_d = (op_q == EYE_OP_ROW) ? EYE_FOLD : EYE_IDLE;
        end else if (state_q == EYE_IDLE) begin
          state_d = EYE_IDLE;
        end
      end
      EYE_FOLD: begin
        if (!fold_busy) begin
          state_d = EYE_IDLE;
        end
      end
      default: begin
        state_d = EYE_INIT;
      end
    endcase
  end

  // A start marks the subchannel, and its first code or finish reads every
  // word as cleared. A start that meets the last nibble of a walk is a later
  // command than that walk, so its mark wins.
  always_comb begin
    fresh_d = fresh_q;
    if (accept && cmd_i.op == EYE_OP_CODE) begin
      fresh_d[cmd_subch] = 1'b0;
    end
    if (accept && cmd_i.op == EYE_OP_START) begin
      fresh_d[cmd_subch] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EYE_INIT;
      init_addr_q <= '0;
      fresh_q <= '1;
      op_q <= EYE_OP_START;
      nibble_q <= '0;
      addr_q <= '0;
    end else begin
      state_q <= state_d;
      fresh_q <= fresh_d;
      if (state_q == EYE_INIT) begin
        init_addr_q <= init_addr_q + addr_t'(1'b1);
      end
      if (accept) begin
        op_q <= cmd_i.op;
        nibble_q <= '0;
        addr_q <= addr_t'(32'(cmd_subch) * NumNibbles);
      end else if (read) begin
        nibble_q <= nibble_q + 1'b1;
        addr_q   <= addr_q + addr_t'(1'b1);
      end
    end
  end

  // Command fields and pass bits, shifted out a nibble at a time
  always_ff @(posedge clk_i) begin
    if (accept) begin
      code_q <= cmd_i.code[CodeWidth-1:0];
      hysteresis_q <= cmd_i.hysteresis;
      transition_q <= cmd_i.edge_search;
      clear_q <= fresh_q[cmd_subch];
      pass_q <= pass_i;
    end else if (read) begin
      pass_q <= pass_q >> BitsPerNibble;
    end
  end

  // Update stage: the word read in the last cycle, changed and written back

  logic update_valid_q;
  logic update_last_q;
  eye_op_e update_op_q;
  logic [NibbleWidth-1:0] update_nibble_q;
  addr_t update_addr_q;
  logic [BitsPerNibble-1:0] update_pass_q;
  logic [CodeWidth-1:0] update_code_q;
  logic [HystWidth-1:0] update_hysteresis_q;
  logic update_transition_q;
  logic update_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_last_q <= 1'b0;
      update_op_q <= EYE_OP_START;
    end else begin
      update_valid_q <= state_q == EYE_WALK;
      update_last_q <= walk_last;
      update_op_q <= op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      update_nibble_q <= nibble_q;
      update_addr_q <= addr_q;
      update_pass_q <= pass_q[BitsPerNibble-1:0];
      update_code_q <= code_q;
      update_hysteresis_q <= hysteresis_q;
      update_transition_q <= transition_q;
      update_clear_q <= clear_q;
    end
  end

  logic ram_we;
  addr_t ram_waddr;
  word_t ram_wdata;
  word_t ram_rdata;
  word_t update_word;
  logic [BitsPerNibble-1:0] bit_empty;
  logic [BitsPerNibble-1:0][CodeWidth-1:0] bit_center;
  logic [BitsPerNibble-1:0][LengthWidth-1:0] bit_width;
  // verilator lint_off UNUSEDSIGNAL
  // The fold takes only bit 0's interval start
  logic [BitsPerNibble-1:0][CodeWidth-1:0] bit_start;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar b = 0; b < BitsPerNibble; b++) begin : g_bit
    coc_eye_bit #(
      .CodeWidth (CodeWidth),
      .StateWidth(BitStateWidth)
    ) u_bit (
      .state_i     (ram_rdata[b*BitStateWidth+:BitStateWidth]),
      .clear_i     (update_clear_q),
      .pass_i      (update_pass_q[b]),
      .code_i      (update_code_q),
      .hysteresis_i(update_hysteresis_q),
      .transition_i(update_transition_q),
      .state_o     (update_word[b*BitStateWidth+:BitStateWidth]),
      .empty_o     (bit_empty[b]),
      .center_o    (bit_center[b]),
      .width_o     (bit_width[b]),
      .start_o     (bit_start[b])
    );
  end

  // The initialization sweep shares the write port
  always_comb begin
    if (state_q == EYE_INIT) begin
      ram_we    = 1'b1;
      ram_waddr = init_addr_q;
      ram_wdata = '0;
    end else begin
      ram_we    = update_valid_q && (update_op_q == EYE_OP_CODE);
      ram_waddr = update_addr_q;
      ram_wdata = update_word;
    end
  end

  coc_ram_1r1w #(
    .Depth(Depth),
    .Width(WordWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (read),
    .raddr_i(addr_q),
    .rdata_o(ram_rdata),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

  // Results

  logic result_valid_q;
  logic result_last_q;
  logic done_q;
  eye_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      result_valid_q <= update_valid_q && (update_op_q == EYE_OP_FINISH);
      result_last_q <= update_valid_q && update_last_q && (update_op_q == EYE_OP_FINISH);
      done_q <= result_last_q;
    end
  end

  // Widths above the 8-bit field wrap, so a whole circle at CodeWidth 8 reads 0
  always_ff @(posedge clk_i) begin
    if (update_valid_q && update_op_q == EYE_OP_FINISH) begin
      result_q.nibble <= nibble_id_t'(update_nibble_q);
      result_q.empty <= bit_empty;
      result_q.best_row <= '0;
      for (int unsigned b = 0; b < BitsPerNibble; b++) begin
        result_q.center[b] <= code_t'(bit_center[b]);
        result_q.width[b]  <= code_t'(bit_width[b]);
      end
    end
  end

  // Two-dimensional fold, fed with bit 0 of each nibble, where the sequencer
  // places the nibble's composite pass

  logic fold_result_valid;
  eye_result_t fold_result;
  logic fold_done;

  coc_eye_fold #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .CodeWidth (CodeWidth)
  ) u_fold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_start_i   (accept && cmd_i.op == EYE_OP_ROW),
    .result_start_i(fold_start),
    .cmd_i         (cmd_i),
    .lane_valid_i  (update_valid_q && update_op_q == EYE_OP_ROW),
    .lane_nibble_i (update_nibble_q),
    .lane_start_i  (bit_start[0]),
    .lane_length_i (bit_width[0]),
    .busy_o        (fold_busy),
    .result_valid_o(fold_result_valid),
    .result_o      (fold_result),
    .done_o        (fold_done)
  );

  assign result_valid_o = result_valid_q || fold_result_valid;
  assign result_o = fold_result_valid ? fold_result : result_q;
  assign done_o = done_q || fold_done;

  // Assertions

  `COC_ASSERT_INIT(nibbles_a, NumNibbles >= 2 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(subch_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(code_width_a, CodeWidth >= 4 && CodeWidth <= MaxCodeWidth)

  `COC_ASSERT(cmd_hold_a, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `COC_ASSERT(pass_hold_a, cmd_valid_i && !cmd_ready_o |=> $stable(pass_i))
  `COC_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `COC_ASSERT(cmd_known_a, cmd_valid_i |-> !$isunknown(cmd_i))
  `COC_ASSERT(pass_known_a, cmd_valid_i && cmd_i.op == EYE_OP_CODE |-> !$isunknown(pass_i))
  `COC_ASSERT(cmd_subch_a, cmd_valid_i |-> 32'(cmd_i.subch) < NumSubch)
  `COC_ASSERT(cmd_code_a, cmd_valid_i && cmd_i.op == EYE_OP_CODE |-> 32'(cmd_i.code) < NumCodes)
  `COC_ASSERT(
      cmd_hysteresis_a,
      cmd_valid_i && (cmd_i.op inside {EYE_OP_CODE, EYE_OP_ROW} || (cmd_i.op == EYE_OP_FINISH && !cmd_i.fold)) |-> cmd_i.hysteresis != '0)
  `COC_ASSERT(nibble_range_a, state_q == EYE_WALK |-> 32'(nibble_q) < NumNibbles)
  `COC_ASSERT(read_range_a, read |-> 32'(addr_q) < Depth)
  `COC_ASSERT(write_range_a, ram_we |-> 32'(ram_waddr) < Depth)
  `COC_ASSERT(init_range_a, state_q == EYE_INIT |-> 32'(init_addr_q) < Depth)

  // A word is written back in the cycle after its read, so the next read of
  // it needs another walk and no bypass. Two reads of one word in a row would
  // see the old data.
  `COC_ASSERT(no_reread_a, read && update_valid_q |-> addr_q != update_addr_q)
  `COC_ASSERT(results_apart_a, !(result_valid_q && fold_result_valid))
  `COC_ASSERT(done_apart_a, !(done_q && fold_done))

  function automatic logic centers_in_range(code_t [BitsPerNibble-1:0] centers);
    logic in_range = 1'b1;
    for (int unsigned b = 0; b < BitsPerNibble; b++) begin
      in_range &= 32'(centers[b]) < NumCodes;
    end
    return in_range;
  endfunction

  `COC_ASSERT(result_known_a, result_valid_o |-> !$isunknown(result_o))
  `COC_ASSERT(center_range_a, result_valid_o |-> centers_in_range(result_o.center))
  `COC_ASSERT(result_nibble_a, result_valid_o |-> 32'(result_o.nibble) < NumNibbles)
  `COC_ASSERT_KNOWN(ready_known_a, cmd_ready_o)
  `COC_ASSERT_KNOWN(result_valid_known_a, result_valid_o)
  `COC_ASSERT_KNOWN(done_known_a, done_o)

  `COC_COVER(back_to_back_c, accept && walk_last)
  `COC_COVER(start_on_last_c, accept && walk_last && cmd_i.op == EYE_OP_START)
  `COC_COVER(wrap_result_c,
             result_valid_o && !result_o.empty[0] && result_o.center[0] < (result_o.width[0] >> 1))

`ifndef SYNTHESIS
  // Code order per subchannel: every code once, from zero up, after a start
  logic [NumSubch-1:0][LengthWidth-1:0] next_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_code_q <= '0;
    end else if (accept && cmd_i.op == EYE_OP_START) begin
      next_code_q[cmd_subch] <= '0;
    end else if (accept && cmd_i.op == EYE_OP_CODE) begin
      next_code_q[cmd_subch] <= next_code_q[cmd_subch] + LengthWidth'(1'b1);
    end
  end

  `COC_ASSERT(
      code_order_a,
      accept && cmd_i.op == EYE_OP_CODE |-> LengthWidth'(cmd_i.code) == next_code_q[cmd_subch])
  `COC_ASSERT(
      finish_full_a,
      accept && (cmd_i.op == EYE_OP_ROW || (cmd_i.op == EYE_OP_FINISH && !cmd_i.fold)) |-> next_code_q[cmd_subch] == LengthWidth'(NumCodes))
`endif

endmodule
