+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_ram_1p.sv
${COC_ROOT}/rtl/coc_ram_1r1w.sv
${COC_ROOT}/rtl/coc_rst_sync.sv
${COC_ROOT}/rtl/coc_regs_page.sv
${COC_ROOT}/rtl/coc_regs_fair.sv
${COC_ROOT}/rtl/coc_regs_check.sv
${COC_ROOT}/rtl/coc_regs_cost.sv
${COC_ROOT}/rtl/coc_regs.sv
${COC_ROOT}/rtl/coc_sched_queue.sv
${COC_ROOT}/rtl/coc_sched_subch.sv
${COC_ROOT}/rtl/coc_sched.sv
${COC_ROOT}/rtl/coc_dfi_mstr.sv
${COC_ROOT}/rtl/coc_dfi_upd.sv
${COC_ROOT}/rtl/coc_dfi.sv
${COC_ROOT}/rtl/coc_seq_cmd.sv
${COC_ROOT}/rtl/coc_seq_ctx.sv
${COC_ROOT}/rtl/coc_seq_job.sv
${COC_ROOT}/rtl/coc_seq_order.sv
${COC_ROOT}/rtl/coc_seq_gate.sv
${COC_ROOT}/rtl/coc_seq_pair.sv
${COC_ROOT}/rtl/coc_seq_slice.sv
${COC_ROOT}/rtl/coc_seq_dly.sv
${COC_ROOT}/rtl/coc_seq_sweep.sv
${COC_ROOT}/rtl/coc_seq_table.sv
${COC_ROOT}/rtl/coc_seq_vref.sv
${COC_ROOT}/rtl/coc_seq.sv
${COC_ROOT}/rtl/coc_cmp.sv
${COC_ROOT}/rtl/coc_eye_bit.sv
${COC_ROOT}/rtl/coc_eye_fold.sv
${COC_ROOT}/rtl/coc_eye.sv
${COC_ROOT}/rtl/coc_track_pi.sv
${COC_ROOT}/rtl/coc_track_wdrift.sv
${COC_ROOT}/rtl/coc_track.sv
${COC_ROOT}/rtl/coc_dly.sv
${COC_ROOT}/rtl/coc_top.sv
