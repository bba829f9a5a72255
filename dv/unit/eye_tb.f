+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_ram_1r1w.sv
${COC_ROOT}/rtl/coc_ram_1p.sv
${COC_ROOT}/rtl/coc_eye_bit.sv
${COC_ROOT}/rtl/coc_eye_fold.sv
${COC_ROOT}/rtl/coc_eye.sv
${COC_ROOT}/dv/unit/coc_eye_tb.sv
