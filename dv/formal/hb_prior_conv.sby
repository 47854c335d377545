[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . hb_prior_conv.v hb_prior_conv_fv.sv --top hb_prior_conv_fv
prep -top hb_prior_conv_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/ctab/hb_prior_conv.v
../../rtl/ctab/hb_prior_thresholds.vh
../../rtl/include/hb_defs.vh
hb_prior_conv_fv.sv
