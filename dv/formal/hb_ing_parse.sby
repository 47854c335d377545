[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL -I . hb_ing_parse.v hb_ing_code.v hb_ing_parse_fv.sv --top hb_ing_parse_fv
prep -top hb_ing_parse_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/top/hb_ing_parse.v
../../rtl/top/hb_ing_code.v
../../rtl/include/hb_defs.vh
../../rtl/include/hb_ing_owner.vh
hb_ing_parse_fv.sv
