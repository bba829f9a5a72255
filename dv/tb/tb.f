+incdir+${COC_ROOT}/dv/tb
${COC_ROOT}/dv/tb/coc_tb_pkg.sv
${COC_ROOT}/dv/tb/coc_apb_driver.sv
${COC_ROOT}/dv/tb/coc_plant.sv
${COC_ROOT}/dv/tb/coc_mc_model.sv
${COC_ROOT}/dv/tb/coc_tlm.sv
${COC_ROOT}/dv/tb/coc_tb_env.sv
${COC_ROOT}/dv/tb/coc_tb_tests.sv
${COC_ROOT}/dv/tb/coc_tb_slices.sv
${COC_ROOT}/dv/tb/coc_tb_train.sv
${COC_ROOT}/dv/tb/coc_tb_track.sv
${COC_ROOT}/dv/tb/coc_tb_share.sv
${COC_ROOT}/dv/tb/coc_tb_regs.sv
${COC_ROOT}/dv/tb/coc_tb_mut.sv
${COC_ROOT}/dv/tb/coc_tb_stall.sv
${COC_ROOT}/dv/tb/coc_top_sva.sv
${COC_ROOT}/dv/tb/coc_cover.sv
${COC_ROOT}/dv/tb/coc_tb_top.sv
${COC_ROOT}/dv/tb/coc_regs_dpi.c
