[tasks]
prove

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . hb_sched_select.v hb_sched_select_fv.sv --top hb_sched_select_fv
prep -top hb_sched_select_fv
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/top/hb_sched_select.v
../../rtl/include/hb_defs.vh
hb_sched_rules.svh
hb_sched_select_fv.sv
