[options]
mode bmc
depth 88
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D COC_FORMAL_GRANT -f coc.f coc_formal_sched.sv --top coc_formal_sched
prep -top coc_formal_sched

[files]
../../rtl/coc.f
coc_formal_sched.sv
