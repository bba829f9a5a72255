+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_sched_queue.sv
${COC_ROOT}/rtl/coc_sched_subch.sv
${COC_ROOT}/rtl/coc_sched.sv
${COC_ROOT}/dv/unit/coc_sched_tb.sv
