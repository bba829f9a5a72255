[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D COC_FORMAL_OWNER -f coc.f coc_formal_sched.sv --top coc_formal_sched
prep -top coc_formal_sched

[files]
../../rtl/coc.f
coc_formal_sched.sv
