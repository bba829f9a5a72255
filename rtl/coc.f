+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_ram_1p.sv
${COC_ROOT}/rtl/coc_ram_1r1w.sv
${COC_ROOT}/rtl/coc_rst_sync.sv
${COC_ROOT}/rtl/coc_regs.sv
${COC_ROOT}/rtl/coc_sched.sv
${COC_ROOT}/rtl/coc_dfi.sv
${COC_ROOT}/rtl/coc_seq.sv
${COC_ROOT}/rtl/coc_cmp.sv
${COC_ROOT}/rtl/coc_eye.sv
${COC_ROOT}/rtl/coc_track.sv
${COC_ROOT}/rtl/coc_dly.sv
${COC_ROOT}/rtl/coc_top.sv
