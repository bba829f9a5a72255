// Cover points of the verification plan that sit inside units, bound in

`include "coc_assert.svh"

module coc_dly_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic seq_valid_i,
    input logic trk_valid_i,
    input logic seq_drop_o,
    input logic trk_drop_o,
    input logic b_use_hold_q
);
  `COC_COVER(window_drop_c, seq_drop_o || trk_drop_o)
  `COC_COVER(shadow_bypass_c, b_use_hold_q)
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
