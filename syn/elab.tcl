# Elaboration check of coc_top for one build; parameters come from BUILD_PARAMS

set params [split $::env(BUILD_PARAMS)]
yosys read_slang -D SYNTHESIS -f $::env(COC_ROOT)/rtl/coc.f --top coc_top {*}$params
yosys hierarchy -check -top coc_top
yosys proc
yosys flatten
yosys opt_clean

# No latch may be inferred anywhere. read_slang turns a latch in always_comb
# into a mux that feeds itself, which the loop check below also reports.
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

# Loops, undriven and multiply driven nets fail the check
yosys check -assert
