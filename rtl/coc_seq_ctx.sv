// Per-subchannel job context, dirty record and status of the sequencer

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_ctx
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned IndexWidth = StepIndexWidth + 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,

  // Context of the owner
  output logic active_o,
  output train_kind_e kind_o,
  output rank_id_t rank_o,
  output logic [IndexWidth-1:0] step_o,
  output logic [CodeWidth:0] code_o,
  output logic sweep_o,
  output logic base_valid_o,
  output logic [NumNibbles-1:0][CodeWidth-1:0] base_rd_dqs_o,
  output logic [NumNibbles-1:0][CodeWidth-1:0] base_wr_dqs_o,
  output logic rec_all_o,
  output train_kind_e rec_kind_o,
  output rank_id_t rec_rank_o,
  output logic rec_swept_o,
  output dly_field_e rec_field_o,
  output logic rec_mode_o,

  // Save at slice end
  input  logic save_i,
  input  logic active_i,
  input  train_kind_e kind_i,
  input  rank_id_t rank_i,
  input  logic [IndexWidth-1:0] step_i,
  input  logic [CodeWidth:0] code_i,
  input  logic sweep_i,
  input  logic base_valid_i,
  input  logic rec_all_i,
  input  train_kind_e rec_kind_i,
  input  rank_id_t rec_rank_i,
  input  logic rec_swept_i,
  input  dly_field_e rec_field_i,
  input  logic rec_mode_i,

  // DQS base codes of the pass, written as the shadow words arrive
  input  logic base_write_i,
  // verilator lint_off UNUSEDSIGNAL
  // Upper bits are zero in builds with fewer nibbles
  input  nibble_id_t base_nibble_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CodeWidth-1:0] base_rd_dqs_i,
  input  logic [CodeWidth-1:0] base_wr_dqs_i,

  // Record of the slice in progress
  input  logic slice_active_i,
  input  logic slice_dirty_i,

  // Job ends and fences
  input  logic job_done_i,
  input  logic job_failed_i,
  input  err_info_t err_i,
  input  logic stall_event_i,
  input  err_info_t stall_err_i,
  input  logic [NumSubch-1:0] fenced_i,
  input  logic [NumSubch-1:0] pair_dirty_i,

  output logic [NumSubch-1:0] dirty_o,
  output seq_status_t [NumSubch-1:0] status_o
);

  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned NibbleIndexWidth = (NumNibbles > 1) ? $clog2(NumNibbles) : 1;

  typedef logic [CodeWidth-1:0] code_short_t;

  logic [SubchIndexWidth-1:0] owner;
  logic [NibbleIndexWidth-1:0] base_nibble;

  logic [NumSubch-1:0] active_q;
  train_kind_e [NumSubch-1:0] kind_q;
  rank_id_t [NumSubch-1:0] rank_q;
  logic [NumSubch-1:0][IndexWidth-1:0] step_q;
  logic [NumSubch-1:0][CodeWidth:0] code_q;
  logic [NumSubch-1:0] sweep_q;
  logic [NumSubch-1:0] base_valid_q;
  code_short_t [NumSubch-1:0][NumNibbles-1:0] base_rd_dqs_q;
  code_short_t [NumSubch-1:0][NumNibbles-1:0] base_wr_dqs_q;
  logic [NumSubch-1:0] rec_all_q;
  train_kind_e [NumSubch-1:0] rec_kind_q;
  rank_id_t [NumSubch-1:0] rec_rank_q;
  logic [NumSubch-1:0] rec_swept_q;
  dly_field_e [NumSubch-1:0] rec_field_q;
  logic [NumSubch-1:0] rec_mode_q;
  logic [NumSubch-1:0] trained_q;
  logic [NumSubch-1:0] fail_event_q;
  err_info_t [NumSubch-1:0] err_q;

  assign owner = SubchIndexWidth'(owner_i);
  assign base_nibble = NibbleIndexWidth'(base_nibble_i);

  // Job context, dropped by a fence because the fence flushes the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      kind_q <= '{default: KIND_WR_LEVEL};
      rank_q <= '0;
      step_q <= '0;
      code_q <= '0;
      sweep_q <= '0;
      base_valid_q <= '0;
    end else begin
      if (save_i) begin
        active_q[owner] <= active_i;
        kind_q[owner] <= kind_i;
        rank_q[owner] <= rank_i;
        step_q[owner] <= step_i;
        code_q[owner] <= code_i;
        sweep_q[owner] <= sweep_i;
        base_valid_q[owner] <= base_valid_i;
      end
      for (int s = 0; s < NumSubch; s++) begin
        if (fenced_i[s]) begin
          active_q[s] <= 1'b0;
        end
      end
    end
  end

  // Base codes are datapath, qualified by base_valid_q
  always_ff @(posedge clk_i) begin
    if (base_write_i) begin
      base_rd_dqs_q[owner][base_nibble] <= base_rd_dqs_i;
      base_wr_dqs_q[owner][base_nibble] <= base_wr_dqs_i;
    end
  end

  // Dirty record, every subchannel dirty for every kind after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_all_q   <= '1;
      rec_kind_q  <= '{default: KIND_WR_LEVEL};
      rec_rank_q  <= '0;
      rec_swept_q <= '0;
      rec_field_q <= '{default: DLY_RD_DQ};
      rec_mode_q  <= '1;
    end else if (save_i) begin
      rec_all_q[owner]   <= rec_all_i;
      rec_kind_q[owner]  <= rec_kind_i;
      rec_rank_q[owner]  <= rec_rank_i;
      rec_swept_q[owner] <= rec_swept_i;
      rec_field_q[owner] <= rec_field_i;
      rec_mode_q[owner]  <= rec_mode_i;
    end
  end

  // Status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trained_q <= '0;
      fail_event_q <= '0;
      err_q <= '0;
    end else begin
      fail_event_q <= '0;
      if (job_done_i) begin
        trained_q[owner] <= 1'b1;
      end
      if (job_failed_i) begin
        fail_event_q[owner] <= 1'b1;
        err_q[owner] <= err_i;
      end
      // A port-stall fence ends the slice as a lost window, so its record
      // comes from here and not from a slice end
      if (stall_event_i) begin
        fail_event_q[owner] <= 1'b1;
        err_q[owner] <= stall_err_i;
      end
      for (int s = 0; s < NumSubch; s++) begin
        if (fenced_i[s]) begin
          trained_q[s] <= 1'b0;
        end
      end
    end
  end

  // Owner view
  assign active_o = active_q[owner];
  assign kind_o = kind_q[owner];
  assign rank_o = rank_q[owner];
  assign step_o = step_q[owner];
  assign code_o = code_q[owner];
  assign sweep_o = sweep_q[owner];
  assign base_valid_o = base_valid_q[owner];
  assign base_rd_dqs_o = base_rd_dqs_q[owner];
  assign base_wr_dqs_o = base_wr_dqs_q[owner];
  assign rec_all_o = rec_all_q[owner];
  assign rec_kind_o = rec_kind_q[owner];
  assign rec_rank_o = rec_rank_q[owner];
  assign rec_swept_o = rec_swept_q[owner];
  assign rec_field_o = rec_field_q[owner];
  assign rec_mode_o = rec_mode_q[owner];

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      dirty_o[s] = rec_all_q[s] || rec_swept_q[s] || rec_mode_q[s] || pair_dirty_i[s] ||
                   (slice_active_i && owner_i == subch_id_t'(s) && slice_dirty_i);
      status_o[s].dirty = dirty_o[s];
      status_o[s].trained = trained_q[s];
      status_o[s].fail_event = fail_event_q[s];
      status_o[s].err = err_q[s];
    end
  end

  // Assertions
  `COC_ASSERT(owner_in_range_a, int'(owner_i) < NumSubch)
  `COC_ASSERT(end_exclusive_a, !(job_done_i && job_failed_i))
  `COC_ASSERT(end_with_save_a, job_failed_i |-> save_i)
  `COC_ASSERT(stall_not_at_end_a, !(stall_event_i && job_failed_i))

endmodule
