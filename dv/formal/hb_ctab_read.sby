[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . hb_ctab_read.v hb_ctab_read_fv.sv --top hb_ctab_read_fv
prep -top hb_ctab_read_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/ctab/hb_ctab_read.v
../../rtl/include/hb_defs.vh
hb_ctab_read_fv.sv
