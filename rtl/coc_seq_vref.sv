// Vref rows of the two-dimensional kinds
//
// Runs the row sweep of a Vref table: for each row it writes the row's Vref
// (host Vref by scratch writes, DRAM Vref by MRW), runs the code steps through
// coc_seq_sweep in row mode and hands the row to the eye fold. After the last
// row it asks the eye for the fold result and commits the Vref and the timing
// centers as one group, whose record lets a cleanup roll a cut group forward.
// It also restores the Vref at slice ends and cleanups, and keeps the row
// context, the Vref bit of the dirty record and the trained DRAM Vref.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_vref
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned CostWidth = 22,
  parameter int unsigned EndMargin = 16
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,
  // verilator lint_off UNUSEDSIGNAL
  // Rank bits above the build's ranks are zero
  input  rank_id_t rank_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic shared_i,
  input  logic vref_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // The kind decides the target, and reserved bits are zero
  input  step_vref_t vref_i,
  // verilator lint_on UNUSEDSIGNAL

  // Row sweep of the owner's pass
  input  logic start_i,
  input  logic resume_i,
  // verilator lint_off UNUSEDSIGNAL
  // The opcode was decoded by the slice control
  input  step_entry_t entry_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CodeWidth:0] start_code_i,
  input  logic abort_i,
  input  logic [CostWidth-1:0] used_i,
  input  logic [CostWidth-1:0] limit_i,
  input  logic [CostWidth-1:0] end_cost_i,
  output logic run_o,
  output logic done_o,
  output logic yield_o,
  output logic fail_o,
  output err_cause_e fail_cause_o,
  output nibble_id_t fail_nibble_o,
  output logic eye_idle_o,
  output logic [CostWidth-1:0] restore_cost_o,

  // Slice-end and cleanup restore of the Vref
  input  logic clean_begin_i,
  input  logic clean_check_i,
  input  logic [CodeWidth-1:0] default_vref_i,
  output logic end_need_o,
  output logic clean_need_o,
  output logic [CostWidth-1:0] clean_cost_o,
  input  logic restore_start_i,
  output logic restore_busy_o,

  // Commit group record
  input  logic done_i,
  input  logic drop_i,
  input  logic mrw_xfer_i,
  output logic [BitsPerNibble-1:0] result_landed_o,
  output logic [NumSubch-1:0] group_dirty_o,

  // coc_seq_sweep in row mode
  output logic sweep_start_o,
  output step_entry_t sweep_entry_o,
  output logic [CodeWidth:0] sweep_code_o,
  input  logic sweep_done_i,
  input  logic sweep_yield_i,
  input  logic sweep_fail_i,
  input  err_cause_e sweep_fail_cause_i,
  input  logic sweep_eye_idle_i,

  // Walks of coc_seq_dly
  output logic walk_start_o,
  output dly_op_e walk_op_o,
  output dly_field_e walk_field_o,
  output logic [CodeWidth-1:0] walk_code_o,
  output logic walk_vref_o,
  output logic walk_offset_o,
  output logic [NumNibbles-1:0][CodeWidth-1:0] vref_codes_o,
  input  logic walk_idle_i,
  output logic result_clear_o,
  output logic result_capture_o,

  // Vref MRWs through the command issue
  output logic cmd_valid_o,
  output step_entry_t cmd_entry_o,
  output logic cmd_data_valid_o,
  output logic [MrDataWidth-1:0] cmd_data_o,
  input  logic cmd_ready_i,
  input  logic cmd_idle_i,

  // Eye row and fold commands
  output logic eye_valid_o,
  output eye_cmd_t eye_cmd_o,
  input  logic eye_ready_i,
  input  logic eye_done_i,
  input  logic eye_result_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // The fold result gives the row, the empty flag and the nibble here
  input  eye_result_t eye_result_i
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned RankIndexWidth = (NumRanks > 1) ? $clog2(NumRanks) : 1;
  localparam int unsigned NibbleIndexWidth = (NumNibbles > 1) ? $clog2(NumNibbles) : 1;
  localparam int unsigned RowCountWidth = VrefRowWidth + 1;
  localparam logic [CostWidth-1:0] RowFoldCost = CostWidth'(NumNibbles + 48);
  localparam logic [CostWidth-1:0] HostWrites = CostWidth'(NumNibbles);
  localparam logic [CostWidth-1:0] BitWrites = CostWidth'(BitsPerNibble * NumNibbles);
  localparam logic [CostWidth-1:0] FixedCost = CostWidth'(8);
  localparam int unsigned CountWidth = $clog2(BitsPerNibble * NumNibbles + 1);

  typedef logic [RowCountWidth-1:0] row_count_t;
  typedef logic [CountWidth-1:0] count_t;

  // Vref fields of the table, kept with a commit group for its roll-forward
  typedef struct packed {
    logic [MrIndexWidth-1:0] mr_index;
    logic [7:0] first_row;
    logic [3:0] row_step;
    logic [7:0] codes_per_row;
    logic [WaitWidth-1:0] wait_cycles;
  } group_vref_t;

  typedef enum logic [4:0] {
    VR_IDLE,
    VR_ROW_CHECK,
    VR_SET,
    VR_SET_WAIT,
    VR_SETTLE,
    VR_SWEEP,
    VR_FOLD_CHECK,
    VR_ROW,
    VR_RESULT_CHECK,
    VR_RESULT,
    VR_COMMIT_VREF,
    VR_COMMIT_WAIT,
    VR_COMMIT_TIMING,
    VR_COMMIT_DONE,
    VR_RESTORE,
    VR_RESTORE_WAIT,
    VR_ROLL
  } vref_state_e;

  vref_state_e state_q, state_d;
  logic [SubchIndexWidth-1:0] owner;
  logic [RankIndexWidth-1:0] rank;
  logic [StepArgWidth-1:0] args_q;
  logic [WaitWidth-1:0] settle_q;
  logic [CodeWidth:0] code_q;

  // Per-subchannel row context, Vref bit of the dirty record and trained DRAM Vref
  row_count_t [NumSubch-1:0] row_q;
  logic [NumSubch-1:0] codes_valid_q;
  logic [NumSubch-1:0] dirty_q;
  logic [NumSubch-1:0][NumRanks-1:0] trained_valid_q;
  logic [NumSubch-1:0][NumRanks-1:0][MrDataWidth-1:0] trained_q;

  // Commit group record: open group, timing commits under way, and the count
  // of timing commits that have landed
  logic [NumSubch-1:0] group_q;
  logic [NumSubch-1:0] timing_q;
  count_t [NumSubch-1:0] landed_q;
  group_vref_t [NumSubch-1:0] group_vref_q;
  // verilator lint_off UNUSEDSIGNAL
  // The kind decides the target, and reserved bits are zero
  step_vref_t vref;
  // verilator lint_on UNUSEDSIGNAL
  logic rolling_q;
  count_t streamed_q;

  // Fold result of the commit group
  logic [NumNibbles-1:0][CodeWidth-1:0] vref_codes_q;
  logic [MrDataWidth-1:0] shared_value_q;
  logic empty_found_q;
  logic [NibbleIndexWidth-1:0] empty_nibble_q;

  logic clean_done_q;
  logic eye_valid_q;
  eye_cmd_t eye_cmd_q;
  logic eye_open_q;
  logic eye_load_row;
  logic eye_load_fold;

  row_count_t rows;
  row_count_t row;
  logic [MrDataWidth-1:0] row_value;
  logic [MrDataWidth-1:0] result_value;
  logic [CostWidth-1:0] row_start_cost;
  logic [CostWidth-1:0] commit_cost;
  logic [CostWidth-1:0] restore_cost;
  logic [CostWidth:0] row_start_need_q;
  logic [CostWidth:0] row_fold_need_q;
  logic [CostWidth:0] commit_need_q;
  logic fit_row_start;
  logic fit_row_fold;
  logic fit_commit;
  logic eye_slot;
  logic set_dirty;
  logic clear_dirty;
  logic group_open;
  logic group_close;
  logic timing_landed;
  logic [BitsPerNibble-1:0] result_issued;
  count_t streamed_next;
  logic row_advance;
  logic commit_dram;
  logic host;
  logic [NibbleIndexWidth-1:0] result_nibble;
  step_sweep_t entry_sweep;

  assign owner = SubchIndexWidth'(owner_i);
  assign entry_sweep = step_sweep_t'(args_q);
  assign rank = RankIndexWidth'(rank_i);
  assign host = !shared_i;
  assign result_nibble = NibbleIndexWidth'(eye_result_i.nibble);

  // Rows of the table: a count of 0 acts as 1, counts above the maximum as the maximum
  always_comb begin
    if (vref.row_count == '0) begin
      rows = row_count_t'(1);
    end else if (32'(vref.row_count) > MaxVrefRows) begin
      rows = row_count_t'(MaxVrefRows);
    end else begin
      rows = row_count_t'(vref.row_count);
    end
  end

  assign row = row_q[owner];

  // An open group and its roll-forward use the table's Vref fields of the
  // group's start, because firmware may rewrite the tables in between
  always_comb begin
    vref = vref_i;
    if (group_q[owner] || rolling_q) begin
      vref.mr_index = group_vref_q[owner].mr_index;
      vref.first_row = group_vref_q[owner].first_row;
      vref.row_step = group_vref_q[owner].row_step;
      vref.codes_per_row = group_vref_q[owner].codes_per_row;
      vref.wait_cycles = group_vref_q[owner].wait_cycles;
    end
  end

  // Vref fields are datapath, qualified by the group record
  always_ff @(posedge clk_i) begin
    if (group_open) begin
      group_vref_q[owner] <= '{
          mr_index: vref_i.mr_index,
          first_row: vref_i.first_row,
          row_step: vref_i.row_step,
          codes_per_row: vref_i.codes_per_row,
          wait_cycles: vref_i.wait_cycles
      };
    end
  end

  function automatic logic [MrDataWidth-1:0] vref_value(logic [7:0] first, logic [3:0] step,
                                                        logic [VrefRowWidth-1:0] index);
    vref_value = first + MrDataWidth'(index) * MrDataWidth'(step);
  endfunction

  assign row_value = vref_value(vref.first_row, vref.row_step, VrefRowWidth'(row));
  assign result_value = vref_value(
      vref.first_row, vref.row_step, eye_result_i.best_row[VrefRowWidth-1:0]
  );

  // Costs of the pieces of work, each with the slice end behind it
  always_comb begin
    if (host) begin
      row_start_cost = (HostWrites << 1) + CostWidth'(vref.wait_cycles) + FixedCost;
      commit_cost = (HostWrites << 2) + HostWrites + FixedCost;
      restore_cost = HostWrites << 1;
    end else begin
      row_start_cost = CostWidth'(vref.wait_cycles) + CostWidth'(1) + FixedCost;
      commit_cost = CostWidth'(vref.wait_cycles) + CostWidth'(1) + (BitWrites << 1) +
                    HostWrites + FixedCost;
      restore_cost = CostWidth'(vref.wait_cycles) + CostWidth'(1);
    end
  end

  assign restore_cost_o = restore_cost;

  // A cleanup rolls an open group forward before it restores the Vref
  assign clean_cost_o   = group_q[owner] ? restore_cost + commit_cost : restore_cost;

  always_ff @(posedge clk_i) begin
    row_start_need_q <= (CostWidth + 1)'(row_start_cost) + (CostWidth + 1)'(restore_cost) +
                        (CostWidth + 1)'(end_cost_i) + (CostWidth + 1)'(EndMargin);
    row_fold_need_q <= (CostWidth + 1)'(RowFoldCost) + (CostWidth + 1)'(restore_cost) +
                       (CostWidth + 1)'(end_cost_i) + (CostWidth + 1)'(EndMargin);
    commit_need_q <= (CostWidth + 1)'(commit_cost) + (CostWidth + 1)'(restore_cost) +
                     (CostWidth + 1)'(end_cost_i) + (CostWidth + 1)'(EndMargin);
  end

  assign fit_row_start = ({1'b0, used_i} + row_start_need_q) <= {1'b0, limit_i};
  assign fit_row_fold = ({1'b0, used_i} + row_fold_need_q) <= {1'b0, limit_i};
  assign fit_commit = ({1'b0, used_i} + commit_need_q) <= {1'b0, limit_i};

  assign eye_slot = !eye_valid_q && !eye_open_q && sweep_eye_idle_i;
  assign commit_dram = !host && !empty_found_q;

  // Row loop
  always_comb begin
    state_d = state_q;
    sweep_start_o = 1'b0;
    walk_start_o = 1'b0;
    walk_op_o = DLY_OP_SCRATCH;
    walk_field_o = DLY_HOST_VREF;
    walk_vref_o = 1'b0;
    cmd_valid_o = 1'b0;
    cmd_data_valid_o = 1'b0;
    cmd_data_o = row_value;
    eye_load_row = 1'b0;
    eye_load_fold = 1'b0;
    result_clear_o = 1'b0;
    done_o = 1'b0;
    yield_o = 1'b0;
    fail_o = 1'b0;
    fail_cause_o = ERR_NONE;
    set_dirty = 1'b0;
    clear_dirty = 1'b0;
    group_open = 1'b0;
    group_close = 1'b0;

    unique case (state_q)
      VR_IDLE: begin
        if (start_i) begin
          state_d = VR_ROW_CHECK;
        end else if (restore_start_i) begin
          state_d = VR_RESTORE;
        end
      end

      // Vref of the row, written again whenever a slice resumes it
      VR_ROW_CHECK: begin
        if (row >= rows) begin
          state_d = VR_RESULT_CHECK;
        end else if (fit_row_start) begin
          state_d = VR_SET;
        end else begin
          yield_o = 1'b1;
          state_d = VR_IDLE;
        end
      end
      VR_SET: begin
        set_dirty = 1'b1;
        if (host) begin
          walk_start_o = 1'b1;
          state_d = VR_SET_WAIT;
        end else begin
          cmd_valid_o = 1'b1;
          cmd_data_valid_o = 1'b1;
          if (cmd_ready_i) begin
            state_d = VR_SET_WAIT;
          end
        end
      end
      VR_SET_WAIT: begin
        if (walk_idle_i && cmd_idle_i) begin
          state_d = VR_SETTLE;
        end
      end
      VR_SETTLE: begin
        if (!host || settle_q == '0) begin
          sweep_start_o = 1'b1;
          state_d = VR_SWEEP;
        end
      end
      VR_SWEEP: begin
        if (sweep_done_i) begin
          state_d = VR_FOLD_CHECK;
        end else if (sweep_yield_i) begin
          yield_o = 1'b1;
          state_d = VR_IDLE;
        end else if (sweep_fail_i) begin
          fail_o = 1'b1;
          fail_cause_o = sweep_fail_cause_i;
          state_d = VR_IDLE;
        end
      end

      // Row fold, once the last code is with the eye
      VR_FOLD_CHECK: begin
        if (eye_slot) begin
          if (fit_row_fold) begin
            eye_load_row = 1'b1;
            state_d = VR_ROW;
          end else begin
            yield_o = 1'b1;
            state_d = VR_IDLE;
          end
        end
      end
      VR_ROW: begin
        if (!eye_valid_q) begin
          state_d = VR_ROW_CHECK;
        end
      end

      // Commit group from the fold result
      VR_RESULT_CHECK: begin
        if (eye_slot) begin
          if (fit_commit) begin
            eye_load_fold = 1'b1;
            result_clear_o = 1'b1;
            state_d = VR_RESULT;
          end else begin
            yield_o = 1'b1;
            state_d = VR_IDLE;
          end
        end
      end
      VR_RESULT: begin
        if (!eye_valid_q && !eye_open_q) begin
          state_d = VR_COMMIT_VREF;
        end
      end
      VR_COMMIT_VREF: begin
        group_open = !rolling_q && (host || commit_dram);
        if (host) begin
          walk_start_o = 1'b1;
          walk_op_o = DLY_OP_COMMIT;
          walk_vref_o = 1'b1;
          state_d = VR_COMMIT_WAIT;
        end else if (commit_dram) begin
          cmd_valid_o = 1'b1;
          cmd_data_valid_o = 1'b1;
          cmd_data_o = shared_value_q;
          if (cmd_ready_i) begin
            state_d = VR_COMMIT_WAIT;
          end
        end else begin
          state_d = VR_COMMIT_DONE;
        end
      end
      VR_COMMIT_WAIT: begin
        if (walk_idle_i && cmd_idle_i) begin
          state_d = VR_COMMIT_TIMING;
        end
      end
      VR_COMMIT_TIMING: begin
        if (host || commit_dram) begin
          walk_start_o = 1'b1;
          walk_op_o = DLY_OP_COMMIT;
          walk_field_o = host ? DLY_RD_DQS : DLY_WR_DQ;
        end
        state_d = VR_COMMIT_DONE;
      end
      // The group closes once its last timing commit has landed. A nibble
      // left empty still has its scratch Vref, so the Vref bit then stays for
      // the slice-end restore.
      VR_COMMIT_DONE: begin
        if (walk_idle_i) begin
          group_close = 1'b1;
          if (rolling_q) begin
            state_d = VR_RESTORE;
          end else begin
            clear_dirty = !empty_found_q;
            state_d = VR_IDLE;
            if (empty_found_q) begin
              fail_o = 1'b1;
              fail_cause_o = ERR_EMPTY_EYE;
            end else begin
              done_o = 1'b1;
            end
          end
        end
      end

      // Restore of the swept Vref from the shadow, the page default or the
      // trained DRAM value, after rolling an open group forward
      VR_RESTORE: begin
        if (group_q[owner] && !rolling_q) begin
          state_d = VR_ROLL;
        end else if (host) begin
          walk_start_o = 1'b1;
          walk_op_o = DLY_OP_RESTORE;
          walk_vref_o = 1'b1;
          state_d = VR_RESTORE_WAIT;
        end else begin
          cmd_valid_o = 1'b1;
          cmd_data_valid_o = trained_valid_q[owner][rank];
          cmd_data_o = trained_q[owner][rank];
          if (cmd_ready_i) begin
            state_d = VR_RESTORE_WAIT;
          end
        end
      end
      VR_RESTORE_WAIT: begin
        if (walk_idle_i && cmd_idle_i) begin
          clear_dirty = 1'b1;
          state_d = VR_IDLE;
        end
      end

      // Roll-forward of the group from the fold result that the eye keeps
      VR_ROLL: begin
        if (eye_slot) begin
          eye_load_fold = 1'b1;
          result_clear_o = 1'b1;
          state_d = VR_RESULT;
        end
      end
      default: state_d = VR_IDLE;
    endcase

    if (abort_i) begin
      state_d = VR_IDLE;
      sweep_start_o = 1'b0;
      walk_start_o = 1'b0;
      cmd_valid_o = 1'b0;
      eye_load_row = 1'b0;
      eye_load_fold = 1'b0;
      result_clear_o = 1'b0;
      done_o = 1'b0;
      yield_o = 1'b0;
      fail_o = 1'b0;
      set_dirty = 1'b0;
      clear_dirty = 1'b0;
      group_open = 1'b0;
      group_close = 1'b0;
    end
  end

  assign row_advance = eye_valid_q && eye_ready_i && eye_cmd_q.op == EYE_OP_ROW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VR_IDLE;
      args_q <= '0;
      settle_q <= '0;
      code_q <= '0;
      row_q <= '0;
      codes_valid_q <= '0;
      dirty_q <= '0;
      trained_valid_q <= '0;
      trained_q <= '0;
    end else begin
      state_q <= state_d;

      if (state_q == VR_IDLE && start_i) begin
        args_q <= entry_i.args;
        code_q <= (resume_i && codes_valid_q[owner]) ? start_code_i : '0;
        if (!resume_i) begin
          row_q[owner] <= '0;
          codes_valid_q[owner] <= 1'b0;
        end
      end

      if (state_q == VR_SET_WAIT) begin
        settle_q <= vref.wait_cycles;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (sweep_start_o) begin
        codes_valid_q[owner] <= 1'b1;
      end

      // The row counts as done once the eye takes its row command
      if (row_advance) begin
        row_q[owner] <= row_q[owner] + 1'b1;
        codes_valid_q[owner] <= 1'b0;
        code_q <= '0;
      end

      if (done_o) begin
        row_q[owner] <= '0;
        codes_valid_q[owner] <= 1'b0;
      end

      // A Vref bit without a group whose table lost its Vref entry is
      // dropped, because the restore MRW has no mode-register entry then
      if (set_dirty || group_open) begin
        dirty_q[owner] <= 1'b1;
      end else if (clear_dirty || (clean_check_i && !vref_valid_i && !group_q[owner])) begin
        dirty_q[owner] <= 1'b0;
      end

      // The trained Vref follows the DRAM, so it changes when the MRW transfers
      if (mrw_xfer_i && commit_dram && (state_q inside {VR_COMMIT_VREF, VR_COMMIT_WAIT})) begin
        trained_valid_q[owner][rank] <= 1'b1;
        trained_q[owner][rank] <= shared_value_q;
      end
    end
  end

  // Commit group record, kept through a fence like the dirty record. Writes
  // of the sequencer complete in issue order and a lost window ends the
  // landings, so the timing commits that landed are the first ones issued.
  // The count goes on after a lost window until every write in flight is done.
  assign timing_landed = done_i && !drop_i && group_q[owner] && timing_q[owner];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q   <= '0;
      timing_q  <= '0;
      landed_q  <= '0;
      rolling_q <= 1'b0;
    end else begin
      if (group_open) begin
        group_q[owner]  <= 1'b1;
        landed_q[owner] <= '0;
      end else if (group_close) begin
        group_q[owner] <= 1'b0;
      end else if (timing_landed) begin
        landed_q[owner] <= landed_q[owner] + 1'b1;
      end

      if (state_q == VR_COMMIT_TIMING) begin
        timing_q[owner] <= 1'b1;
      end else if (state_q == VR_COMMIT_VREF || group_close) begin
        timing_q[owner] <= 1'b0;
      end

      if (state_q == VR_RESTORE && state_d == VR_ROLL) begin
        rolling_q <= 1'b1;
      end else if (state_d == VR_IDLE) begin
        rolling_q <= 1'b0;
      end
    end
  end

  // A roll-forward passes over the timing commits that landed, the first
  // ones in issue order, as if their regions were empty. The fold result
  // streams in nibble order, and the walk issues every lane that is not empty.
  always_comb begin
    count_t issued_count;
    result_issued = '0;
    if (host) begin
      result_issued[0] = !eye_result_i.empty[0];
    end else begin
      result_issued = ~eye_result_i.empty;
    end
    issued_count = streamed_q;
    for (int b = 0; b < BitsPerNibble; b++) begin
      result_landed_o[b] = rolling_q && result_issued[b] && (issued_count < landed_q[owner]);
      issued_count = issued_count + count_t'(result_issued[b]);
    end
    streamed_next = issued_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streamed_q <= '0;
    end else if (result_clear_o) begin
      streamed_q <= '0;
    end else if (eye_result_valid_i && result_capture_o) begin
      streamed_q <= streamed_next;
    end
  end

  assign group_dirty_o = group_q;

  // Fold result: Vref value per nibble and the lowest empty nibble
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_found_q  <= 1'b0;
      empty_nibble_q <= '0;
      vref_codes_q   <= '0;
      shared_value_q <= '0;
    end else if (result_clear_o) begin
      empty_found_q  <= 1'b0;
      empty_nibble_q <= '0;
    end else if (eye_result_valid_i && result_capture_o) begin
      vref_codes_q[result_nibble] <= result_value[CodeWidth-1:0];
      if (result_nibble == '0) begin
        shared_value_q <= result_value;
      end
      if (eye_result_i.empty[0] && !empty_found_q) begin
        empty_found_q  <= 1'b1;
        empty_nibble_q <= result_nibble;
      end
    end
  end

  // Eye commands, held until taken even when the window is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eye_valid_q <= 1'b0;
      eye_cmd_q   <= '0;
      eye_open_q  <= 1'b0;
    end else begin
      if (eye_valid_q && eye_ready_i) begin
        eye_valid_q <= 1'b0;
      end
      if (eye_done_i) begin
        eye_open_q <= 1'b0;
      end
      if (eye_load_row || eye_load_fold) begin
        eye_valid_q <= 1'b1;
        eye_open_q <= 1'b1;
        eye_cmd_q <= '0;
        eye_cmd_q.op <= eye_load_row ? EYE_OP_ROW : EYE_OP_FINISH;
        eye_cmd_q.subch <= owner_i;
        eye_cmd_q.hysteresis <= entry_sweep.hysteresis;
        eye_cmd_q.row <= 8'(row);
        eye_cmd_q.codes_per_row <= vref.codes_per_row;
        eye_cmd_q.vref_shared <= shared_i;
        eye_cmd_q.fold <= eye_load_fold;
      end
    end
  end

  assign eye_valid_o = eye_valid_q;
  assign eye_cmd_o = eye_cmd_q;
  assign eye_idle_o = !eye_valid_q && !eye_open_q;
  assign result_capture_o = eye_open_q && (eye_cmd_q.op == EYE_OP_FINISH);

  // Outputs
  always_comb begin
    cmd_entry_o = '0;
    cmd_entry_o.op = OP_MRW;
    cmd_entry_o.args = StepArgWidth'(step_mr_t
'{reserved: '0, mrr_dest: MRR_TO_NONE, mr_index: vref.mr_index, wait_cycles: vref.wait_cycles}
    );
  end

  // The kind fixes the swept field of the rows
  always_comb begin
    step_sweep_t args;
    args = entry_sweep;
    args.field = host ? DLY_RD_DQS : DLY_WR_DQ;
    sweep_entry_o = '{op: OP_SWEEP, args: StepArgWidth'(args)};
  end

  assign walk_code_o = (state_q == VR_RESTORE) ? default_vref_i : row_value[CodeWidth-1:0];
  assign walk_offset_o = shared_i && (run_o || rolling_q);
  assign vref_codes_o = vref_codes_q;
  assign sweep_code_o = code_q;
  assign restore_busy_o = (state_q inside {VR_RESTORE, VR_RESTORE_WAIT, VR_ROLL}) || rolling_q ||
                          restore_start_i;
  assign run_o = (state_q != VR_IDLE) && !(state_q inside {VR_RESTORE, VR_RESTORE_WAIT, VR_ROLL}) &&
                 !rolling_q;

  // A slice end restores a Vref left dirty, and a cleanup does too. The
  // cleanup after reset writes no Vref, because it cannot tell whether the
  // reset cut a Vref sweep and would overwrite a Vref that the codes match.
  assign end_need_o = vref_valid_i && dirty_q[owner];
  assign clean_need_o = !clean_done_q && (group_q[owner] || (vref_valid_i && dirty_q[owner]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_done_q <= 1'b0;
    end else if (clean_begin_i) begin
      clean_done_q <= 1'b0;
    end else if (state_q == VR_RESTORE_WAIT && state_d == VR_IDLE) begin
      clean_done_q <= 1'b1;
    end
  end
  assign fail_nibble_o = nibble_id_t'(empty_nibble_q);

  // Assertions
  `COC_ASSERT(start_idle_a, start_i || restore_start_i |-> state_q == VR_IDLE)
  `COC_ASSERT(start_one_a, !(start_i && restore_start_i))
  `COC_ASSERT(eye_stable_a, eye_valid_o && !eye_ready_i |=> eye_valid_o && $stable(eye_cmd_o))
  `COC_ASSERT(eye_load_free_a, eye_load_row || eye_load_fold |-> !eye_valid_q && !eye_open_q)
  `COC_ASSERT(row_range_a,
              eye_valid_o && eye_cmd_o.op == EYE_OP_ROW |-> 32'(eye_cmd_o.row) < MaxVrefRows)
  `COC_ASSERT(row_context_a, 32'(row_q[owner]) <= MaxVrefRows)
  `COC_ASSERT(walk_when_idle_a, walk_start_o |-> walk_idle_i)
  `COC_ASSERT_KNOWN(eye_valid_known_a, eye_valid_o)
  `COC_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_o)
  `COC_ASSERT_KNOWN(end_need_known_a, end_need_o)
  `COC_ASSERT(group_keeps_dirty_a, group_q[owner] |-> dirty_q[owner])
  `COC_ASSERT(roll_with_flag_a, state_q == VR_ROLL |-> rolling_q)
  `COC_ASSERT_KNOWN(group_known_a, group_q)

endmodule
