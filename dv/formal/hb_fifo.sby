[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL -G DEPTH=4 -G ADDR_W=2 hb_fifo.v hb_fifo_fv.sv --top hb_fifo_fv
depth3: read_slang -D FORMAL -G DEPTH=3 -G ADDR_W=2 hb_fifo.v hb_fifo_fv.sv --top hb_fifo_fv
prep -top hb_fifo_fv
memory_map

[files]
../../rtl/lib/hb_fifo.v
hb_fifo_fv.sv
