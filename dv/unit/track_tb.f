+incdir+${COC_ROOT}/rtl
${COC_ROOT}/rtl/coc_pkg.sv
${COC_ROOT}/rtl/coc_ram_1r1w.sv
${COC_ROOT}/rtl/coc_track_pi.sv
${COC_ROOT}/rtl/coc_track_wdrift.sv
${COC_ROOT}/rtl/coc_track.sv
${COC_ROOT}/dv/unit/coc_track_tb.sv
