[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . hb_cmt_arb.v hb_cmt_arb_fv.sv --top hb_cmt_arb_fv
prep -top hb_cmt_arb_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/top/hb_cmt_arb.v
../../rtl/include/hb_defs.vh
hb_cmt_arb_fv.sv
