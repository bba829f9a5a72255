// Step-table scan and entry prefetch of the sequencer
//
// A scan walks one kind's table once and returns the prologue end, the
// epilogue range and the cost of both. A fetch streams a range of entries
// through a three-entry queue, so the executor can start one entry a cycle
// against the one-cycle read latency of the table RAM. After eight reads in a
// row we leave the RAM free for one cycle, which bounds the wait of an APB
// table access, and the prologue and epilogue costs include those cycles.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_table
  import coc_pkg::*;
#(
  parameter int unsigned CostWidth = 22,
  localparam int unsigned IndexWidth = StepIndexWidth + 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // An MRR is costed with its data timeout
  input  logic [CycleCountWidth-1:0] data_timeout_i,

  // Scan of one table
  input  logic scan_start_i,
  input  train_kind_e scan_kind_i,
  output logic scan_busy_o,
  output logic [IndexWidth-1:0] pro_end_o,
  output logic [IndexWidth-1:0] epi_start_o,
  output logic [IndexWidth-1:0] epi_end_o,
  output logic [CostWidth-1:0] pro_cost_o,
  output logic [CostWidth-1:0] epi_cost_o,
  output logic vref_found_o,
  output logic [IndexWidth-1:0] vref_index_o,
  output step_vref_t vref_o,

  // Entry stream
  input  logic fetch_start_i,
  input  train_kind_e fetch_kind_i,
  input  logic [IndexWidth-1:0] fetch_first_i,
  input  logic [IndexWidth-1:0] fetch_end_i,
  output logic entry_valid_o,
  output step_entry_t entry_o,
  input  logic entry_pop_i,
  output logic fetch_idle_o,

  // Step-table RAM
  output logic step_rd_req_o,
  output logic [StepAddrWidth-1:0] step_rd_addr_o,
  input  step_entry_t step_rd_data_i
);

  localparam int unsigned FifoDepth = 3;
  localparam int unsigned FifoPtrWidth = 2;
  localparam int unsigned FifoCountWidth = 2;
  localparam logic [IndexWidth-1:0] TableEnd = IndexWidth'(StepsPerKind);
  localparam int unsigned ReadRun = 8;
  localparam int unsigned RunWidth = 4;
  localparam int unsigned CostGroupWidth = 3;

  typedef logic [StepIndexWidth-1:0] step_index_t;

  function automatic logic [CostWidth-1:0] entry_cost(step_entry_t entry,
                                                     logic [CycleCountWidth-1:0] data_timeout);
    // verilator lint_off UNUSEDSIGNAL
    // Only the wait field, which every opcode with a wait keeps at one place
    step_wait_t args;
    // verilator lint_on UNUSEDSIGNAL
    args = step_wait_t'(entry.args);
    unique case (entry.op)
      OP_MRW, OP_CMD, OP_WAIT: entry_cost = CostWidth'(args.wait_cycles) + 1'b1;
      OP_MRR: entry_cost = CostWidth'(args.wait_cycles) + CostWidth'(data_timeout) + 1'b1;
      default: entry_cost = CostWidth'(1);
    endcase
  endfunction

  // Scan state
  logic scan_busy_q;
  train_kind_e scan_kind_q;
  logic [IndexWidth-1:0] scan_issue_q;
  logic scan_rd_q;
  step_index_t scan_rd_index_q;
  logic data_valid_q;
  step_entry_t data_q;
  step_index_t data_index_q;
  logic pro_open_q;
  logic epi_open_q;
  logic ended_q;
  logic [IndexWidth-1:0] pro_end_q;
  logic [IndexWidth-1:0] epi_start_q;
  logic [IndexWidth-1:0] epi_end_q;
  logic [CostWidth-1:0] pro_cost_q;
  logic [CostWidth-1:0] epi_cost_q;
  logic vref_found_q;
  logic [IndexWidth-1:0] vref_index_q;
  step_vref_t vref_q;
  logic scan_want;
  logic scan_issue;
  logic [CostGroupWidth-1:0] pro_group_q;
  logic [CostGroupWidth-1:0] epi_group_q;

  // Fetch state
  logic fetch_active_q;
  train_kind_e fetch_kind_q;
  logic [IndexWidth-1:0] fetch_next_q;
  logic [IndexWidth-1:0] fetch_end_q;
  logic fetch_rd_q;
  step_entry_t [FifoDepth-1:0] fifo_q;
  logic [FifoPtrWidth-1:0] fifo_rd_ptr_q;
  logic [FifoPtrWidth-1:0] fifo_wr_ptr_q;
  logic [FifoCountWidth-1:0] fifo_count_q;
  logic fetch_want;
  logic fetch_issue;
  logic fifo_push;

  // Consecutive reads
  logic [RunWidth-1:0] run_q;
  logic yield;
  logic fifo_pop;

  // RAM port, scan and fetch never overlap
  assign scan_want = scan_busy_q && (scan_issue_q < TableEnd) && !ended_q;
  assign fetch_want = fetch_active_q && (fetch_next_q < fetch_end_q) &&
                      (int'(fifo_count_q) + int'(fetch_rd_q) < FifoDepth);
  assign scan_issue = scan_want && !yield;
  assign fetch_issue = fetch_want && !yield;

  // APB slot after a run of reads
  assign yield = (run_q == RunWidth'(ReadRun));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (step_rd_req_o) begin
      run_q <= run_q + 1'b1;
    end else begin
      run_q <= '0;
    end
  end

  assign step_rd_req_o = scan_issue || fetch_issue;
  assign step_rd_addr_o = scan_issue ? {scan_kind_q, step_index_t'(scan_issue_q)}
                                     : {fetch_kind_q, step_index_t'(fetch_next_q)};

  // Scan issue and capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q <= 1'b0;
      scan_kind_q <= KIND_WR_LEVEL;
      scan_issue_q <= '0;
      scan_rd_q <= 1'b0;
      scan_rd_index_q <= '0;
      data_valid_q <= 1'b0;
      data_index_q <= '0;
    end else begin
      scan_rd_q <= scan_issue;
      scan_rd_index_q <= step_index_t'(scan_issue_q);
      data_valid_q <= scan_rd_q;
      data_index_q <= scan_rd_index_q;
      if (scan_start_i) begin
        scan_busy_q <= 1'b1;
        scan_kind_q <= scan_kind_i;
        scan_issue_q <= '0;
        scan_rd_q <= 1'b0;
        data_valid_q <= 1'b0;
      end else if (fetch_start_i) begin
        scan_busy_q <= 1'b0;
        scan_rd_q <= 1'b0;
        data_valid_q <= 1'b0;
      end else begin
        if (scan_issue) begin
          scan_issue_q <= scan_issue_q + 1'b1;
        end
        if (!scan_want && !scan_rd_q && !data_valid_q) begin
          scan_busy_q <= 1'b0;
        end
      end
    end
  end

  // Table data needs no reset, it is qualified by data_valid_q
  always_ff @(posedge clk_i) begin
    if (scan_rd_q) begin
      data_q <= step_rd_data_i;
    end
  end

  // Prologue and epilogue bounds and costs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pro_open_q <= 1'b0;
      epi_open_q <= 1'b0;
      ended_q <= 1'b0;
      pro_end_q <= TableEnd;
      epi_start_q <= TableEnd;
      epi_end_q <= TableEnd;
      pro_cost_q <= '0;
      epi_cost_q <= '0;
      pro_group_q <= '0;
      epi_group_q <= '0;
    end else if (scan_start_i) begin
      pro_open_q <= 1'b1;
      epi_open_q <= 1'b0;
      ended_q <= 1'b0;
      pro_end_q <= TableEnd;
      epi_start_q <= TableEnd;
      epi_end_q <= TableEnd;
      pro_cost_q <= '0;
      epi_cost_q <= '0;
      pro_group_q <= '0;
      epi_group_q <= '0;
    end else if (data_valid_q && !ended_q) begin
      // The first entry of every group of eight adds the cycle a fetch of the
      // range can lose to APB
      if (pro_open_q) begin
        if (data_q.op inside {OP_SWEEP, OP_VREF, OP_EPILOGUE, OP_END}) begin
          pro_open_q <= 1'b0;
          pro_end_q  <= IndexWidth'(data_index_q);
        end else begin
          pro_cost_q  <= pro_cost_q + entry_cost(data_q, data_timeout_i) +
                         CostWidth'(pro_group_q == '0);
          pro_group_q <= pro_group_q + 1'b1;
        end
      end
      if (data_q.op == OP_END) begin
        ended_q   <= 1'b1;
        epi_end_q <= IndexWidth'(data_index_q);
        if (!epi_open_q) begin
          epi_start_q <= IndexWidth'(data_index_q);
        end
      end else if (data_q.op == OP_EPILOGUE && !epi_open_q) begin
        epi_open_q  <= 1'b1;
        epi_start_q <= IndexWidth'(data_index_q) + 1'b1;
      end else if (epi_open_q) begin
        epi_cost_q  <= epi_cost_q + entry_cost(data_q, data_timeout_i) +
                       CostWidth'(epi_group_q == '0);
        epi_group_q <= epi_group_q + 1'b1;
      end
    end
  end

  // Only the first Vref entry of a table counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_found_q <= 1'b0;
      vref_index_q <= '0;
      vref_q <= '0;
    end else if (scan_start_i) begin
      vref_found_q <= 1'b0;
    end else if (data_valid_q && !ended_q && !epi_open_q && !vref_found_q &&
                 data_q.op == OP_VREF) begin
      vref_found_q <= 1'b1;
      vref_index_q <= IndexWidth'(data_index_q);
      vref_q <= step_vref_t'(data_q.args);
    end
  end

  assign vref_found_o = vref_found_q;
  assign vref_index_o = vref_index_q;
  assign vref_o = vref_q;

  assign scan_busy_o = scan_busy_q;
  assign pro_end_o = pro_end_q;
  assign epi_start_o = epi_start_q;
  assign epi_end_o = epi_end_q;
  assign pro_cost_o = pro_cost_q;
  assign epi_cost_o = epi_cost_q;

  // Entry fetch
  assign fifo_push = fetch_rd_q;
  assign fifo_pop = entry_pop_i && (fifo_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_kind_q <= KIND_WR_LEVEL;
      fetch_next_q <= '0;
      fetch_end_q <= '0;
      fetch_rd_q <= 1'b0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
      fifo_count_q <= '0;
    end else if (scan_start_i) begin
      fetch_active_q <= 1'b0;
      fetch_rd_q <= 1'b0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
      fifo_count_q <= '0;
    end else if (fetch_start_i) begin
      // A read still in flight belongs to the old range and is not pushed
      fetch_active_q <= 1'b1;
      fetch_kind_q <= fetch_kind_i;
      fetch_next_q <= fetch_first_i;
      fetch_end_q <= fetch_end_i;
      fetch_rd_q <= 1'b0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
      fifo_count_q <= '0;
    end else begin
      fetch_rd_q <= fetch_issue;
      if (fetch_issue) begin
        fetch_next_q <= fetch_next_q + 1'b1;
      end
      if (fifo_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == FifoPtrWidth'(FifoDepth - 1)) ? '0 : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == FifoPtrWidth'(FifoDepth - 1)) ? '0 : fifo_rd_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FifoCountWidth'(fifo_push) - FifoCountWidth'(fifo_pop);
      if (!fetch_issue && (fetch_next_q >= fetch_end_q) && !fetch_rd_q) begin
        fetch_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push && !fetch_start_i && !scan_start_i) begin
      fifo_q[fifo_wr_ptr_q] <= step_rd_data_i;
    end
  end

  assign entry_valid_o = fifo_count_q != '0;
  assign entry_o = fifo_q[fifo_rd_ptr_q];
  assign fetch_idle_o = !fetch_active_q && (fifo_count_q == '0);

  // Assertions
  `COC_ASSERT(scan_fetch_exclusive_a, !(scan_issue && fetch_active_q))
  `COC_ASSERT(read_run_a, run_q <= RunWidth'(ReadRun))
  `COC_ASSERT(yield_free_a, yield |-> !step_rd_req_o)
  `COC_COVER(yield_fetch_c, yield && fetch_want)
  `COC_COVER(yield_scan_c, yield && scan_want)
  `COC_ASSERT(fifo_no_overflow_a,
              !(fifo_push && !fifo_pop && fifo_count_q == FifoCountWidth'(FifoDepth)))
  `COC_ASSERT(fifo_no_underflow_a, entry_pop_i |-> entry_valid_o)
  `COC_ASSERT(start_exclusive_a, !(scan_start_i && fetch_start_i))
  `COC_ASSERT_KNOWN(step_rd_req_known_a, step_rd_req_o)
  `COC_ASSERT_KNOWN(entry_known_a, entry_valid_o ? entry_o : '0)

endmodule
