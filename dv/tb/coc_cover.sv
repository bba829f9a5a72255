// Cover points of the verification plan that sit inside units, bound in

`include "coc_assert.svh"

module coc_dly_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic seq_valid_i,
    input logic trk_valid_i,
    input logic seq_drop_o,
    input logic trk_drop_o,
    input logic [1:0] b_use_hold_q
);
  `COC_COVER(window_drop_c, seq_drop_o || trk_drop_o)
  `COC_COVER(shadow_bypass_c, |b_use_hold_q)
  `COC_COVER(sources_waiting_c, seq_valid_i && trk_valid_i)
endmodule

module coc_seq_slice_cover
  import coc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input seq_state_e state_q,
    input logic fit_ok,
    input logic ctx_active_i,
    input logic ctx_dirty_i,
    input logic new_job_q
);
  `COC_COVER(sweep_resumed_c, state_q == ST_LOAD && ctx_active_i && !ctx_dirty_i && !new_job_q)
  `COC_COVER(fit_check_end_c,
             !fit_ok && (state_q == ST_PRO_CHECK || state_q == ST_BODY_CHECK ||
                         state_q == ST_CLEAN_CHECK))
endmodule

module coc_sched_subch_cover
  import coc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumClasses-1:0] push_single,
    input logic [NumClasses-1:0][1:0] push,
    input logic [NumClasses-1:0][1:0] accept
);
  logic submit_refused;

  always_comb begin
    submit_refused = 1'b0;
    for (int c = 0; c < NumClasses; c++) submit_refused |= push_single[c] && !accept[c][0];
  end

  `COC_COVER(submit_full_c, submit_refused)
  `COC_COVER(periodic_full_c, push[JOB_PERIODIC][1] && !accept[JOB_PERIODIC][1])
endmodule

module coc_dfi_cover
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input dfi_status_t [NumSubch-1:0] status_o
);
  function automatic logic fenced_by(err_cause_e cause);
    for (int unsigned s = 0; s < NumSubch; s++) begin
      if (status_o[s].fence_event && status_o[s].cause == cause) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One point per cause, so a new cause needs one line here and one in the plan list
  `COC_COVER(fence_mstr_ack_timeout_c, fenced_by(ERR_MSTR_ACK_TIMEOUT))
  `COC_COVER(fence_mstr_ack_stuck_c, fenced_by(ERR_MSTR_ACK_STUCK))
  `COC_COVER(fence_mstr_ack_drop_c, fenced_by(ERR_MSTR_ACK_DROP))
  `COC_COVER(fence_ack_unexpected_c, fenced_by(ERR_ACK_UNEXPECTED))
  `COC_COVER(fence_upd_ack_drop_c, fenced_by(ERR_UPD_ACK_DROP))
  `COC_COVER(fence_upd_ack_stuck_c, fenced_by(ERR_UPD_ACK_STUCK))
  `COC_COVER(fence_data_timeout_c, fenced_by(ERR_DATA_TIMEOUT))
  `COC_COVER(fence_empty_eye_c, fenced_by(ERR_EMPTY_EYE))
  `COC_COVER(fence_dead_lane_c, fenced_by(ERR_DEAD_LANE))
  `COC_COVER(fence_port_stall_c, fenced_by(ERR_PORT_STALL))
endmodule

module coc_eye_cover
  import coc_pkg::*;
#(
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned LengthWidth = CodeWidth + 1,
  localparam int unsigned HystWidth = 3
) (
  input logic clk_i,
  input logic rst_ni,
  input logic update_valid_q,
  input eye_op_e update_op_q,
  input logic update_transition_q,
  input logic [HystWidth-1:0] update_hysteresis_q,
  input logic [BitsPerNibble-1:0] bit_empty,
  input logic [BitsPerNibble-1:0][LengthWidth-1:0] bit_width,
  input logic [BitsPerNibble-1:0][CodeWidth-1:0] bit_start
);
  localparam logic [LengthWidth-1:0] NumCodes = LengthWidth'(2 ** CodeWidth);

  // An interval that starts fewer than H codes below the top can only come from the
  // raw passes at the top, because a run needs H passes in a row to open
  logic raw_extended;

  always_comb begin
    raw_extended = 1'b0;
    for (int unsigned b = 0; b < BitsPerNibble; b++) begin
      if (!bit_empty[b] && bit_width[b] != NumCodes &&
          NumCodes - LengthWidth'(bit_start[b]) < LengthWidth'(update_hysteresis_q))
        raw_extended = 1'b1;
    end
  end

  `COC_COVER(raw_pass_extension_c,
             update_valid_q && !update_transition_q && raw_extended &&
             (update_op_q == EYE_OP_FINISH || update_op_q == EYE_OP_ROW))
endmodule

module coc_regs_page_cover
  import coc_pkg::*;
#(
  parameter int unsigned NumCounters = 6
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [NumCounters-1:0][EventCountWidth-1:0] count_q
);
  logic saturated;

  always_comb begin
    saturated = 1'b0;
    for (int unsigned c = 0; c < NumCounters; c++) saturated |= count_q[c] == '1;
  end

  `COC_COVER(any_count_saturated_c, saturated)
endmodule

bind coc_regs_page coc_regs_page_cover #(
    .NumCounters(NumCounters)
) u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .count_q(count_q)
);
bind coc_dfi coc_dfi_cover #(
    .NumSubch(NumSubch)
) u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .status_o(status_o)
);
bind coc_eye coc_eye_cover #(
    .CodeWidth(CodeWidth)
) u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .update_valid_q(update_valid_q),
    .update_op_q(update_op_q),
    .update_transition_q(update_transition_q),
    .update_hysteresis_q(update_hysteresis_q),
    .bit_empty(bit_empty),
    .bit_width(bit_width),
    .bit_start(bit_start)
);
bind coc_dly coc_dly_cover u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_valid_i(seq_valid_i),
    .trk_valid_i(trk_valid_i),
    .seq_drop_o(seq_drop_o),
    .trk_drop_o(trk_drop_o),
    .b_use_hold_q(b_use_hold_q)
);
bind coc_seq_slice coc_seq_slice_cover u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_q(state_q),
    .fit_ok(fit_ok),
    .ctx_active_i(ctx_active_i),
    .ctx_dirty_i(ctx_dirty_i),
    .new_job_q(new_job_q)
);
bind coc_sched_subch coc_sched_subch_cover u_plan_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_single(push_single),
    .push(push),
    .accept(accept)
);
