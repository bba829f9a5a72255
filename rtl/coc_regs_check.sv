// Setting rules of the scheduler
//
// Every APB write is checked against the grant rule and the no-progress rule
// on the settings it would leave, in a pipeline that starts in the setup phase
// and gives its verdict four cycles later. The fairness rule is evaluated on
// the current settings, one page a cycle, and only flagged. The per-page terms
// are shared: a checked write borrows the term stage for one cycle, and the
// fairness evaluation skips that snapshot.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_regs_check
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  localparam int unsigned OffsetWidth = 6,
  localparam int unsigned WordWidth = 32
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Current settings
  input  glb_cfg_t glb_cfg_i,
  input  page_cfg_t [NumSubch-1:0] page_cfg_i,

  // Write in its setup phase
  input  logic start_i,
  input  logic global_i,
  input  logic page_i,
  input  subch_id_t subch_i,
  input  logic [OffsetWidth-1:0] offset_i,
  input  logic [WordWidth-1:0] wdata_i,

  // Verdict, held from four cycles after the start until the next start
  output logic done_o,
  output logic refuse_o,

  // Pages outside the fairness rule
  output logic [NumSubch-1:0] unfair_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  // Word offsets of the checked registers, as in the interface specification
  localparam logic [OffsetWidth-1:0] GlbCtrl = 6'h02;
  localparam logic [OffsetWidth-1:0] GlbQuantum = 6'h04;
  localparam logic [OffsetWidth-1:0] GlbSliceMin = 6'h06;
  localparam logic [OffsetWidth-1:0] GlbReleaseAllow = 6'h07;
  localparam logic [OffsetWidth-1:0] PageCtrl = 6'h00;
  localparam logic [OffsetWidth-1:0] PageWeight = 6'h04;
  localparam logic [OffsetWidth-1:0] PageSliceMax = 6'h06;
  localparam logic [OffsetWidth-1:0] PageMstrTimeout = 6'h07;
  localparam logic [OffsetWidth-1:0] PageUpdTimeout = 6'h08;

  localparam logic [TimeoutWidth-1:0] TimeoutLimit = TimeoutWidth'(2000);
  localparam logic [SliceWidth-1:0] SliceMaxLimit = SliceWidth'(SliceMaxCycles);

  // Rule constants of the design specification
  localparam int unsigned WaitTarget = 40_000;
  localparam int unsigned VisitMargin = 64;
  localparam int unsigned SwingMargin = 32;
  localparam int unsigned OverrunMargin = 16;
  localparam int unsigned HandoffGap = 8;
  localparam int unsigned FairSlack = 13_107;

  localparam int unsigned QuantumWidth = 20;
  localparam int unsigned TermWidth = 14;
  localparam int unsigned SumWidth = 17;
  localparam int unsigned RoundWidth = 17;
  localparam int unsigned SmallWidth = 13;
  localparam int unsigned FactorWidth = 15;
  localparam int unsigned LhsWidth = 34;
  localparam int unsigned IndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  typedef logic [IndexWidth-1:0] index_t;

  // Settings the rules read
  typedef struct packed {
    logic enable;
    logic [7:0] weight;
    logic [SliceWidth-1:0] slice_max;
    logic [TimeoutWidth-1:0] ack_timeout;
    logic [TimeoutWidth-1:0] release_timeout;
    logic [7:0] response_window;
  } rule_page_t;

  typedef struct packed {
    logic engine_enable;
    logic [11:0] quantum_unit;
    logic [11:0] slice_min;
    logic [9:0] release_allowance;
  } rule_glb_t;

  typedef struct packed {
    logic enable;
    logic [QuantumWidth-1:0] quantum;
    logic [SliceWidth-1:0] share;
    logic [TermWidth-1:0] threshold;
    logic [TermWidth-1:0] overrun;
    logic [TermWidth-1:0] visit;
    logic [TermWidth-1:0] swing;
    logic [TermWidth-1:0] handoff;
    logic [SliceWidth-1:0] slice_max;
  } term_t;

  function automatic logic [TimeoutWidth-1:0] clamp_timeout(logic [TimeoutWidth-1:0] value);
    return (value > TimeoutLimit) ? TimeoutLimit : value;
  endfunction

  // Current settings, and the settings after the write
  rule_glb_t glb_now;
  rule_page_t [NumSubch-1:0] page_now;
  rule_glb_t glb_next;
  rule_page_t [NumSubch-1:0] page_next;

  always_comb begin
    glb_now.engine_enable = glb_cfg_i.engine_enable;
    glb_now.quantum_unit = glb_cfg_i.quantum_unit;
    glb_now.slice_min = glb_cfg_i.slice_min;
    glb_now.release_allowance = glb_cfg_i.release_allowance;
    for (int s = 0; s < NumSubch; s++) begin
      page_now[s].enable = page_cfg_i[s].enable;
      page_now[s].weight = page_cfg_i[s].weight;
      page_now[s].slice_max = page_cfg_i[s].slice_max;
      page_now[s].ack_timeout = page_cfg_i[s].mstr_ack_timeout;
      page_now[s].release_timeout = page_cfg_i[s].release_timeout;
      page_now[s].response_window = page_cfg_i[s].response_window;
    end
  end

  // The field decode follows the register write rules of the interface
  // specification, clamps included.
  always_comb begin
    glb_next  = glb_now;
    page_next = page_now;
    if (global_i) begin
      unique case (offset_i)
        GlbCtrl: glb_next.engine_enable = wdata_i[0];
        GlbQuantum: glb_next.quantum_unit = wdata_i[11:0];
        GlbSliceMin: glb_next.slice_min = wdata_i[11:0];
        GlbReleaseAllow: glb_next.release_allowance = wdata_i[9:0];
        default: ;
      endcase
    end
    if (page_i) begin
      for (int s = 0; s < NumSubch; s++) begin
        if (subch_i == subch_id_t'(s)) begin
          unique case (offset_i)
            PageCtrl: page_next[s].enable = wdata_i[0];
            PageWeight: page_next[s].weight = wdata_i[7:0];
            PageSliceMax: begin
              page_next[s].slice_max = (wdata_i[SliceWidth-1:0] > SliceMaxLimit) ?
                                       SliceMaxLimit : wdata_i[SliceWidth-1:0];
            end
            PageMstrTimeout: begin
              page_next[s].ack_timeout = clamp_timeout(wdata_i[TimeoutWidth-1:0]);
              page_next[s].release_timeout = clamp_timeout(wdata_i[16+:TimeoutWidth]);
            end
            PageUpdTimeout: page_next[s].response_window = wdata_i[31:24];
            default: ;
          endcase
        end
      end
    end
  end

  // Source stage: the write's settings for one cycle, else the current ones
  rule_glb_t glb_src_q;
  rule_page_t [NumSubch-1:0] page_src_q;
  logic check_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_src_q   <= '0;
      page_src_q  <= '0;
      check_src_q <= 1'b0;
    end else begin
      glb_src_q   <= start_i ? glb_next : glb_now;
      page_src_q  <= start_i ? page_next : page_now;
      check_src_q <= start_i;
    end
  end

  // Term stage, per page. A page's share of the round is its quantum clamped
  // at its slice maximum, as the scheduler clamps it.
  logic [NumSubch-1:0][QuantumWidth-1:0] quantum;
  term_t [NumSubch-1:0] term_q;

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      quantum[s] = page_src_q[s].weight * glb_src_q.quantum_unit;
    end
  end

  logic engine_term_q;
  logic check_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q        <= '0;
      engine_term_q <= 1'b0;
      check_term_q  <= 1'b0;
    end else begin
      for (int s = 0; s < NumSubch; s++) begin
        term_q[s].enable <= page_src_q[s].enable;
        term_q[s].quantum <= quantum[s];
        term_q[s].share <= (quantum[s] > QuantumWidth'(page_src_q[s].slice_max)) ?
                           page_src_q[s].slice_max : SliceWidth'(quantum[s]);
        term_q[s].threshold <= TermWidth'(page_src_q[s].ack_timeout) +
                               TermWidth'(glb_src_q.slice_min) +
                               TermWidth'(glb_src_q.release_allowance);
        term_q[s].overrun <= TermWidth'(page_src_q[s].ack_timeout) +
                             TermWidth'(glb_src_q.slice_min) + TermWidth'(OverrunMargin);
        term_q[s].visit <= TermWidth'(page_src_q[s].slice_max) +
                           TermWidth'(page_src_q[s].release_timeout) +
                           TermWidth'(page_src_q[s].response_window) + TermWidth'(VisitMargin);
        term_q[s].swing <= TermWidth'(glb_src_q.slice_min) + TermWidth'(SwingMargin);
        term_q[s].handoff <= TermWidth'(page_src_q[s].release_timeout) +
                             TermWidth'(page_src_q[s].response_window) + TermWidth'(HandoffGap);
        term_q[s].slice_max <= page_src_q[s].slice_max;
      end
      engine_term_q <= glb_src_q.engine_enable;
      check_term_q  <= check_src_q;
    end
  end

  // Sum stage: rule terms over the enabled pages. The shift sum holds every
  // deficit swing and every uncharged release and handoff, which move a
  // page's visits in time.
  logic [  NumSubch-1:0] short;
  logic [  SumWidth-1:0] visit_sum;
  logic [ TermWidth-1:0] visit_min;
  logic [RoundWidth-1:0] round;
  logic [  SumWidth-1:0] shift_sum;

  always_comb begin
    visit_sum = '0;
    visit_min = '1;
    round     = '0;
    shift_sum = '0;
    for (int s = 0; s < NumSubch; s++) begin
      // One credit must always lift an overrun deficit to a useful limit
      short[s] = term_q[s].enable &&
                 ((term_q[s].quantum < QuantumWidth'(term_q[s].threshold)) ||
                  (TermWidth'(term_q[s].slice_max) < term_q[s].threshold) ||
                  (TermWidth'(term_q[s].share) < term_q[s].overrun));
      if (term_q[s].enable) begin
        visit_sum = visit_sum + SumWidth'(term_q[s].visit);
        if (term_q[s].visit < visit_min) begin
          visit_min = term_q[s].visit;
        end
        round     = round + RoundWidth'(term_q[s].share) + RoundWidth'(term_q[s].handoff);
        shift_sum = shift_sum + SumWidth'(term_q[s].swing) + SumWidth'(term_q[s].handoff);
      end
    end
  end

  logic short_any_q;
  logic [SumWidth-1:0] visit_sum_q;
  logic [TermWidth-1:0] visit_min_q;
  logic [RoundWidth-1:0] round_q;
  logic [SumWidth-1:0] shift_sum_q;
  term_t [NumSubch-1:0] sum_term_q;
  logic engine_sum_q;
  logic check_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_any_q  <= 1'b0;
      visit_sum_q  <= '0;
      visit_min_q  <= '0;
      round_q      <= '0;
      shift_sum_q  <= '0;
      sum_term_q   <= '0;
      engine_sum_q <= 1'b0;
      check_sum_q  <= 1'b0;
    end else begin
      short_any_q  <= (short != '0);
      visit_sum_q  <= visit_sum;
      visit_min_q  <= visit_min;
      round_q      <= round;
      shift_sum_q  <= shift_sum;
      sum_term_q   <= term_q;
      engine_sum_q <= engine_term_q;
      check_sum_q  <= check_term_q;
    end
  end

  // Verdict stage. With no page enabled the sum is zero and the rule holds.
  logic grant_over;
  logic done_q;
  logic refuse_q;

  assign grant_over = (visit_sum_q != '0) &&
                      ((visit_sum_q - SumWidth'(visit_min_q)) > SumWidth'(WaitTarget));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      refuse_q <= 1'b0;
    end else if (start_i) begin
      done_q   <= 1'b0;
      refuse_q <= 1'b0;
    end else if (check_sum_q) begin
      done_q   <= 1'b1;
      refuse_q <= engine_sum_q && (short_any_q || grant_over);
    end
  end

  assign done_o   = done_q;
  assign refuse_o = refuse_q;

  // Fairness rule, one page a cycle on snapshots of the current settings
  index_t index_q;
  // The fairness rule reads no threshold, overrun, visit or handoff term of a
  // page, because the sums already hold what it needs of them
  // verilator lint_off UNUSEDSIGNAL
  term_t page_term;
  // verilator lint_on UNUSEDSIGNAL
  logic [SmallWidth-1:0] quantum_small;
  logic quantum_large;

  assign page_term = sum_term_q[index_q];
  assign quantum_large = page_term.quantum > QuantumWidth'(page_term.share);
  assign quantum_small = page_term.share;

  logic [RoundWidth-1:0] others_q;
  logic [FactorWidth-1:0] factor_q;
  logic [SumWidth-1:0] shift_others_q;
  logic [SmallWidth-1:0] quantum_q;
  logic fits_q;
  logic enable_q;
  logic fair_valid_q;
  index_t fair_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q        <= '0;
      others_q       <= '0;
      factor_q       <= '0;
      shift_others_q <= '0;
      quantum_q      <= '0;
      fits_q         <= 1'b0;
      enable_q       <= 1'b0;
      fair_valid_q   <= 1'b0;
      fair_index_q   <= '0;
    end else begin
      index_q <= (index_q == index_t'(NumSubch - 1)) ? '0 : index_q + 1'b1;
      others_q <= round_q - RoundWidth'(quantum_small);
      factor_q <= FactorWidth'(quantum_small) + {page_term.swing, 1'b0};
      shift_others_q <= shift_sum_q - SumWidth'(page_term.swing);
      quantum_q <= quantum_small;
      fits_q <= !quantum_large && (FactorWidth'(quantum_small) + FactorWidth'(page_term.swing) <=
                                   FactorWidth'(page_term.slice_max));
      enable_q <= page_term.enable;
      fair_valid_q <= !check_sum_q;
      fair_index_q <= index_q;
    end
  end

  logic [LhsWidth-1:0] lhs_q;
  logic [LhsWidth-1:0] rhs_q;
  logic fits_lhs_q;
  logic enable_lhs_q;
  logic fair_valid_lhs_q;
  index_t fair_index_lhs_q;
  logic [NumSubch-1:0] unfair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lhs_q            <= '0;
      rhs_q            <= '0;
      fits_lhs_q       <= 1'b0;
      enable_lhs_q     <= 1'b0;
      fair_valid_lhs_q <= 1'b0;
      fair_index_lhs_q <= '0;
      unfair_q         <= '0;
    end else begin
      lhs_q <= LhsWidth'(others_q) * LhsWidth'(factor_q) +
               LhsWidth'(quantum_q) * LhsWidth'(shift_others_q);
      rhs_q <= LhsWidth'(quantum_q) * LhsWidth'(FairSlack);
      fits_lhs_q <= fits_q;
      enable_lhs_q <= enable_q;
      fair_valid_lhs_q <= fair_valid_q;
      fair_index_lhs_q <= fair_index_q;
      if (fair_valid_lhs_q) begin
        unfair_q[fair_index_lhs_q] <= enable_lhs_q && (!fits_lhs_q || (lhs_q > rhs_q));
      end
    end
  end

  assign unfair_o = unfair_q;

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT(verdict_after_start_a, start_i |=> !done_o)
  `COC_ASSERT(refuse_with_verdict_a, refuse_o |-> done_o)

`ifndef SYNTHESIS
  // The verdict arrives four cycles after an undisturbed start
  logic [2:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else if (start_i) begin
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  `COC_ASSERT(verdict_in_four_a, since_q == 3'd3 |-> done_o)
`endif
  `COC_COVER(refused_c, done_o && refuse_o)
  `COC_COVER(unfair_c, unfair_o != '0)

endmodule
