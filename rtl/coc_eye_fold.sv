// Two-dimensional fold of the Vref kinds
//
// A row command collects each nibble's interval of the row from coc_eye,
// stores the row in a history RAM and walks the history from that row down to
// row 0, one row a cycle, cutting a running interval per nibble, and a second
// one without the top row for the center of an even stack. Every step of
// the walk is one stack of rows, whose square side and center go through two
// more stages into the best stack of the subchannel, kept in a small RAM
// between rows. A fold finish streams that best stack, one result per nibble.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_eye_fold
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned LengthWidth = CodeWidth + 1,
  localparam int unsigned NibbleWidth = $unsigned($clog2(NumNibbles))
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Commands accepted by coc_eye
  input  logic row_start_i,
  input  logic result_start_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the subchannel, row, codes per row and shared flag are used here
  input  eye_cmd_t cmd_i,
  // verilator lint_on UNUSEDSIGNAL

  // Row intervals from the eye search, one nibble a cycle
  input  logic lane_valid_i,
  input  logic [NibbleWidth-1:0] lane_nibble_i,
  input  logic [CodeWidth-1:0] lane_start_i,
  input  logic [LengthWidth-1:0] lane_length_i,

  output logic busy_o,
  output logic result_valid_o,
  output eye_result_t result_o,
  output logic done_o
);

  localparam logic [LengthWidth-1:0] Whole = LengthWidth'(2 ** CodeWidth);
  localparam int unsigned SubchSelWidth = (NumSubch > 1) ? $unsigned($clog2(NumSubch)) : 1;
  localparam int unsigned HistoryDepth = NumSubch * MaxVrefRows;
  localparam int unsigned HistoryAddrWidth = $unsigned($clog2(HistoryDepth));
  localparam int unsigned BestDepth = (NumSubch > 1) ? NumSubch : 2;
  localparam int unsigned BestAddrWidth = $unsigned($clog2(BestDepth));
  localparam int unsigned CountWidth = $unsigned($clog2(NumNibbles + 1));
  // Stack height in codes, up to MaxVrefRows rows of a whole circle each
  localparam int unsigned HeightWidth = LengthWidth + VrefRowWidth;

  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [HeightWidth-1:0] height_t;
  typedef logic [CodeWidth-1:0] code_short_t;
  typedef logic [VrefRowWidth-1:0] row_t;

  // An interval of length 0 is empty, and the whole circle starts at 0
  typedef struct packed {
    length_t length;
    code_short_t start;
  } arc_t;

  typedef arc_t [NumNibbles-1:0] row_word_t;

  // On equal sides the tie key max(height, length) orders stacks as the sum
  // height + length does, because the sum is the side plus that key
  typedef struct packed {
    logic ever;
    length_t side;
    height_t key;
    row_t row;
    code_short_t center;
  } nibble_best_t;

  typedef struct packed {
    length_t shared_side;
    height_t shared_key;
    nibble_best_t [NumNibbles-1:0] nibble;
  } best_t;

  typedef enum logic [2:0] {
    FOLD_IDLE,
    FOLD_COLLECT,
    FOLD_HISTORY,
    FOLD_WALK,
    FOLD_DRAIN,
    FOLD_STORE,
    FOLD_LOAD,
    FOLD_STREAM
  } fold_state_e;

  // Cut of a running interval j with the interval i of a lower row. Of two
  // separate pieces the longer one stays, and on a tie the one at j's start.
  function automatic arc_t cut(arc_t j, arc_t i);
    code_short_t offset;
    logic [LengthWidth:0] reach;
    length_t from_i;
    length_t from_j;
    cut = '0;
    offset = i.start - j.start;
    reach = (LengthWidth + 1)'(offset) + (LengthWidth + 1)'(i.length);
    from_i = '0;
    from_j = '0;
    if (length_t'(offset) < j.length) begin
      from_i = ((reach < (LengthWidth + 1)'(j.length)) ? length_t'(reach) : j.length) -
               length_t'(offset);
    end
    if (reach > (LengthWidth + 1)'(Whole)) begin
      from_j = (length_t'(reach - (LengthWidth + 1)'(Whole)) < j.length) ?
               length_t'(reach - (LengthWidth + 1)'(Whole)) : j.length;
    end
    if (j.length == '0 || i.length == '0) begin
      cut = '0;
    end else if (j.length == Whole) begin
      cut = i;
    end else if (i.length == Whole) begin
      cut = j;
    end else if (from_j != '0 && from_j >= from_i) begin
      cut = '{length: from_j, start: j.start};
    end else begin
      cut = '{length: from_i, start: i.start};
    end
  endfunction

  fold_state_e state_q;
  logic [SubchSelWidth-1:0] subch_q;
  row_t row_q;
  length_t per_row_q;
  logic shared_q;
  logic load_q;
  logic [CountWidth-1:0] count_q;
  row_word_t row_word_q;
  best_t best_q;

  // Walk: the running intervals of the stack of rows row_q down to the last row read
  row_word_t running_q;
  row_word_t lower_q;
  logic [VrefRowWidth:0] stack_rows_q;
  height_t height_q;
  row_t middle_q;
  logic stack_valid_q;
  row_t read_row_q;
  logic read_pending_q;

  // Stack result stage
  logic side_valid_q;
  length_t [NumNibbles-1:0] side_q;
  height_t [NumNibbles-1:0] key_q;
  code_short_t [NumNibbles-1:0] center_q;
  length_t shared_side_q;
  height_t shared_key_q;
  row_t side_row_q;

  // Result stream
  logic [NibbleWidth-1:0] stream_nibble_q;
  logic result_valid_q;
  eye_result_t result_q;
  logic done_q;

  logic [SubchSelWidth-1:0] cmd_subch;
  length_t cmd_per_row;
  logic history_we;
  logic [HistoryAddrWidth-1:0] history_waddr;
  logic history_re;
  logic [HistoryAddrWidth-1:0] history_raddr;
  row_word_t history_rdata;
  logic best_we;
  logic best_re;
  logic [BestAddrWidth-1:0] best_raddr;
  best_t best_rdata;
  logic [NumNibbles-1:0] ever;
  code_short_t [NumNibbles-1:0] stack_center;
  code_short_t [NumNibbles-1:0] lower_center;
  logic [NumNibbles-1:0] lower_inside;
  logic [NumNibbles-1:0] nibble_wins;
  logic shared_wins;
  logic stream_last;

  function automatic logic [HistoryAddrWidth-1:0] history_addr(logic [SubchSelWidth-1:0] subch,
                                                               row_t row);
    history_addr = HistoryAddrWidth'(32'(subch) * MaxVrefRows + 32'(row));
  endfunction

  assign cmd_subch = SubchSelWidth'(cmd_i.subch);
  assign cmd_per_row = (cmd_i.codes_per_row == '0) ? length_t'(1) :
                       (32'(cmd_i.codes_per_row) >= 32'(Whole)) ? Whole :
                       length_t'(cmd_i.codes_per_row);
  assign stream_last = (32'(stream_nibble_q) == NumNibbles - 1);

  for (genvar n = 0; n < NumNibbles; n++) begin : g_ever
    assign ever[n] = best_q.nibble[n].ever;
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FOLD_IDLE;
      subch_q <= '0;
      row_q <= '0;
      per_row_q <= '0;
      shared_q <= 1'b0;
      load_q <= 1'b0;
      count_q <= '0;
      read_row_q <= '0;
      read_pending_q <= 1'b0;
      stack_valid_q <= 1'b0;
      stream_nibble_q <= '0;
    end else begin
      load_q <= 1'b0;
      unique case (state_q)
        FOLD_IDLE: begin
          if (row_start_i || result_start_i) begin
            subch_q <= cmd_subch;
            row_q <= row_t'(cmd_i.row);
            per_row_q <= cmd_per_row;
            shared_q <= cmd_i.vref_shared;
            load_q <= 1'b1;
            count_q <= '0;
            state_q <= row_start_i ? FOLD_COLLECT : FOLD_LOAD;
          end
        end
        FOLD_COLLECT: begin
          if (lane_valid_i) begin
            count_q <= count_q + 1'b1;
            if (32'(count_q) == NumNibbles - 1) begin
              state_q <= FOLD_HISTORY;
            end
          end
        end
        FOLD_HISTORY: begin
          stack_valid_q <= 1'b1;
          read_pending_q <= (row_q != '0);
          read_row_q <= row_q - 1'b1;
          state_q <= FOLD_WALK;
        end
        FOLD_WALK: begin
          stack_valid_q  <= read_pending_q;
          read_pending_q <= read_pending_q && (read_row_q != '0);
          if (read_pending_q) begin
            read_row_q <= read_row_q - 1'b1;
          end else begin
            state_q <= FOLD_DRAIN;
          end
        end
        FOLD_DRAIN: begin
          stack_valid_q <= 1'b0;
          if (!stack_valid_q && !side_valid_q) begin
            state_q <= FOLD_STORE;
          end
        end
        FOLD_STORE: begin
          state_q <= FOLD_IDLE;
        end
        FOLD_LOAD: begin
          stream_nibble_q <= '0;
          state_q <= FOLD_STREAM;
        end
        FOLD_STREAM: begin
          stream_nibble_q <= stream_nibble_q + 1'b1;
          if (stream_last) begin
            state_q <= FOLD_IDLE;
          end
        end
        default: state_q <= FOLD_IDLE;
      endcase
    end
  end

  // Row word, one nibble a cycle in nibble order
  always_ff @(posedge clk_i) begin
    if (state_q == FOLD_COLLECT && lane_valid_i) begin
      row_word_q[lane_nibble_i] <= '{
          length: lane_length_i,
          start: (lane_length_i == '0 || lane_length_i == Whole) ? '0 : lane_start_i
      };
    end
  end

  // History RAM: the row is written as the walk starts, and the walk reads the
  // rows below it, so no read meets the write
  assign history_we = (state_q == FOLD_HISTORY);
  assign history_waddr = history_addr(subch_q, row_q);
  assign history_re = ((state_q == FOLD_HISTORY) && (row_q != '0)) ||
                      ((state_q == FOLD_WALK) && read_pending_q && (read_row_q != '0));
  assign history_raddr = (state_q == FOLD_HISTORY) ? history_addr(
      subch_q, row_q - 1'b1
  ) : history_addr(
      subch_q, read_row_q - 1'b1
  );

  coc_ram_1r1w #(
    .Depth(HistoryDepth),
    .Width($bits(row_word_t))
  ) u_history (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (history_re),
    .raddr_i(history_raddr),
    .rdata_o(history_rdata),
    .we_i   (history_we),
    .waddr_i(history_waddr),
    .wdata_i(row_word_q)
  );

  // Running intervals: the row itself, then one cut per row read. The lower
  // intervals leave the top row out and start as the whole circle, which the
  // first cut turns into the row below. An even stack takes its center from
  // them, because those rows are centered on its trained row.
  always_ff @(posedge clk_i) begin
    if (state_q == FOLD_HISTORY) begin
      running_q <= row_word_q;
      for (int n = 0; n < NumNibbles; n++) begin
        lower_q[n] <= '{length: Whole, start: '0};
      end
      stack_rows_q <= (VrefRowWidth + 1)'(1);
      height_q <= height_t'(per_row_q);
      middle_q <= row_q;
    end else if (state_q == FOLD_WALK && read_pending_q) begin
      for (int n = 0; n < NumNibbles; n++) begin
        running_q[n] <= cut(running_q[n], history_rdata[n]);
        lower_q[n]   <= cut(lower_q[n], history_rdata[n]);
      end
      stack_rows_q <= stack_rows_q + 1'b1;
      height_q <= height_q + height_t'(per_row_q);
      // The middle row steps down whenever the stack grows to an even count
      if (stack_rows_q[0]) begin
        middle_q <= middle_q - 1'b1;
      end
    end
  end

  // Centers of both intervals. Where two arcs meet in two pieces the lower
  // interval can lie apart from the stack, and then the stack's own center is
  // taken to stay inside the square.
  for (genvar n = 0; n < NumNibbles; n++) begin : g_center
    code_short_t from_start;
    assign stack_center[n] = running_q[n].start + code_short_t'((running_q[n].length - 1'b1) >> 1);
    assign lower_center[n] = lower_q[n].start + code_short_t'((lower_q[n].length - 1'b1) >> 1);
    assign from_start = lower_center[n] - running_q[n].start;
    assign lower_inside[n] = (lower_q[n].length != '0) &&
                             ((running_q[n].length == Whole) ||
                              (length_t'(from_start) < running_q[n].length));
  end

  // Square side, tie key and center of every nibble, and the rank's side and
  // key from the shortest interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= 1'b0;
    end else begin
      side_valid_q <= stack_valid_q && (state_q inside {FOLD_WALK, FOLD_DRAIN});
    end
  end

  always_ff @(posedge clk_i) begin
    length_t shortest;
    shortest = Whole;
    for (int n = 0; n < NumNibbles; n++) begin
      logic taller;
      taller = (height_t'(running_q[n].length) < height_q);
      side_q[n] <= taller ? running_q[n].length : length_t'(height_q);
      key_q[n] <= taller ? height_q : height_t'(running_q[n].length);
      center_q[n] <= (!stack_rows_q[0] && lower_inside[n]) ? lower_center[n] : stack_center[n];
      if (running_q[n].length < shortest) begin
        shortest = running_q[n].length;
      end
    end
    if (height_t'(shortest) < height_q) begin
      shared_side_q <= shortest;
      shared_key_q  <= height_q;
    end else begin
      shared_side_q <= length_t'(height_q);
      shared_key_q  <= height_t'(shortest);
    end
    side_row_q <= middle_q;
  end

  // A stack wins on a larger side, or on an equal nonzero side and a larger
  // key. Stacks arrive in the order of top row, then row count, so a full tie
  // keeps the earlier one.
  for (genvar n = 0; n < NumNibbles; n++) begin : g_wins
    assign nibble_wins[n] = (side_q[n] > best_q.nibble[n].side) ||
                            (side_q[n] == best_q.nibble[n].side && side_q[n] != '0 &&
                             key_q[n] > best_q.nibble[n].key);
  end
  assign shared_wins = (shared_side_q > best_q.shared_side) ||
                       (shared_side_q == best_q.shared_side && shared_side_q != '0 &&
                        shared_key_q > best_q.shared_key);

  // Best stack
  always_ff @(posedge clk_i) begin
    if (load_q) begin
      best_q <= (state_q == FOLD_COLLECT && row_q == '0) ? '0 : best_rdata;
    end else if (state_q == FOLD_HISTORY) begin
      for (int n = 0; n < NumNibbles; n++) begin
        best_q.nibble[n].ever <= best_q.nibble[n].ever || (row_word_q[n].length != '0);
      end
    end else if (side_valid_q) begin
      if (shared_q) begin
        if (shared_wins) begin
          best_q.shared_side <= shared_side_q;
          best_q.shared_key  <= shared_key_q;
          for (int n = 0; n < NumNibbles; n++) begin
            best_q.nibble[n].side   <= side_q[n];
            best_q.nibble[n].key    <= key_q[n];
            best_q.nibble[n].row    <= side_row_q;
            best_q.nibble[n].center <= center_q[n];
          end
        end
      end else begin
        for (int n = 0; n < NumNibbles; n++) begin
          if (nibble_wins[n]) begin
            best_q.nibble[n].side   <= side_q[n];
            best_q.nibble[n].key    <= key_q[n];
            best_q.nibble[n].row    <= side_row_q;
            best_q.nibble[n].center <= center_q[n];
          end
        end
      end
    end
  end

  assign best_re = row_start_i || result_start_i;
  assign best_raddr = BestAddrWidth'(32'(cmd_subch));
  assign best_we = (state_q == FOLD_STORE);

  coc_ram_1r1w #(
    .Depth(BestDepth),
    .Width($bits(best_t))
  ) u_best (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (best_re),
    .raddr_i(best_raddr),
    .rdata_o(best_rdata),
    .we_i   (best_we),
    .waddr_i(BestAddrWidth'(32'(subch_q))),
    .wdata_i(best_q)
  );

  // Results. A shared fold with no square flags the nibbles that never passed,
  // or every nibble when each of them passed on some row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      result_valid_q <= (state_q == FOLD_STREAM);
      done_q <= (state_q == FOLD_STREAM && stream_last) || (state_q == FOLD_STORE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FOLD_STREAM) begin
      // verilator lint_off UNUSEDSIGNAL
      // The tie key is not part of the result
      nibble_best_t pick;
      // verilator lint_on UNUSEDSIGNAL
      logic empty;
      pick = best_q.nibble[stream_nibble_q];
      if (shared_q) begin
        empty = (best_q.shared_side == '0) && (!pick.ever || (&ever));
      end else begin
        empty = (pick.side == '0);
      end
      result_q.nibble <= nibble_id_t'(stream_nibble_q);
      result_q.empty <= {BitsPerNibble{empty}};
      result_q.best_row <= 8'(pick.row);
      for (int b = 0; b < BitsPerNibble; b++) begin
        result_q.center[b] <= code_t'(pick.center);
        result_q.width[b]  <= code_t'(pick.side);
      end
    end
  end

  assign busy_o = (state_q != FOLD_IDLE);
  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign done_o = done_q;

  // Assertions
  `COC_ASSERT(start_idle_a, row_start_i || result_start_i |-> state_q == FOLD_IDLE)
  `COC_ASSERT(start_one_a, !(row_start_i && result_start_i))
  `COC_ASSERT(row_range_a, row_start_i |-> 32'(cmd_i.row) < MaxVrefRows)
  `COC_ASSERT(lane_order_a,
              lane_valid_i && state_q == FOLD_COLLECT |-> 32'(lane_nibble_i) == 32'(count_q))
  `COC_ASSERT(lane_only_collect_a, lane_valid_i |-> state_q == FOLD_COLLECT)
  `COC_ASSERT(lane_length_a, lane_valid_i |-> lane_length_i <= Whole)
  `COC_ASSERT(history_apart_a, history_re && history_we |-> history_raddr != history_waddr)
  `COC_ASSERT(stack_rows_a, state_q == FOLD_WALK |-> 32'(stack_rows_q) <= MaxVrefRows)
  `COC_ASSERT(height_range_a, state_q == FOLD_WALK |-> 32'(height_q) <= MaxVrefRows * 32'(Whole))
  `COC_ASSERT(result_known_a, result_valid_o |-> !$isunknown(result_o))
  `COC_ASSERT_KNOWN(busy_known_a, busy_o)
  `COC_ASSERT_KNOWN(done_known_a, done_o)

  `COC_COVER(shared_empty_c, side_valid_q && shared_q && shared_side_q == '0)
  `COC_COVER(full_walk_c, state_q == FOLD_WALK && read_pending_q && read_row_q == '0)
  `COC_COVER(even_center_lower_c, stack_valid_q && !stack_rows_q[0] && lower_inside != '0)
  `COC_COVER(even_center_stack_c, stack_valid_q && !stack_rows_q[0] && lower_inside != '1)

endmodule
