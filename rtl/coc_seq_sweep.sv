// Code-step engine of the sequencer
//
// Runs one OP_SWEEP entry from a given code to the top of the code range, one
// code step at a time, and then finishes the eye search and commits the
// centers. Before each step and before the commit group it checks that the
// work, the slice-end write-back and the epilogue still fit in the slice, and
// yields otherwise. The eye command of a step is handed over while the next
// step's scratch writes already run. A read-gate stage goes to the gate search
// instead of the eye and stops once every nibble has its edge. Write leveling
// samples on WR commands only, and each write DQS commit is followed by the
// nibble's write DQ.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_sweep
  import coc_pkg::*;
#(
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned CostWidth = 22,
  parameter int unsigned EndMargin = 16,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,
  input  cmp_src_e source_i,
  input  logic transition_i,
  input  logic [CycleCountWidth-1:0] data_timeout_i,

  // Control from the slice
  input  logic start_i,
  // verilator lint_off UNUSEDSIGNAL
  // The opcode was decoded by the slice control
  input  step_entry_t entry_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CodeWidth:0] start_code_i,
  input  logic row_mode_i,
  input  logic abort_i,
  input  logic [CostWidth-1:0] used_i,
  input  logic [CostWidth-1:0] limit_i,
  input  logic [CostWidth-1:0] epi_cost_i,
  output logic busy_o,
  output logic step_open_o,
  output logic eye_idle_o,
  output logic done_o,
  output logic yield_o,
  output logic fail_o,
  output err_cause_e fail_cause_o,
  output dly_field_e field_o,
  output logic [CodeWidth:0] code_o,

  // Walks
  output logic walk_start_o,
  output dly_op_e walk_op_o,
  output logic walk_follow_o,
  output logic [CodeWidth:0] walk_code_o,
  input  logic walk_idle_i,
  input  logic empty_found_i,
  input  logic empty_dead_i,
  output logic result_clear_o,
  output logic result_capture_o,

  // Bursts through the command issue
  output logic burst_valid_o,
  output step_entry_t burst_entry_o,
  output logic [ColumnWidth-1:0] burst_column_o,
  output logic burst_last_o,
  input  logic burst_ready_i,

  // Compare unit
  output logic cmp_start_o,
  output cmp_step_t cmp_step_o,
  input  logic cmp_done_i,
  input  logic [NumBits-1:0] cmp_pass_i,
  input  logic cmp_timeout_i,

  // Eye unit
  output logic eye_valid_o,
  output eye_cmd_t eye_cmd_o,
  output logic [NumBits-1:0] eye_pass_o,
  input  logic eye_ready_i,
  input  logic eye_done_i,

  // Read-gate edge search
  output logic gate_clear_o,
  output logic gate_step_o,
  output logic [NumNibbles-1:0] gate_pass_o,
  output logic [2:0] hysteresis_o,
  input  logic gate_all_found_i
);

  localparam logic [CodeWidth:0] CodeSpan = (CodeWidth + 1)'(1) << CodeWidth;
  localparam logic [CostWidth-1:0] PerBitWrites = CostWidth'(NumBits);
  localparam logic [CostWidth-1:0] PerNibbleWrites = CostWidth'(NumNibbles);
  // Fixed cycles of a code step and of a commit group beyond writes and waits
  localparam logic [CostWidth-1:0] StepFixed = CostWidth'(NumNibbles + 8);
  localparam int unsigned BurstCyclesWidth = 17;
  localparam logic [ColumnWidth-1:0] BurstColumns = ColumnWidth'(16);
  localparam logic [ColumnWidth-1:0] ColumnWrap = ColumnWidth'(1024);
  // Cycles per nibble of a paired commit, for the writes of the nibble to
  // complete before the next nibble starts
  localparam logic [CostWidth-1:0] PairWait = CostWidth'(8);

  typedef enum logic [3:0] {
    SW_IDLE,
    SW_COST_BURSTS,
    SW_COST_STEP,
    SW_COST_NEED,
    SW_CHECK,
    SW_WRITE,
    SW_SETTLE,
    SW_BURST,
    SW_RESULT,
    SW_FINISH_CHECK,
    SW_COMMIT
  } sweep_state_e;

  sweep_state_e state_q, state_d;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of the entry
  step_sweep_t sweep_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [CodeWidth:0] code_q, code_d;
  logic [BurstCyclesWidth-1:0] burst_cycles_q;
  logic [CostWidth-1:0] writes_q;
  logic [CostWidth-1:0] step_cost_q;
  logic [CostWidth-1:0] commit_cost_q;
  logic [CostWidth:0] step_need_q;
  logic [CostWidth:0] commit_need_q;
  logic [7:0] settle_q, settle_d;
  logic [7:0] burst_count_q, burst_count_d;
  logic write_phase_q, write_phase_d;
  logic [ColumnWidth-1:0] column_q, column_d;
  logic cmp_done_q;
  logic cmp_timeout_q;
  logic [NumBits-1:0] pass_q;
  logic [NumBits-1:0] composite_pass;
  logic row_mode_q;
  logic cmp_start_q;
  logic eye_valid_q;
  eye_cmd_t eye_cmd_q;
  logic [NumBits-1:0] eye_pass_q;
  logic finish_open_q;
  logic eye_done_q;

  logic per_bit;
  logic gate_pair;
  logic write_only;
  logic follow;
  logic paced;
  logic [CodeWidth:0] sweep_end;
  logic stage_done;
  logic [7:0] burst_gap;
  logic fit_step;
  logic fit_commit;
  logic eye_slot;
  logic eye_load_start;
  logic eye_load_code;
  logic eye_load_finish;
  logic [CostWidth:0] used_wide;
  logic [CostWidth:0] limit_wide;

  assign per_bit = (sweep_q.field == DLY_RD_DQ) || (sweep_q.field == DLY_WR_DQ);
  assign gate_pair = (sweep_q.field == DLY_GATE_COARSE) || (sweep_q.field == DLY_GATE_FINE);

  // Leveling feedback comes from the DQS pulses of WR commands, so its bursts
  // are WR only, and a write DQS commit moves the nibble's write DQ with it
  assign write_only = (source_i == CMP_SRC_WLFB);
  assign follow = write_only && (sweep_q.field == DLY_WR_DQS);
  assign paced = gate_pair || follow;

  // The fine gate stage runs 2H - 1 steps past the code range. An edge at the
  // end of its bracket needs H of them, and the other H - 1 cover an edge just
  // past a coarse sample point that passed on noise.
  always_comb begin
    sweep_end = CodeSpan;
    if (sweep_q.field == DLY_GATE_FINE) begin
      sweep_end = CodeSpan + (CodeWidth + 1)'({hysteresis_o, 1'b0} - 4'd1);
    end
  end

  assign stage_done = (code_q == sweep_end) || (gate_pair && code_q != '0 && gate_all_found_i);
  assign burst_gap  = (sweep_q.burst_gap == '0) ? 8'd1 : sweep_q.burst_gap;

  // Fit checks from registered needs
  assign used_wide  = {1'b0, used_i};
  assign limit_wide = {1'b0, limit_i};
  assign fit_step   = (used_wide + step_need_q) <= limit_wide;
  assign fit_commit = (used_wide + commit_need_q) <= limit_wide;

  // Step costs, once per sweep entry
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SW_COST_BURSTS: begin
        burst_cycles_q <= (BurstCyclesWidth'(sweep_q.bursts) * BurstCyclesWidth'(burst_gap)) <<
                          (sweep_q.write_first && !write_only);
        writes_q <= per_bit ? PerBitWrites : (gate_pair ? PerNibbleWrites << 1 : PerNibbleWrites);
      end
      SW_COST_STEP: begin
        step_cost_q <= (writes_q << 1) + CostWidth'(sweep_q.settle) + CostWidth'(burst_cycles_q) +
                       CostWidth'(data_timeout_i) + StepFixed;
        commit_cost_q <= (writes_q << 1) + (follow ? PerBitWrites << 1 : '0) + StepFixed +
                         (paced ? PerNibbleWrites * PairWait : '0);
      end
      SW_COST_NEED: begin
        step_need_q <= (CostWidth + 1)'(step_cost_q) + (CostWidth + 1)'(writes_q << 1) +
                       (CostWidth + 1)'(epi_cost_i) + (CostWidth + 1)'(EndMargin);
        commit_need_q <= (CostWidth + 1)'(commit_cost_q) + (CostWidth + 1)'(writes_q << 1) +
                         (CostWidth + 1)'(epi_cost_i) + (CostWidth + 1)'(EndMargin);
      end
      default: ;
    endcase
  end

  // Eye command register, handed over while the next step runs
  assign eye_slot = !eye_valid_q || eye_ready_i;

  always_comb begin
    state_d = state_q;
    code_d = code_q;
    settle_d = settle_q;
    burst_count_d = burst_count_q;
    write_phase_d = write_phase_q;
    column_d = column_q;
    walk_start_o = 1'b0;
    walk_op_o = DLY_OP_SCRATCH;
    walk_follow_o = 1'b0;
    result_clear_o = 1'b0;
    burst_valid_o = 1'b0;
    burst_last_o = 1'b0;
    eye_load_start = 1'b0;
    eye_load_code = 1'b0;
    eye_load_finish = 1'b0;
    gate_clear_o = 1'b0;
    gate_step_o = 1'b0;
    done_o = 1'b0;
    yield_o = 1'b0;
    fail_o = 1'b0;
    fail_cause_o = ERR_NONE;

    unique case (state_q)
      SW_IDLE: begin
        if (start_i) begin
          code_d  = start_code_i;
          state_d = SW_COST_BURSTS;
        end
      end
      SW_COST_BURSTS: state_d = SW_COST_STEP;
      SW_COST_STEP:   state_d = SW_COST_NEED;
      SW_COST_NEED:   state_d = SW_CHECK;

      // Code step, with a start marker to the eye ahead of code zero
      SW_CHECK: begin
        if (stage_done) begin
          // A Vref row ends here, its fold and commits belong to coc_seq_vref
          if (row_mode_q) begin
            done_o  = 1'b1;
            state_d = SW_IDLE;
          end else begin
            state_d = SW_FINISH_CHECK;
          end
        end else if (fit_step) begin
          if (code_q == '0) begin
            if (eye_slot) begin
              eye_load_start = !gate_pair;
              gate_clear_o = gate_pair;
              walk_start_o = 1'b1;
              state_d = SW_WRITE;
            end
          end else begin
            walk_start_o = 1'b1;
            state_d = SW_WRITE;
          end
        end else begin
          yield_o = 1'b1;
          state_d = SW_IDLE;
        end
      end
      SW_WRITE: begin
        if (walk_idle_i) begin
          settle_d = sweep_q.settle;
          state_d  = SW_SETTLE;
        end
      end
      SW_SETTLE: begin
        if (settle_q == '0) begin
          burst_count_d = '0;
          write_phase_d = sweep_q.write_first || write_only;
          column_d = '0;
          state_d = SW_BURST;
        end else begin
          settle_d = settle_q - 1'b1;
        end
      end
      // The data timeout starts with the transfer of the last command, so it
      // cannot end a step here
      SW_BURST: begin
        if (sweep_q.bursts == '0) begin
          state_d = SW_RESULT;
        end else begin
          burst_valid_o = 1'b1;
          burst_last_o = (burst_count_q == sweep_q.bursts - 1'b1) &&
                         (!write_phase_q || write_only);
          if (burst_ready_i) begin
            column_d = (column_q + BurstColumns) % ColumnWrap;
            burst_count_d = burst_count_q + 1'b1;
            if (burst_count_q == sweep_q.bursts - 1'b1) begin
              burst_count_d = '0;
              column_d = '0;
              write_phase_d = 1'b0;
              if (!write_phase_q || write_only) begin
                state_d = SW_RESULT;
              end
            end
          end
        end
      end
      SW_RESULT: begin
        if (cmp_timeout_q) begin
          fail_o = 1'b1;
          fail_cause_o = ERR_DATA_TIMEOUT;
          state_d = SW_IDLE;
        end else if (cmp_done_q && eye_slot) begin
          eye_load_code = !gate_pair;
          gate_step_o = gate_pair;
          code_d = code_q + 1'b1;
          state_d = SW_CHECK;
        end
      end

      // Commit group
      SW_FINISH_CHECK: begin
        if (!eye_valid_q) begin
          if (fit_commit) begin
            eye_load_finish = !gate_pair;
            result_clear_o = 1'b1;
            walk_start_o = 1'b1;
            walk_op_o = DLY_OP_COMMIT;
            walk_follow_o = follow;
            state_d = SW_COMMIT;
          end else begin
            yield_o = 1'b1;
            state_d = SW_IDLE;
          end
        end
      end
      SW_COMMIT: begin
        walk_op_o = DLY_OP_COMMIT;
        if ((eye_done_q || gate_pair) && !eye_valid_q && walk_idle_i) begin
          code_d  = '0;
          state_d = SW_IDLE;
          if (empty_found_i) begin
            fail_o = 1'b1;
            fail_cause_o = empty_dead_i ? ERR_DEAD_LANE : ERR_EMPTY_EYE;
          end else begin
            done_o = 1'b1;
          end
        end
      end
      default: state_d = SW_IDLE;
    endcase

    // A lost window stops the sweep. Codes whose eye command is loaded are
    // kept, and a sweep lost during its commits starts over.
    if (abort_i) begin
      state_d = SW_IDLE;
      walk_start_o = 1'b0;
      walk_follow_o = 1'b0;
      burst_valid_o = 1'b0;
      burst_last_o = 1'b0;
      eye_load_start = 1'b0;
      eye_load_code = 1'b0;
      eye_load_finish = 1'b0;
      result_clear_o = 1'b0;
      done_o = 1'b0;
      yield_o = 1'b0;
      fail_o = 1'b0;
      code_d = (state_q == SW_COMMIT) ? '0 : code_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SW_IDLE;
      code_q <= '0;
      settle_q <= '0;
      burst_count_q <= '0;
      write_phase_q <= 1'b0;
      column_q <= '0;
      sweep_q <= '0;
      row_mode_q <= 1'b0;
    end else begin
      state_q <= state_d;
      code_q <= code_d;
      settle_q <= settle_d;
      burst_count_q <= burst_count_d;
      write_phase_q <= write_phase_d;
      column_q <= column_d;
      if (state_q == SW_IDLE && start_i) begin
        sweep_q <= step_sweep_t'(entry_i.args);
        row_mode_q <= row_mode_i;
      end
    end
  end

  // Compare step and its result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_start_q <= 1'b0;
      cmp_done_q <= 1'b0;
      cmp_timeout_q <= 1'b0;
    end else begin
      cmp_start_q <= (state_q == SW_SETTLE) && (state_d == SW_BURST);
      // A step that failed on a data timeout leaves its flag set, so the flags
      // clear as the next step enters its bursts
      if (cmp_start_q || ((state_q == SW_SETTLE) && (state_d == SW_BURST))) begin
        cmp_done_q <= 1'b0;
        cmp_timeout_q <= 1'b0;
      end else if (state_q inside {SW_BURST, SW_RESULT}) begin
        if (cmp_done_i) begin
          cmp_done_q <= 1'b1;
        end
        if (cmp_timeout_i) begin
          cmp_timeout_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_done_i && state_q inside {SW_BURST, SW_RESULT}) begin
      pass_q <= cmp_pass_i;
    end
  end

  assign cmp_start_o = cmp_start_q;

  always_comb begin
    cmp_step_o = '0;
    cmp_step_o.subch = owner_i;
    cmp_step_o.source = source_i;
    cmp_step_o.pattern_kind = sweep_q.pattern_kind;
    cmp_step_o.pattern = sweep_q.pattern;
    cmp_step_o.bursts = sweep_q.bursts;
    cmp_step_o.threshold = sweep_q.threshold;
  end

  // Burst commands, WR then RD at the bank and row of the last ACT
  always_comb begin
    step_cmd_t args;
    args = '0;
    args.kind = write_phase_q ? CMD_WR : CMD_RD;
    args.wait_cycles = WaitWidth'(burst_gap - 1'b1);
    burst_entry_o = '{op: OP_CMD, args: StepArgWidth'(args)};
  end
  assign burst_column_o = column_q;

  // Eye commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eye_valid_q <= 1'b0;
      eye_cmd_q <= '0;
      finish_open_q <= 1'b0;
      eye_done_q <= 1'b0;
    end else begin
      if (eye_valid_q && eye_ready_i) begin
        eye_valid_q <= 1'b0;
      end
      if (eye_done_i) begin
        finish_open_q <= 1'b0;
        eye_done_q <= 1'b1;
      end
      if (eye_load_start || eye_load_code || eye_load_finish) begin
        eye_valid_q <= 1'b1;
        eye_cmd_q <= '0;
        eye_cmd_q.subch <= owner_i;
        eye_cmd_q.hysteresis <= sweep_q.hysteresis;
        eye_cmd_q.edge_search <= transition_i;
        if (eye_load_finish) begin
          eye_cmd_q.op <= EYE_OP_FINISH;
          finish_open_q <= 1'b1;
          eye_done_q <= 1'b0;
        end else if (eye_load_start) begin
          eye_cmd_q.op <= EYE_OP_START;
        end else begin
          eye_cmd_q.op   <= EYE_OP_CODE;
          eye_cmd_q.code <= code_t'(code_q[CodeWidth-1:0]);
        end
      end
    end
  end

  // A per-nibble field moves all four bits together, so each lane of a nibble
  // gets the nibble's composite pass and every lane finds the nibble center
  always_comb begin
    for (int n = 0; n < NumNibbles; n++) begin
      composite_pass[n*BitsPerNibble+:BitsPerNibble] =
          {BitsPerNibble{&pass_q[n*BitsPerNibble+:BitsPerNibble]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (eye_load_code) begin
      eye_pass_q <= (per_bit && !row_mode_q) ? pass_q : composite_pass;
    end
  end

  assign eye_valid_o = eye_valid_q;
  assign eye_cmd_o = eye_cmd_q;
  assign eye_pass_o = eye_pass_q;

  // Status
  assign busy_o = (state_q != SW_IDLE);
  assign step_open_o = state_q inside {SW_WRITE, SW_SETTLE, SW_BURST, SW_RESULT};
  assign eye_idle_o = !eye_valid_q && !finish_open_q;
  assign field_o = sweep_q.field;
  assign code_o = code_q;
  assign walk_code_o = code_q;
  assign result_capture_o = (state_q == SW_COMMIT) || finish_open_q;

  // Gate steps pass per nibble
  always_comb begin
    for (int n = 0; n < NumNibbles; n++) begin
      gate_pass_o[n] = &pass_q[n*BitsPerNibble+:BitsPerNibble];
    end
  end
  assign hysteresis_o = (sweep_q.hysteresis == '0) ? 3'd1 : sweep_q.hysteresis;

  // Assertions
  `COC_ASSERT(eye_stable_a, eye_valid_o && !eye_ready_i |=> eye_valid_o && $stable(eye_cmd_o))
  `COC_ASSERT(eye_load_free_a, (eye_load_start || eye_load_code || eye_load_finish) |-> eye_slot)
  `COC_ASSERT(start_when_idle_a, start_i |-> state_q == SW_IDLE)
  `COC_ASSERT(code_in_range_a, code_q <= CodeSpan + (CodeWidth + 1)'(13))
  `COC_ASSERT(gate_no_eye_a, gate_pair && state_q != SW_IDLE |-> !eye_valid_q)
  `COC_ASSERT(
      burst_hold_a,
      burst_valid_o && !burst_ready_i && !abort_i |=> burst_valid_o || abort_i)
  `COC_ASSERT(burst_no_timeout_a, state_q == SW_BURST |-> !cmp_timeout_q)
  `COC_ASSERT_KNOWN(eye_valid_known_a, eye_valid_o)
  `COC_ASSERT_KNOWN(cmp_start_known_a, cmp_start_o)

endmodule
