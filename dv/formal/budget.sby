[options]
mode prove
depth 33
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D COC_FORMAL_BUDGET -f coc.f coc_formal_sched.sv --top coc_formal_sched
prep -top coc_formal_sched

[files]
../../rtl/coc.f
coc_formal_sched.sv
