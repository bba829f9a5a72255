[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D COC_FORMAL_LEMMAS -f coc.f coc_formal_isolation.sv --top coc_formal_isolation
prep -top coc_formal_isolation

[files]
../../rtl/coc.f
coc_formal_isolation.sv
