# Elaboration check of coc_top for one build; parameters come from BUILD_PARAMS
yosys -import

set params [split $::env(BUILD_PARAMS)]
read_slang -D SYNTHESIS -f $::env(COC_ROOT)/rtl/coc.f --top coc_top {*}$params
hierarchy -check -top coc_top
proc
flatten
opt_clean

# No latch may be inferred anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets fail the check
check -assert
