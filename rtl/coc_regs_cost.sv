// Cost summary of the step tables
//
// At an engine enable we read every entry of the seven tables, one a cycle
// when the sequencer leaves the table RAM free, and add up what the
// sequencer's fit checks will ask of each kind. Each kind ends up with a fixed
// part and a count of data-timeout terms, so the setting checker can bound the
// costliest first piece of any slice of that kind on every page.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_regs_cost
  import coc_pkg::*;
#(
  parameter int unsigned NumNibbles = 10,
  localparam int unsigned FixedWidth = 13,
  localparam int unsigned CountWidth = 6
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Walk of every table
  input  logic start_i,
  output logic busy_o,

  // Table RAM, granted in the cycle of the request, data one cycle later
  output logic rd_req_o,
  output logic [StepAddrWidth-1:0] rd_addr_o,
  input  logic rd_gnt_i,
  input  step_entry_t rd_data_i,

  // Per kind: programmed, fixed part (saturated) and count of data timeouts
  output logic [NumKinds-1:0] kind_valid_o,
  output logic [NumKinds-1:0][FixedWidth-1:0] fixed_o,
  output logic [NumKinds-1:0][CountWidth-1:0] count_o
);

  localparam int unsigned CostWidth = 22;
  localparam int unsigned SlotWidth = StepIndexWidth + 1;
  localparam int unsigned KindWidth = 3;
  localparam int unsigned GroupWidth = 3;

  // Fixed costs of the design specification, in cycles
  localparam logic [CostWidth-1:0] PassStart = CostWidth'(StepsPerKind + 2 * NumNibbles + 24);
  localparam logic [CostWidth-1:0] EndMargin = CostWidth'(16);
  localparam logic [CostWidth-1:0] PairReplay = CostWidth'(2 * PairLanes + 8);
  localparam logic [CostWidth-1:0] StepFixed = CostWidth'(NumNibbles + 8);
  localparam logic [CostWidth-1:0] PerBitWrites = CostWidth'(BitsPerNibble * NumNibbles);
  localparam logic [CostWidth-1:0] PerNibbleWrites = CostWidth'(NumNibbles);
  localparam logic [CostWidth-1:0] PairWait = CostWidth'(8 * NumNibbles);
  localparam logic [CostWidth-1:0] RowFold = CostWidth'(NumNibbles + 48);
  localparam logic [CostWidth-1:0] HostFold = CostWidth'(5 * NumNibbles + 8);
  localparam logic [CostWidth-1:0] DramFoldWrites = CostWidth'(9 * NumNibbles + 8);
  localparam logic [CostWidth-1:0] FixedLimit = CostWidth'((1 << FixedWidth) - 1);

  typedef enum logic [1:0] {
    PART_PROLOGUE,
    PART_BODY,
    PART_EPILOGUE,
    PART_ENDED
  } part_e;

  // Sums of one kind as its entries go by
  typedef struct packed {
    part_e part;
    logic [CostWidth-1:0] prologue;
    logic [CountWidth-1:0] prologue_count;
    logic [GroupWidth-1:0] prologue_group;
    logic [CostWidth-1:0] epilogue;
    logic [CountWidth-1:0] epilogue_count;
    logic [GroupWidth-1:0] epilogue_group;
    logic [CostWidth-1:0] piece;
    logic timed_piece;
    logic [CostWidth-1:0] step;
    logic [CostWidth-1:0] writeback;
    logic pair;
    logic vref;
    logic [CostWidth-1:0] row_start;
    logic [CostWidth-1:0] vref_restore;
    logic [CostWidth-1:0] fold_commit;
  } sums_t;

  function automatic logic [CostWidth-1:0] max_cost(logic [CostWidth-1:0] a,
                                                    logic [CostWidth-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [CostWidth-1:0] entry_cost(step_entry_t read_entry);
    // verilator lint_off UNUSEDSIGNAL
    step_wait_t args;
    // verilator lint_on UNUSEDSIGNAL
    args = step_wait_t'(read_entry.args);
    unique case (read_entry.op)
      OP_MRW, OP_MRR, OP_CMD, OP_WAIT: entry_cost = CostWidth'(args.wait_cycles) + 1'b1;
      default: entry_cost = CostWidth'(1);
    endcase
  endfunction

  // Walk: 33 slots a kind, the last one reads nothing and closes the kind
  logic busy_q;
  logic [KindWidth-1:0] kind_q;
  logic [SlotWidth-1:0] slot_q;
  logic read_slot;
  logic close_slot;
  logic advance;

  assign read_slot = busy_q && (slot_q < SlotWidth'(StepsPerKind));
  assign close_slot = busy_q && (slot_q == SlotWidth'(StepsPerKind));
  assign advance = close_slot || (read_slot && rd_gnt_i);
  assign rd_req_o = read_slot;
  assign rd_addr_o = {kind_q, slot_q[StepIndexWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      kind_q <= '0;
      slot_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      kind_q <= '0;
      slot_q <= '0;
    end else if (advance) begin
      if (close_slot) begin
        slot_q <= '0;
        kind_q <= kind_q + 1'b1;
        if (kind_q == KindWidth'(NumKinds - 1)) begin
          busy_q <= 1'b0;
        end
      end else begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // Entry stage, one cycle behind the read
  logic entry_valid_q;
  logic entry_first_q;
  logic close_q;
  logic [KindWidth-1:0] entry_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      entry_first_q <= 1'b0;
      close_q <= 1'b0;
      entry_kind_q <= '0;
    end else begin
      entry_valid_q <= read_slot && rd_gnt_i && !start_i;
      entry_first_q <= (slot_q == '0);
      close_q <= close_slot && !start_i;
      entry_kind_q <= kind_q;
    end
  end

  // Costs of the entry
  step_entry_t entry;
  // Each view reads only its own fields
  // verilator lint_off UNUSEDSIGNAL
  step_sweep_t sweep;
  step_vref_t vref;
  step_mr_t mr;
  // verilator lint_on UNUSEDSIGNAL
  logic per_bit;
  logic gate;
  logic follow;
  logic paced;
  logic [CostWidth-1:0] writes;
  logic [CostWidth-1:0] bursts;
  logic [CostWidth-1:0] step_cost;
  logic [CostWidth-1:0] commit_cost;
  logic [CostWidth-1:0] cost;
  logic timed;

  assign entry = rd_data_i;
  assign sweep = step_sweep_t'(entry.args);
  assign vref = step_vref_t'(entry.args);
  assign mr = step_mr_t'(entry.args);

  // Write leveling bursts are WR only, and its write DQS commit moves the
  // nibble's write DQ along, as the sequencer does
  assign per_bit = (sweep.field == DLY_RD_DQ) || (sweep.field == DLY_WR_DQ);
  assign gate = (sweep.field == DLY_GATE_COARSE) || (sweep.field == DLY_GATE_FINE);
  assign follow = (entry_kind_q == KIND_WR_LEVEL) && (sweep.field == DLY_WR_DQS);
  assign paced = gate || follow;
  assign writes = per_bit ? PerBitWrites : (gate ? PerNibbleWrites << 1 : PerNibbleWrites);
  assign bursts = (CostWidth'(sweep.bursts) * CostWidth'((sweep.burst_gap == '0) ? 8'd1 :
                                                          sweep.burst_gap)) <<
                  (sweep.write_first && (entry_kind_q != KIND_WR_LEVEL));
  assign step_cost = (writes << 1) + CostWidth'(sweep.settle) + bursts + StepFixed;
  assign commit_cost = (writes << 1) + (follow ? PerBitWrites << 1 : '0) + StepFixed +
                       (paced ? PairWait : '0);
  assign cost = entry_cost(entry);
  assign timed = (entry.op == OP_MRR);

  sums_t sums_q, sums_d, sums_base;

  always_comb begin
    sums_base = sums_q;
    if (entry_first_q) begin
      sums_base = '0;
      sums_base.part = PART_PROLOGUE;
    end

    sums_d = sums_base;
    if (entry_valid_q) begin
      if (entry.op == OP_END) begin
        sums_d.part = PART_ENDED;
      end else begin
        unique case (sums_base.part)
          PART_PROLOGUE, PART_BODY: begin
            if (entry.op == OP_EPILOGUE) begin
              sums_d.part = PART_EPILOGUE;
            end else if (entry.op == OP_SWEEP) begin
              sums_d.part = PART_BODY;
              sums_d.step = max_cost(sums_base.step, step_cost);
              sums_d.timed_piece = 1'b1;
              sums_d.piece = max_cost(sums_base.piece, max_cost(step_cost, commit_cost));
              sums_d.writeback = max_cost(sums_base.writeback, writes << 1);
              sums_d.pair = sums_base.pair || paced;
            end else if (entry.op == OP_VREF) begin
              sums_d.part = PART_BODY;
              sums_d.vref = 1'b1;
              if (vref.target == VREF_DRAM) begin
                sums_d.row_start = max_cost(sums_base.row_start,
                                            CostWidth'(vref.wait_cycles) + CostWidth'(9));
                sums_d.vref_restore = max_cost(sums_base.vref_restore,
                                               CostWidth'(vref.wait_cycles) + CostWidth'(1));
                sums_d.fold_commit = max_cost(sums_base.fold_commit,
                                              CostWidth'(vref.wait_cycles) + 1'b1 +
                                              DramFoldWrites);
              end else begin
                sums_d.row_start = max_cost(sums_base.row_start,
                                            CostWidth'(vref.wait_cycles) +
                                            (PerNibbleWrites << 1) + CostWidth'(8));
                sums_d.vref_restore = max_cost(sums_base.vref_restore, PerNibbleWrites << 1);
                sums_d.fold_commit = max_cost(sums_base.fold_commit, HostFold);
              end
              sums_d.piece = max_cost(sums_base.piece, max_cost(sums_d.row_start, RowFold));
              sums_d.piece = max_cost(sums_d.piece, sums_d.fold_commit);
            end else if (sums_base.part == PART_PROLOGUE) begin
              // A group of eight entries can lose one cycle to APB
              sums_d.prologue = sums_base.prologue + cost +
                                CostWidth'(sums_base.prologue_group == '0);
              sums_d.prologue_group = sums_base.prologue_group + 1'b1;
              sums_d.prologue_count = sums_base.prologue_count + CountWidth'(timed);
            end else begin
              sums_d.piece = max_cost(sums_base.piece, cost);
              sums_d.timed_piece = sums_base.timed_piece || timed;
            end
          end
          PART_EPILOGUE: begin
            sums_d.epilogue = sums_base.epilogue + cost +
                              CostWidth'(sums_base.epilogue_group == '0);
            sums_d.epilogue_group = sums_base.epilogue_group + 1'b1;
            sums_d.epilogue_count = sums_base.epilogue_count + CountWidth'(timed);
          end
          default: ;
        endcase
      end
    end
  end

  // A kind counts once its first entry is not OP_END
  logic [NumKinds-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
      valid_q <= '0;
    end else begin
      sums_q <= sums_d;
      if (start_i) begin
        valid_q <= '0;
      end else if (entry_valid_q && entry_first_q) begin
        valid_q[entry_kind_q] <= (entry.op != OP_END);
      end
    end
  end

  // Closing a kind: the largest of its first piece, its cleanup and its
  // resumed Vref row, each with the exit behind it. The fixed parts and the
  // counts of data timeouts are bounded separately.
  logic [CostWidth-1:0] exit_cost;
  logic [CostWidth-1:0] first_piece;
  logic [CostWidth-1:0] cleanup;
  logic [CostWidth-1:0] resumed_row;
  logic [CostWidth-1:0] fixed;
  logic [CountWidth-1:0] count;

  assign exit_cost = sums_q.writeback + sums_q.vref_restore + sums_q.epilogue + EndMargin;
  assign first_piece = PassStart + sums_q.prologue + sums_q.piece + exit_cost;
  assign cleanup = PassStart + (sums_q.pair ? PairReplay : '0) + sums_q.writeback +
                   sums_q.epilogue + sums_q.vref_restore + sums_q.fold_commit + EndMargin;
  assign resumed_row = sums_q.vref ?
                       PassStart + sums_q.prologue + sums_q.row_start + sums_q.step + exit_cost :
                       '0;
  assign fixed = max_cost(first_piece, max_cost(cleanup, resumed_row));
  assign count = sums_q.prologue_count + sums_q.epilogue_count + CountWidth'(sums_q.timed_piece);

  logic [NumKinds-1:0][FixedWidth-1:0] fixed_q;
  logic [NumKinds-1:0][CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_q <= '0;
      count_q <= '0;
    end else if (close_q) begin
      fixed_q[entry_kind_q] <= (fixed > FixedLimit) ? FixedLimit[FixedWidth-1:0] :
                                                      fixed[FixedWidth-1:0];
      count_q[entry_kind_q] <= count;
    end
  end

  assign busy_o = busy_q || entry_valid_q || close_q;
  assign kind_valid_o = valid_q;
  assign fixed_o = fixed_q;
  assign count_o = count_q;

  `COC_ASSERT_INIT(kinds_fit_a, NumKinds < (1 << KindWidth))
  `COC_ASSERT(no_start_while_busy_a, start_i |-> !busy_o)
  `COC_ASSERT(read_in_table_a, rd_req_o |-> kind_q < KindWidth'(NumKinds))
  `COC_COVER(walk_waits_c, rd_req_o && !rd_gnt_i)

endmodule
// verilator lint_on SYNCASYNCNET
