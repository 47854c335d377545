[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . hb_cnu_node.v hb_cnu_node_fv.sv --top hb_cnu_node_fv
prep -top hb_cnu_node_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/eng/hb_cnu_node.v
../../rtl/eng/hb_corr_table.vh
../../rtl/include/hb_defs.vh
hb_cnu_node_fv.sv
