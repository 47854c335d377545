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
read_slang -D FORMAL -I . hb_csr.v hb_csr_axil.v hb_csr_counters.v hb_csr_errlog.v hb_csr_errq.v hb_csr_enable_fv.sv --top hb_csr_enable_fv
prep -top hb_csr_enable_fv
flatten
memory_map
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/top/hb_csr.v
../../rtl/top/hb_csr_axil.v
../../rtl/top/hb_csr_counters.v
../../rtl/top/hb_csr_errlog.v
../../rtl/top/hb_csr_errq.v
../../rtl/include/hb_defs.vh
../../rtl/include/hb_regs.vh
hb_csr_enable_fv.sv
