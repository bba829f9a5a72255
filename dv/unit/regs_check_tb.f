+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_regs_fair.sv
${COC_ROOT}/rtl/coc_regs_check.sv
${COC_ROOT}/rtl/coc_regs_cost.sv
${COC_ROOT}/dv/unit/coc_regs_check_tb.sv
