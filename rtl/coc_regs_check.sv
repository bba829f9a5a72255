// Setting rules of the scheduler
//
// Every product goes through a single multiplier, one a cycle. A write to a
// register that the rules read runs a pass over the settings it would leave,
// a quantum and one table term per kind for each page, and waits for the
// verdict. The rest of the time we walk the current settings to keep each
// page's clamped quantum for the scheduler and to flag the pages outside the
// fairness rule, which takes one product for the round and six a page.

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
  localparam int unsigned FixedWidth = 13,
  localparam int unsigned CountWidth = 6,
  localparam int unsigned OffsetWidth = 6,
  localparam int unsigned WordWidth = 32
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Current settings
  input  glb_cfg_t glb_cfg_i,
  input  page_cfg_t [NumSubch-1:0] page_cfg_i,

  // Cost summary of the step tables, walked at an engine enable
  input  logic [NumKinds-1:0] kind_valid_i,
  input  logic [NumKinds-1:0][FixedWidth-1:0] kind_fixed_i,
  input  logic [NumKinds-1:0][CountWidth-1:0] kind_count_i,
  output logic walk_start_o,
  input  logic walk_busy_i,

  // Write in its setup phase, held by APB until its response
  input  logic start_i,
  input  logic global_i,
  input  logic page_i,
  input  subch_id_t subch_i,
  input  logic [OffsetWidth-1:0] offset_i,
  input  logic [WordWidth-1:0] wdata_i,

  // The write last started has been stored
  input  logic commit_i,

  // Verdict, held until the next start
  output logic done_o,
  output logic refuse_o,

  // Clamped quantum of every page, as the scheduler credits it
  output logic [NumSubch-1:0][SliceWidth-1:0] quantum_o,
  output logic [NumSubch-1:0] clamped_o,

  // Pages outside the fairness rule
  output logic [NumSubch-1:0] unfair_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  // Word offsets of the registers the rules read, as in the interface specification
  localparam logic [OffsetWidth-1:0] GlbCtrl = 6'h02;
  localparam logic [OffsetWidth-1:0] GlbQuantum = 6'h04;
  localparam logic [OffsetWidth-1:0] GlbSliceMin = 6'h06;
  localparam logic [OffsetWidth-1:0] GlbReleaseAllow = 6'h07;
  localparam logic [OffsetWidth-1:0] GlbPortStall = 6'h09;
  localparam logic [OffsetWidth-1:0] PageCtrl = 6'h00;
  localparam logic [OffsetWidth-1:0] PageWeight = 6'h04;
  localparam logic [OffsetWidth-1:0] PageBudget = 6'h05;
  localparam logic [OffsetWidth-1:0] PageSliceMax = 6'h06;
  localparam logic [OffsetWidth-1:0] PageMstrTimeout = 6'h07;
  localparam logic [OffsetWidth-1:0] PageUpdTimeout = 6'h08;
  localparam logic [OffsetWidth-1:0] PageDataTimeout = 6'h0A;

  localparam logic [TimeoutWidth-1:0] TimeoutLimit = TimeoutWidth'(2000);
  localparam logic [SliceWidth-1:0] SliceMaxLimit = SliceWidth'(SliceMaxCycles);

  // Rule constants of the design specification
  localparam int unsigned WaitTarget = 40_000;
  localparam int unsigned VisitMargin = 64;
  localparam int unsigned SwingMargin = 32;
  localparam int unsigned EndMargin = 16;
  localparam int unsigned HandoffGap = 8;
  localparam int unsigned TableOps = NumKinds;

  localparam int unsigned QuantumWidth = 20;
  localparam int unsigned TermWidth = 14;
  localparam int unsigned SumWidth = 17;
  localparam int unsigned RoundWidth = 17;
  localparam int unsigned MulWidth = 17;
  localparam int unsigned ProductWidth = 2 * MulWidth;
  localparam int unsigned IndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned OpIndexWidth = 3;
  localparam int unsigned KindWidth = 3;
  localparam int unsigned DrainCycles = 2;
  localparam int unsigned OverrunWidth = 11;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OpIndexWidth-1:0] op_index_t;

  // Settings the rules read
  typedef struct packed {
    logic enable;
    logic [7:0] weight;
    logic [BudgetWidth-1:0] budget;
    logic [SliceWidth-1:0] slice_max;
    logic [TimeoutWidth-1:0] ack_timeout;
    logic [TimeoutWidth-1:0] release_timeout;
    logic [7:0] response_window;
    logic [CycleCountWidth-1:0] data_timeout;
  } rule_page_t;

  typedef struct packed {
    logic engine_enable;
    logic [11:0] quantum_unit;
    logic [11:0] slice_min;
    logic [9:0] release_allowance;
    logic [9:0] port_stall;
  } rule_glb_t;

  // The write being checked
  typedef struct packed {
    logic global_write;
    logic page_write;
    subch_id_t subch;
    logic [OffsetWidth-1:0] offset;
    logic [WordWidth-1:0] data;
  } write_t;

  typedef enum logic [2:0] {
    SEQ_SUM,
    SEQ_DRAIN,
    SEQ_FAIR,
    SEQ_VERDICT,
    SEQ_WALK
  } seq_state_e;

  // Uses of the multiplier: a page's quantum, its data-timeout term of each
  // kind, and the steps of the fairness rule
  typedef enum logic [1:0] {
    OP_QUANTUM,
    OP_TABLE,
    OP_FAIR
  } op_e;

  typedef struct packed {
    logic valid;
    op_e op;
    fair_step_e step;
    logic check;
    logic first;
    index_t index;
    logic [KindWidth-1:0] kind;
  } tag_t;

  // Per-page terms of the no-progress, budget, table and grant rules
  typedef struct packed {
    logic enable;
    logic [SliceWidth-1:0] slice_max;
    logic [TermWidth-1:0] threshold;
    logic [TermWidth-1:0] budget_need;
    logic [BudgetWidth-1:0] budget;
    logic [11:0] slice_min;
    logic [TermWidth-1:0] visit;
    logic [TermWidth-1:0] swing;
    logic [TermWidth-1:0] handoff;
  } term_t;

  function automatic logic [TimeoutWidth-1:0] clamp_timeout(logic [TimeoutWidth-1:0] value);
    return (value > TimeoutLimit) ? TimeoutLimit : value;
  endfunction

  // Each picks its fields out of the whole configuration
  // verilator lint_off UNUSEDSIGNAL
  function automatic rule_glb_t glb_rules(glb_cfg_t cfg);
    rule_glb_t rules;
    rules.engine_enable = cfg.engine_enable;
    rules.quantum_unit = cfg.quantum_unit;
    rules.slice_min = cfg.slice_min;
    rules.release_allowance = cfg.release_allowance;
    rules.port_stall = cfg.port_stall;
    return rules;
  endfunction

  function automatic rule_page_t page_rules(page_cfg_t cfg);
    rule_page_t rules;
    rules.enable = cfg.enable;
    rules.weight = cfg.weight;
    rules.budget = cfg.budget;
    rules.slice_max = cfg.slice_max;
    rules.ack_timeout = cfg.mstr_ack_timeout;
    rules.release_timeout = cfg.release_timeout;
    rules.response_window = cfg.response_window;
    rules.data_timeout = cfg.data_timeout;
    return rules;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic rule_offset(logic global_write, logic page_write,
                                       logic [OffsetWidth-1:0] offset);
    logic hit;
    hit = 1'b0;
    if (global_write) begin
      hit = (offset == GlbCtrl) || (offset == GlbQuantum) || (offset == GlbSliceMin) ||
            (offset == GlbReleaseAllow) || (offset == GlbPortStall);
    end
    if (page_write) begin
      hit = (offset == PageCtrl) || (offset == PageWeight) || (offset == PageBudget) ||
            (offset == PageSliceMax) || (offset == PageMstrTimeout) ||
            (offset == PageUpdTimeout) || (offset == PageDataTimeout);
    end
    return hit;
  endfunction

  // Write capture
  write_t write_q;
  logic rule_write;
  logic rule_write_q;

  assign rule_write = start_i && rule_offset(global_i, page_i, offset_i);

  // The tables cannot change while the engine is enabled, so only an enable
  // from disabled walks them
  assign walk_start_o = rule_write && global_i && (offset_i == GlbCtrl) && wdata_i[0] &&
                        !glb_cfg_i.engine_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      rule_write_q <= 1'b0;
    end else if (start_i) begin
      write_q.global_write <= global_i;
      write_q.page_write <= page_i;
      write_q.subch <= subch_i;
      write_q.offset <= offset_i;
      write_q.data <= wdata_i;
      rule_write_q <= rule_write;
    end
  end

  // Sequencer
  seq_state_e state_q, state_d;
  logic check_q, check_d;
  index_t index_q, index_d;
  op_index_t op_index_q, op_index_d;
  fair_step_e step_q, step_d;
  logic [0:0] drain_q, drain_d;
  logic issue;
  op_e issue_op;
  logic restart;
  logic verdict;

  // A stored write restarts the walk on the settings it left, and the ops
  // still in flight, which read the old ones, are dropped
  assign restart = commit_i && rule_write_q;

  always_comb begin
    state_d  = state_q;
    check_d  = check_q;
    index_d  = index_q;
    op_index_d = op_index_q;
    step_d   = step_q;
    drain_d  = drain_q;
    issue    = 1'b0;
    issue_op = OP_QUANTUM;
    verdict  = 1'b0;

    unique case (state_q)
      SEQ_SUM: begin
        issue = 1'b1;
        issue_op = (op_index_q == '0) ? OP_QUANTUM : OP_TABLE;
        op_index_d = op_index_q + 1'b1;
        if (32'(op_index_q) == TableOps) begin
          op_index_d = '0;
          if (index_q == index_t'(NumSubch - 1)) begin
            state_d = SEQ_DRAIN;
            drain_d = '0;
          end else begin
            index_d = index_q + 1'b1;
          end
        end
      end

      SEQ_WALK: begin
        if (!walk_busy_i) begin
          state_d = SEQ_SUM;
        end
      end

      SEQ_DRAIN: begin
        drain_d = drain_q + 1'b1;
        if (32'(drain_q) == DrainCycles - 1) begin
          state_d = check_q ? SEQ_VERDICT : SEQ_FAIR;
          index_d = '0;
          step_d  = FAIR_ROUND;
        end
      end

      // One step for the round, then six for each page
      SEQ_FAIR: begin
        issue    = 1'b1;
        issue_op = OP_FAIR;
        step_d   = fair_step_e'(step_q + 1'b1);
        if (step_q == FAIR_ERROR_HIGH) begin
          step_d = FAIR_OWN;
          if (index_q == index_t'(NumSubch - 1)) begin
            state_d = SEQ_SUM;
            index_d = '0;
          end else begin
            index_d = index_q + 1'b1;
          end
        end
      end

      SEQ_VERDICT: begin
        verdict = 1'b1;
        state_d = SEQ_SUM;
        check_d = 1'b0;
        index_d = '0;
      end

      default: state_d = SEQ_SUM;
    endcase

    if (rule_write || restart) begin
      state_d  = walk_start_o ? SEQ_WALK : SEQ_SUM;
      check_d  = rule_write;
      index_d  = '0;
      op_index_d = '0;
      step_d   = FAIR_ROUND;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SEQ_SUM;
      check_q  <= 1'b0;
      index_q  <= '0;
      op_index_q <= '0;
      step_q   <= FAIR_ROUND;
      drain_q  <= '0;
    end else begin
      state_q  <= state_d;
      check_q  <= check_d;
      index_q  <= index_d;
      op_index_q <= op_index_d;
      step_q   <= step_d;
      drain_q  <= drain_d;
    end
  end

  // Settings of the page in turn, with the write applied in a check pass. The
  // field decode follows the register write rules of the interface
  // specification, clamps included.
  rule_glb_t glb_src;
  rule_page_t page_src;

  always_comb begin
    glb_src  = glb_rules(glb_cfg_i);
    page_src = page_rules(page_cfg_i[index_q]);
    if (check_q && write_q.global_write) begin
      unique case (write_q.offset)
        GlbCtrl: glb_src.engine_enable = write_q.data[0];
        GlbQuantum: glb_src.quantum_unit = write_q.data[11:0];
        GlbSliceMin: glb_src.slice_min = write_q.data[11:0];
        GlbReleaseAllow: glb_src.release_allowance = write_q.data[9:0];
        GlbPortStall: glb_src.port_stall = write_q.data[9:0];
        default: ;
      endcase
    end
    if (check_q && write_q.page_write && write_q.subch == subch_id_t'(index_q)) begin
      unique case (write_q.offset)
        PageCtrl: page_src.enable = write_q.data[0];
        PageWeight: page_src.weight = write_q.data[7:0];
        PageBudget: page_src.budget = write_q.data[BudgetWidth-1:0];
        PageDataTimeout: page_src.data_timeout = write_q.data[CycleCountWidth-1:0];
        PageSliceMax: begin
          page_src.slice_max = (write_q.data[SliceWidth-1:0] > SliceMaxLimit) ?
                               SliceMaxLimit : write_q.data[SliceWidth-1:0];
        end
        PageMstrTimeout: begin
          page_src.ack_timeout = clamp_timeout(write_q.data[TimeoutWidth-1:0]);
          page_src.release_timeout = clamp_timeout(write_q.data[16+:TimeoutWidth]);
        end
        PageUpdTimeout: page_src.response_window = write_q.data[31:24];
        default: ;
      endcase
    end
  end

  // Quantum table, and the one a check pass fills for its write
  logic [NumSubch-1:0][SliceWidth-1:0] share_q;
  logic [NumSubch-1:0] clamped_q;
  logic [NumSubch-1:0][SliceWidth-1:0] pending_share_q;
  logic [NumSubch-1:0] pending_clamped_q;

  // Sums over the enabled pages, from the last quantum pass
  logic short_any_q;
  logic misfit_any_q;
  logic [SumWidth-1:0] visit_sum_q;
  logic [TermWidth-1:0] visit_min_q;
  logic [RoundWidth-1:0] round_q;
  logic [SumWidth-1:0] quantum_sum_q;
  logic [SumWidth-1:0] swing_sum_q;
  logic [SumWidth-1:0] handoff_sum_q;

  // Overrun margin o = 16 + L and the slice maximum clamped at 4,096 - o
  function automatic logic [SliceWidth-1:0] slice_max_clamped(logic [SliceWidth-1:0] slice_max,
                                                              logic [9:0] port_stall);
    logic [SliceWidth-1:0] ceiling;
    ceiling = SliceWidth'(SliceMaxCycles - EndMargin) - SliceWidth'(port_stall);
    return (slice_max > ceiling) ? ceiling : slice_max;
  endfunction

  // Operand stage
  logic [TermWidth-1:0] swing_now;
  logic [KindWidth-1:0] issue_kind;
  logic [MulWidth-1:0] fair_a;
  logic [MulWidth-1:0] fair_b;

  assign swing_now = TermWidth'(glb_src.slice_min) + TermWidth'(SwingMargin) +
                     TermWidth'(glb_src.port_stall);
  assign issue_kind = KindWidth'(op_index_q - 1'b1);

  tag_t tag1_q;
  logic [MulWidth-1:0] mul_a_q;
  logic [MulWidth-1:0] mul_b_q;
  // The weight, the quantum unit and the data timeout have gone into the
  // multiplier by now
  // verilator lint_off UNUSEDSIGNAL
  rule_page_t page1_q;
  rule_glb_t glb1_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [MulWidth-1:0] mul_a;
  logic [MulWidth-1:0] mul_b;

  always_comb begin
    unique case (issue_op)
      OP_TABLE: begin
        mul_a = MulWidth'(page_src.data_timeout);
        mul_b = MulWidth'(kind_count_i[issue_kind]);
      end
      OP_FAIR: begin
        mul_a = fair_a;
        mul_b = fair_b;
      end
      default: begin
        mul_a = MulWidth'(page_src.weight);
        mul_b = MulWidth'(glb_src.quantum_unit);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= '0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      page1_q <= '0;
      glb1_q <= '0;
    end else begin
      tag1_q.valid <= issue && !rule_write && !restart;
      tag1_q.op <= issue_op;
      tag1_q.step <= step_q;
      tag1_q.check <= check_q;
      tag1_q.first <= (index_q == '0) && (op_index_q == '0);
      tag1_q.index <= index_q;
      tag1_q.kind <= issue_kind;
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
      page1_q <= page_src;
      glb1_q <= glb_src;
    end
  end

  // Product stage, with the page's rule terms
  tag_t tag2_q;
  logic [ProductWidth-1:0] product_q;
  term_t term2_q;
  logic [OverrunWidth-1:0] overrun1;
  logic [TimeoutWidth-1:0] reserve1;

  assign overrun1 = OverrunWidth'(EndMargin) + OverrunWidth'(glb1_q.port_stall);
  assign reserve1 = (TimeoutWidth'(glb1_q.release_allowance) > page1_q.release_timeout) ?
                    TimeoutWidth'(glb1_q.release_allowance) : page1_q.release_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2_q <= '0;
      product_q <= '0;
      term2_q <= '0;
    end else begin
      tag2_q <= tag1_q;
      tag2_q.valid <= tag1_q.valid && !rule_write && !restart;
      product_q <= mul_a_q * mul_b_q;
      term2_q.enable <= page1_q.enable;
      term2_q.slice_max <= slice_max_clamped(page1_q.slice_max, glb1_q.port_stall);
      term2_q.threshold <= TermWidth'(page1_q.ack_timeout) + TermWidth'(glb1_q.slice_min) +
                           TermWidth'(overrun1);
      term2_q.budget_need <= TermWidth'(reserve1) + TermWidth'(overrun1) +
                             TermWidth'(page1_q.ack_timeout) + TermWidth'(glb1_q.slice_min);
      term2_q.budget <= page1_q.budget;
      term2_q.slice_min <= glb1_q.slice_min;
      term2_q.visit <= TermWidth'(slice_max_clamped(page1_q.slice_max, glb1_q.port_stall)) +
                       TermWidth'(glb1_q.port_stall) + TermWidth'(page1_q.release_timeout) +
                       TermWidth'(page1_q.response_window) + TermWidth'(VisitMargin);
      term2_q.swing <= TermWidth'(glb1_q.slice_min) + TermWidth'(SwingMargin) +
                       TermWidth'(glb1_q.port_stall);
      term2_q.handoff <= TermWidth'(page1_q.release_timeout) +
                         TermWidth'(page1_q.response_window) + TermWidth'(HandoffGap);
    end
  end

  // Use stage. A page's share of the round is its quantum clamped at its
  // slice maximum, as the scheduler credits it.
  logic use_valid;
  logic [QuantumWidth-1:0] quantum;
  logic clamped;
  logic [SliceWidth-1:0] share;
  logic short;
  logic table_short;
  logic misfit;

  assign use_valid = tag2_q.valid && !rule_write && !restart;
  assign quantum = QuantumWidth'(product_q);
  assign clamped = quantum > QuantumWidth'(term2_q.slice_max);
  assign share = clamped ? term2_q.slice_max : SliceWidth'(quantum);

  // One credit must always lift an overrun deficit to a useful limit, and the
  // budget must leave room for such a slice and its worst release
  assign short = term2_q.enable && ((TermWidth'(share) < term2_q.threshold) ||
                                    (term2_q.budget < BudgetWidth'(term2_q.budget_need)));

  // The fairness rule needs every enabled page's credited deficit, one quantum
  // and a swing, to fit in one slice
  assign misfit = term2_q.enable &&
                  (clamped || (TermWidth'(share) + term2_q.swing > TermWidth'(term2_q.slice_max)));

  // The costliest first piece of a kind must fit in slice_min
  assign table_short = term2_q.enable && kind_valid_i[tag2_q.kind] &&
                       ((ProductWidth'(kind_fixed_i[tag2_q.kind]) + product_q) >
                        ProductWidth'(term2_q.slice_min));

  // Rule sums over the enabled pages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_any_q   <= 1'b0;
      misfit_any_q  <= 1'b0;
      visit_sum_q   <= '0;
      visit_min_q   <= '0;
      round_q       <= '0;
      quantum_sum_q <= '0;
      swing_sum_q   <= '0;
      handoff_sum_q <= '0;
    end else if (use_valid && tag2_q.op == OP_TABLE) begin
      short_any_q <= short_any_q || table_short;
    end else if (use_valid && tag2_q.op == OP_QUANTUM) begin
      if (tag2_q.first) begin
        short_any_q   <= short;
        misfit_any_q  <= misfit;
        visit_sum_q   <= term2_q.enable ? SumWidth'(term2_q.visit) : '0;
        visit_min_q   <= term2_q.enable ? term2_q.visit : '1;
        round_q       <= term2_q.enable ?
                         RoundWidth'(share) + RoundWidth'(term2_q.handoff) : '0;
        quantum_sum_q <= term2_q.enable ? SumWidth'(share) : '0;
        swing_sum_q   <= term2_q.enable ? SumWidth'(term2_q.swing) : '0;
        handoff_sum_q <= term2_q.enable ? SumWidth'(term2_q.handoff) : '0;
      end else begin
        short_any_q  <= short_any_q || short;
        misfit_any_q <= misfit_any_q || misfit;
        if (term2_q.enable) begin
          visit_sum_q <= visit_sum_q + SumWidth'(term2_q.visit);
          if (term2_q.visit < visit_min_q) begin
            visit_min_q <= term2_q.visit;
          end
          round_q       <= round_q + RoundWidth'(share) + RoundWidth'(term2_q.handoff);
          quantum_sum_q <= quantum_sum_q + SumWidth'(share);
          swing_sum_q   <= swing_sum_q + SumWidth'(term2_q.swing);
          handoff_sum_q <= handoff_sum_q + SumWidth'(term2_q.handoff);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
      clamped_q <= '0;
      pending_share_q <= '0;
      pending_clamped_q <= '0;
    end else if (restart) begin
      share_q <= pending_share_q;
      clamped_q <= pending_clamped_q;
    end else if (use_valid && tag2_q.op == OP_QUANTUM) begin
      if (tag2_q.check) begin
        pending_share_q[tag2_q.index] <= share;
        pending_clamped_q[tag2_q.index] <= clamped;
      end else begin
        share_q[tag2_q.index] <= share;
        clamped_q[tag2_q.index] <= clamped;
      end
    end
  end

  // Fairness rule, fed from the quantum pass just done
  coc_regs_fair #(
    .NumSubch(NumSubch),
    .MulWidth(MulWidth)
  ) u_fair (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .quantum_sum_i(quantum_sum_q),
    .swing_sum_i  (swing_sum_q),
    .handoff_sum_i(handoff_sum_q),
    .round_i      (round_q),
    .misfit_i     (misfit_any_q),
    .step_i       (step_q),
    .share_i      (share_q[index_q]),
    .swing_i      (swing_now),
    .mul_a_o      (fair_a),
    .mul_b_o      (fair_b),
    .use_valid_i  (use_valid && tag2_q.op == OP_FAIR),
    .use_step_i   (tag2_q.step),
    .use_index_i  (tag2_q.index),
    .use_enable_i (term2_q.enable),
    .product_i    (product_q),
    .flush_i      (rule_write || restart),
    .unfair_o     (unfair_o)
  );

  assign quantum_o = share_q;
  assign clamped_o = clamped_q;

  // Verdict, on the engine enable the write leaves. With no page enabled the
  // visit sum is zero and the grant rule holds.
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
      done_q   <= !rule_write;
      refuse_q <= 1'b0;
    end else if (verdict) begin
      done_q   <= 1'b1;
      refuse_q <= glb_src.engine_enable && (short_any_q || grant_over);
    end
  end

  assign done_o   = done_q;
  assign refuse_o = refuse_q;

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(product_width_a, QuantumWidth <= ProductWidth)
  `COC_ASSERT_INIT(sum_width_a, SumWidth == MulWidth && RoundWidth == MulWidth)
  `COC_ASSERT(verdict_after_start_a, rule_write |=> !done_o)
  `COC_ASSERT(plain_write_at_once_a, start_i && !rule_write |=> done_o && !refuse_o)
  `COC_ASSERT(refuse_with_verdict_a, refuse_o |-> done_o)
  `COC_ASSERT(commit_after_verdict_a, commit_i |-> done_o && !refuse_o)
  `COC_ASSERT(check_only_summed_a,
              tag2_q.valid && tag2_q.check |-> tag2_q.op inside {OP_QUANTUM, OP_TABLE})
  `COC_ASSERT(walk_before_pass_a, state_q == SEQ_WALK |-> check_q)
  // The first page's floor steps read the round's product, and every page's
  // error steps read its deviation, each stored the cycle before
  `COC_ASSERT(floor_after_round_a,
              issue && issue_op == OP_FAIR && step_q == FAIR_FLOOR_LOW && index_q == '0 &&
              !rule_write && !restart |->
              $past(tag2_q.valid && tag2_q.op == OP_FAIR && tag2_q.step == FAIR_ROUND))
  `COC_ASSERT(error_after_deviation_a,
              issue && issue_op == OP_FAIR && step_q == FAIR_ERROR_LOW && !rule_write &&
              !restart |->
              $past(tag2_q.valid && tag2_q.op == OP_FAIR && tag2_q.step == FAIR_REST) &&
              $past(tag2_q.index) == index_q)
  `COC_ASSERT(fair_outside_check_a, state_q == SEQ_FAIR |-> !check_q)

`ifndef SYNTHESIS
  // The verdict arrives NumSubch * (NumKinds + 1) + 4 cycles after the start
  // of a write that the rules read, and an engine enable also waits for the
  // walk of the tables
  localparam int unsigned VerdictCycles = NumSubch * (TableOps + 1) + 4;
  int unsigned since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else if (rule_write && !walk_start_o) begin
      since_q <= 0;
    end else if (rule_write || state_q == SEQ_WALK) begin
      since_q <= '1;
    end else if (state_q == SEQ_SUM && since_q == '1 && check_q && index_q == '0 &&
                 op_index_q == '0) begin
      since_q <= 1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1;
    end
  end

  `COC_ASSERT(verdict_in_time_a, since_q < VerdictCycles - 1 |-> !done_o)
  `COC_ASSERT(verdict_on_time_a, since_q == VerdictCycles - 1 |-> done_o)
`endif
  `COC_COVER(refused_c, done_o && refuse_o)
  `COC_COVER(unfair_c, unfair_o != '0)
  `COC_COVER(restart_in_fair_c, restart && state_q == SEQ_FAIR)

endmodule
