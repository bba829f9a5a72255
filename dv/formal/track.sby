[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f coc.f coc_formal_track.sv --top coc_formal_track
prep -top coc_formal_track

[files]
../../rtl/coc.f
coc_formal_track.sv
