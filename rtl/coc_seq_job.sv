// Job context and dirty record of the slice owner

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_job
  import coc_pkg::*;
#(
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned IndexWidth = StepIndexWidth + 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Slice state
  input  seq_state_e state_i,
  input  seq_state_e state_next_i,
  input  logic slice_busy_i,
  input  logic new_job_i,
  input  logic clean_i,
  input  logic exec_done_i,
  input  logic walk_idle_i,
  input  logic shadow_busy_i,
  input  logic fit_ok_i,
  input  logic walk_start_i,
  input  logic [IndexWidth-1:0] pro_end_i,
  input  logic entry_valid_i,
  input  step_entry_t entry_i,
  input  logic mrr_timeout_i,

  // Next job of the owner taken inside the slice
  input  logic chain_done_i,
  input  logic chain_start_i,

  // Sweep progress
  input  logic [CodeWidth:0] sweep_code_i,
  input  logic sweep_done_i,
  input  logic sweep_fail_i,
  input  err_cause_e sweep_fail_cause_i,
  input  nibble_id_t empty_nibble_i,
  input  bit_id_t empty_bit_i,

  // Kind and rank order
  input  train_kind_e cur_kind_i,
  input  rank_id_t cur_rank_i,
  input  logic first_found_i,
  input  train_kind_e first_kind_i,
  input  rank_id_t first_rank_i,
  input  logic next_found_i,
  input  train_kind_e next_kind_i,
  input  rank_id_t next_rank_i,
  input  logic clean_last_i,
  input  train_kind_e clean_next_kind_i,
  input  rank_id_t clean_next_rank_i,

  // Saved context of the owner
  input  logic ctx_active_i,
  input  train_kind_e ctx_kind_i,
  input  rank_id_t ctx_rank_i,
  input  logic [IndexWidth-1:0] ctx_step_i,
  input  logic [CodeWidth:0] ctx_code_i,
  input  logic ctx_sweep_i,
  input  logic ctx_base_valid_i,
  input  logic ctx_rec_all_i,
  input  train_kind_e ctx_rec_kind_i,
  input  rank_id_t ctx_rec_rank_i,
  input  logic ctx_rec_swept_i,
  input  dly_field_e ctx_rec_field_i,
  input  logic ctx_rec_mode_i,

  // Working context
  output logic active_o,
  output train_kind_e kind_o,
  output rank_id_t rank_o,
  output logic [IndexWidth-1:0] step_o,
  output logic [CodeWidth:0] code_o,
  output logic sweep_o,
  output logic base_valid_o,

  // Dirty record
  output logic rec_all_o,
  output train_kind_e rec_kind_o,
  output rank_id_t rec_rank_o,
  output logic rec_swept_o,
  output dly_field_e rec_field_o,
  output logic rec_mode_o,

  // Slice end
  output logic end_job_done_o,
  output logic end_fail_o,
  output logic end_cleanup_o,
  output err_info_t end_err_o
);

  // Job context of the owner
  logic active_q;
  train_kind_e kind_q;
  rank_id_t rank_q;
  logic [IndexWidth-1:0] step_q;
  logic [CodeWidth:0] code_q;
  logic sweep_q;
  logic base_valid_q;

  // Dirty record of the owner
  logic rec_all_q;
  train_kind_e rec_kind_q;
  rank_id_t rec_rank_q;
  logic rec_swept_q;
  dly_field_e rec_field_q;
  logic rec_mode_q;

  // Slice end
  logic end_job_done_q;
  logic end_fail_q;
  logic end_cleanup_q;
  err_info_t end_err_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the swept field of the entry is read here
  step_sweep_t entry_sweep;
  // verilator lint_on UNUSEDSIGNAL

  assign entry_sweep = step_sweep_t'(entry_i.args);

  // Job context and dirty record of the owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      kind_q <= KIND_WR_LEVEL;
      rank_q <= '0;
      step_q <= '0;
      code_q <= '0;
      sweep_q <= 1'b0;
      base_valid_q <= 1'b0;
      rec_all_q <= 1'b0;
      rec_kind_q <= KIND_WR_LEVEL;
      rec_rank_q <= '0;
      rec_swept_q <= 1'b0;
      rec_field_q <= DLY_RD_DQ;
      rec_mode_q <= 1'b0;
      end_job_done_q <= 1'b0;
      end_fail_q <= 1'b0;
      end_cleanup_q <= 1'b0;
      end_err_q <= '0;
    end else begin
      unique case (state_i)
        ST_IDLE: begin
          end_job_done_q <= 1'b0;
          end_fail_q <= 1'b0;
          end_cleanup_q <= 1'b0;
          end_err_q <= '0;
        end
        ST_LOAD: begin
          active_q <= ctx_active_i;
          kind_q <= ctx_kind_i;
          rank_q <= ctx_rank_i;
          step_q <= ctx_step_i;
          code_q <= ctx_code_i;
          sweep_q <= ctx_sweep_i;
          base_valid_q <= ctx_base_valid_i;
          rec_all_q <= ctx_rec_all_i;
          rec_kind_q <= ctx_rec_kind_i;
          rec_rank_q <= ctx_rec_rank_i;
          rec_swept_q <= ctx_rec_swept_i;
          rec_field_q <= ctx_rec_field_i;
          rec_mode_q <= ctx_rec_mode_i;
          if (state_next_i != ST_CLEAN_BEGIN && (new_job_i || !ctx_active_i)) begin
            active_q <= first_found_i;
            kind_q <= first_kind_i;
            rank_q <= first_rank_i;
            step_q <= '0;
            code_q <= '0;
            sweep_q <= 1'b0;
            base_valid_q <= 1'b0;
            end_job_done_q <= !first_found_i;
          end
        end
        ST_CLEAN_RUN: begin
          if (exec_done_i && walk_idle_i) begin
            rec_swept_q <= 1'b0;
            if (rec_all_q && !clean_last_i) begin
              rec_kind_q <= clean_next_kind_i;
              rec_rank_q <= clean_next_rank_i;
            end else begin
              rec_all_q <= 1'b0;
              rec_mode_q <= 1'b0;
              end_cleanup_q <= 1'b1;
            end
          end
        end
        ST_PASS_SCAN: begin
          if (!shadow_busy_i) begin
            base_valid_q <= 1'b1;
          end
        end
        ST_PRO_CHECK: begin
          if (fit_ok_i) begin
            rec_mode_q <= 1'b1;
            rec_kind_q <= kind_q;
            rec_rank_q <= rank_q;
          end
          if (chain_start_i) begin
            active_q <= 1'b1;
          end
        end

        // The completed job went to the scheduler with the job end, so the
        // slice result no longer carries it
        ST_JOB_END: begin
          if (chain_done_i) begin
            end_job_done_q <= 1'b0;
          end
        end
        ST_CHAIN: begin
          kind_q <= first_kind_i;
          rank_q <= first_rank_i;
          step_q <= '0;
          code_q <= '0;
          sweep_q <= 1'b0;
          base_valid_q <= 1'b0;
          end_job_done_q <= !first_found_i;
        end
        ST_PRO_RUN, ST_BODY_RUN: begin
          if (exec_done_i) begin
            if (step_q < pro_end_i) begin
              step_q <= pro_end_i;
            end else if (state_i == ST_BODY_RUN) begin
              step_q <= step_q + 1'b1;
            end
          end
        end
        ST_BODY_DECODE: begin
          if (entry_valid_i && entry_i.op == OP_VREF) begin
            step_q <= step_q + 1'b1;
          end
          if (entry_valid_i && entry_i.op == OP_SWEEP) begin
            rec_field_q <= entry_sweep.field;
            if (!sweep_q) begin
              code_q <= '0;
            end
            sweep_q <= 1'b1;
          end
        end
        // The swept field turns dirty with the first walk of the sweep, which
        // has passed its fit check, and not at the decode. A sweep that
        // yields before its first code step then leaves no write-back for
        // the slice end, which its pass start did not pay for.
        ST_SWEEP: begin
          code_q <= sweep_code_i;
          if (walk_start_i) begin
            rec_swept_q <= 1'b1;
          end
          if (sweep_done_i) begin
            step_q <= step_q + 1'b1;
            code_q <= '0;
            sweep_q <= 1'b0;
            rec_swept_q <= 1'b0;
          end
        end
        ST_PASS_EPI: begin
          if (exec_done_i && walk_idle_i) begin
            rec_mode_q  <= 1'b0;
            rec_swept_q <= 1'b0;
            if (!end_fail_q) begin
              if (next_found_i) begin
                kind_q <= next_kind_i;
                rank_q <= next_rank_i;
                step_q <= '0;
                code_q <= '0;
                sweep_q <= 1'b0;
                base_valid_q <= 1'b0;
              end else begin
                active_q <= 1'b0;
                end_job_done_q <= 1'b1;
              end
            end
          end
        end
        ST_END_RUN: begin
          if (exec_done_i && walk_idle_i) begin
            rec_mode_q  <= 1'b0;
            rec_swept_q <= 1'b0;
          end
        end
        ST_ABANDON: begin
          if (sweep_q) begin
            code_q <= sweep_code_i;
          end
        end
        default: ;
      endcase

      // Failures end the job after the write-back and epilogue
      if (slice_busy_i && !end_fail_q) begin
        if (state_i == ST_SWEEP && sweep_fail_i) begin
          end_fail_q <= 1'b1;
          active_q <= 1'b0;
          end_err_q <= '{
              cause: sweep_fail_cause_i,
              kind: cur_kind_i,
              rank: cur_rank_i,
              nibble: (sweep_fail_cause_i == ERR_DATA_TIMEOUT) ? '0 : empty_nibble_i,
              bit_sel: (sweep_fail_cause_i == ERR_DATA_TIMEOUT) ? '0 : empty_bit_i
          };
        end else if (mrr_timeout_i && !clean_i) begin
          end_fail_q <= 1'b1;
          active_q <= 1'b0;
          end_err_q <= '{
              cause: ERR_DATA_TIMEOUT,
              kind: cur_kind_i,
              rank: cur_rank_i,
              nibble: '0,
              bit_sel: '0
          };
        end
      end
    end
  end

  assign active_o = active_q;
  assign kind_o = kind_q;
  assign rank_o = rank_q;
  assign step_o = step_q;
  assign code_o = code_q;
  assign sweep_o = sweep_q;
  assign base_valid_o = base_valid_q;
  assign rec_all_o = rec_all_q;
  assign rec_kind_o = rec_kind_q;
  assign rec_rank_o = rec_rank_q;
  assign rec_swept_o = rec_swept_q;
  assign rec_field_o = rec_field_q;
  assign rec_mode_o = rec_mode_q;
  assign end_job_done_o = end_job_done_q;
  assign end_fail_o = end_fail_q;
  assign end_cleanup_o = end_cleanup_q;
  assign end_err_o = end_err_q;

  // Assertions
  `COC_ASSERT(fail_ends_job_a, end_fail_q |-> !active_q)
  `COC_ASSERT(chain_after_end_a, chain_done_i |-> !active_q && end_job_done_q && !end_fail_q)
  `COC_ASSERT(sweep_code_range_a, sweep_q |-> code_q <= (CodeWidth + 1)'((1 << CodeWidth) + 7))
  `COC_ASSERT_KNOWN(record_known_a, {rec_all_q, rec_swept_q, rec_mode_q})

endmodule
