[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f coc.f coc_formal_dly.sv --top coc_formal_dly
prep -top coc_formal_dly

[files]
../../rtl/coc.f
coc_formal_dly.sv
