[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . hb_ctab_check.v hb_ctab_check_fv.sv --top hb_ctab_check_fv
prep -top hb_ctab_check_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/ctab/hb_ctab_check.v
../../rtl/include/hb_defs.vh
hb_ctab_check_fv.sv
