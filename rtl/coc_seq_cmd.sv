// Command issue of the sequencer
//
// Takes one table entry or sweep burst at a time, drives it on the command
// port and holds the next one off until the entry's wait has run out after the
// transfer. An MRR also holds it off until its data has come back, and hands
// oscillator counts to tracking.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_cmd
  import coc_pkg::*;
#(
  parameter int unsigned NumNibbles = 10
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,
  input  rank_id_t rank_i,
  input  logic live_i,
  input  logic baseline_i,
  input  logic [CycleCountWidth-1:0] data_timeout_i,
  input  logic flush_i,
  input  mr_entry_t [MrTableDepth-1:0] mr_table_i,

  // One entry, or a sweep burst at the bank and row of the last ACT
  input  logic req_valid_i,
  input  step_entry_t req_entry_i,
  input  logic req_burst_i,
  input  logic req_last_i,
  input  logic [ColumnWidth-1:0] req_column_i,
  input  logic mrw_valid_i,
  input  logic [MrDataWidth-1:0] mrw_data_i,
  output logic req_ready_o,
  output logic idle_o,
  output logic mrr_timeout_o,
  output logic last_xfer_o,

  // Command port
  output logic cmd_valid_o,
  input  logic cmd_ready_i,
  output cmd_t cmd_o,

  // MRR capture and oscillator counts
  output logic mrr_start_o,
  input  logic mrr_valid_i,
  input  logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data_i,
  output logic osc_valid_o,
  output osc_tag_t osc_tag_o,
  output logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_o
);

  logic pend_q;
  cmd_t cmd_q;
  logic [WaitWidth-1:0] wait_q;
  logic [WaitWidth-1:0] wait_load_q;
  logic is_mrr_q;
  logic last_q;
  mrr_dest_e mrr_dest_q;
  logic mrr_wait_q;
  mrr_dest_e mrr_wait_dest_q;
  rank_id_t mrr_rank_q;
  logic mrr_baseline_q;
  logic [CycleCountWidth:0] mrr_timer_q;
  logic mrr_timeout_q;
  logic [BankWidth-1:0] act_bank_q;
  logic [RowWidth-1:0] act_row_q;
  logic osc_valid_q;
  osc_tag_t osc_tag_q;
  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_q;

  logic xfer;
  logic accept;
  // verilator lint_off UNUSEDSIGNAL
  // Views of one entry, each opcode uses its own fields
  step_mr_t mr_args;
  step_cmd_t cmd_args;
  step_wait_t wait_args;
  // verilator lint_on UNUSEDSIGNAL
  mr_entry_t mr_entry;

  assign xfer = pend_q && live_i && cmd_ready_i;

  // The next entry may load in the transfer cycle when it has no wait
  assign req_ready_o = !mrr_wait_q && (wait_q <= WaitWidth'(1)) &&
                       (!pend_q || (xfer && wait_load_q == '0 && !is_mrr_q));
  assign accept = req_valid_i && req_ready_o;

  assign mr_args = step_mr_t'(req_entry_i.args);
  assign cmd_args = step_cmd_t'(req_entry_i.args);
  assign wait_args = step_wait_t'(req_entry_i.args);
  assign mr_entry = mr_table_i[mr_args.mr_index];

  // Pending command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      wait_q <= '0;
      wait_load_q <= '0;
      is_mrr_q <= 1'b0;
      last_q <= 1'b0;
      mrr_dest_q <= MRR_TO_NONE;
    end else if (flush_i) begin
      pend_q   <= 1'b0;
      wait_q   <= '0;
      is_mrr_q <= 1'b0;
      last_q   <= 1'b0;
    end else begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (xfer) begin
        pend_q <= 1'b0;
        wait_q <= wait_load_q;
      end
      if (accept) begin
        unique case (req_entry_i.op)
          OP_MRW, OP_MRR, OP_CMD: begin
            pend_q <= 1'b1;
            wait_load_q <= wait_args.wait_cycles;
            is_mrr_q <= (req_entry_i.op == OP_MRR);
            last_q <= req_burst_i && req_last_i;
            mrr_dest_q <= mr_args.mrr_dest;
          end
          OP_WAIT: begin
            wait_q <= wait_args.wait_cycles;
          end
          default: ;
        endcase
      end
    end
  end

  // Command fields need no reset, they are qualified by pend_q
  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= '0;
      cmd_q.rank <= rank_i;
      unique case (req_entry_i.op)
        OP_MRW: begin
          cmd_q.kind <= CMD_MRW;
          cmd_q.mr_addr <= mr_entry.mr_addr;
          cmd_q.mr_data <= mrw_valid_i ? mrw_data_i : mr_entry.mr_data;
        end
        OP_MRR: begin
          cmd_q.kind <= CMD_MRR;
          cmd_q.mr_addr <= mr_entry.mr_addr;
        end
        default: begin
          cmd_q.kind <= cmd_args.kind;
          cmd_q.all_banks <= cmd_args.all_banks;
          cmd_q.bank <= req_burst_i ? act_bank_q : cmd_args.bank;
          cmd_q.row <= req_burst_i ? act_row_q : cmd_args.row;
          cmd_q.column <= req_column_i;
        end
      endcase
    end
  end

  always_comb begin
    cmd_o = cmd_q;
    cmd_o.subch = owner_i;
  end

  assign cmd_valid_o = pend_q && live_i;

  // Bank and row of the last ACT of the slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_bank_q <= '0;
      act_row_q  <= '0;
    end else if (flush_i) begin
      act_bank_q <= '0;
      act_row_q  <= '0;
    end else if (xfer && cmd_q.kind == CMD_ACT) begin
      act_bank_q <= cmd_q.bank;
      act_row_q  <= cmd_q.row;
    end
  end

  // MRR data wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_wait_q <= 1'b0;
      mrr_wait_dest_q <= MRR_TO_NONE;
      mrr_rank_q <= '0;
      mrr_baseline_q <= 1'b0;
      mrr_timer_q <= '0;
      mrr_timeout_q <= 1'b0;
      osc_valid_q <= 1'b0;
      osc_tag_q <= '0;
    end else begin
      mrr_timeout_q <= 1'b0;
      osc_valid_q   <= 1'b0;
      if (flush_i) begin
        mrr_wait_q <= 1'b0;
      end else if (xfer && is_mrr_q) begin
        mrr_wait_q <= 1'b1;
        mrr_wait_dest_q <= mrr_dest_q;
        mrr_rank_q <= cmd_q.rank;
        mrr_baseline_q <= baseline_i;
        // The capture reaches us two cycles after its burst, so a burst
        // data_timeout cycles after the transfer still counts
        mrr_timer_q <= {1'b0, data_timeout_i} + 1'b1;
      end else if (mrr_wait_q) begin
        if (mrr_valid_i) begin
          mrr_wait_q <= 1'b0;
          osc_valid_q <= (mrr_wait_dest_q != MRR_TO_NONE);
          osc_tag_q.subch <= owner_i;
          osc_tag_q.rank <= mrr_rank_q;
          osc_tag_q.high_byte <= (mrr_wait_dest_q == MRR_TO_OSC_HIGH);
          osc_tag_q.baseline <= mrr_baseline_q;
        end else if (mrr_timer_q == '0) begin
          mrr_wait_q <= 1'b0;
          mrr_timeout_q <= 1'b1;
        end else begin
          mrr_timer_q <= mrr_timer_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mrr_wait_q && mrr_valid_i) begin
      osc_data_q <= mrr_data_i;
    end
  end

  assign idle_o = !pend_q && (wait_q == '0) && !mrr_wait_q;
  // The compare unit takes the next read burst of the owner as the MRR data
  assign mrr_start_o = xfer && is_mrr_q;
  assign mrr_timeout_o = mrr_timeout_q;
  // The data timeout of a code step counts from here
  assign last_xfer_o = xfer && last_q;
  assign osc_valid_o = osc_valid_q;
  assign osc_tag_o = osc_tag_q;
  assign osc_data_o = osc_data_q;

  // Assertions
  `COC_ASSERT(accept_when_ready_a, accept |-> req_ready_o)
  `COC_ASSERT(cmd_live_a, cmd_valid_o |-> live_i)
  `COC_ASSERT(cmd_stable_a, pend_q && !xfer && !flush_i |=> pend_q && $stable(cmd_q))
  `COC_ASSERT(mrr_capture_in_wait_a, osc_valid_o |-> $past(mrr_wait_q))
  `COC_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_o)
  `COC_ASSERT_KNOWN(cmd_known_a, cmd_valid_o ? cmd_o : '0)

endmodule
