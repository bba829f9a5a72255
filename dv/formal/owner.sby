[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D COC_FORMAL_OWNER -D COC_FORMAL_LEMMAS -f coc.f coc_formal_top.sv --top coc_formal_top
prep -top coc_formal_top

[files]
../../rtl/coc.f
coc_formal_top.sv
