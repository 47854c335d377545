module hb_cnu (
    input  wire                 clk,
    input  wire                 rst_n,

    input  wire [          3:0] cnu_offset,

    // V2C words of one address, bank (k, s) at [(8k+s)*64 +: 64]
    input  wire                 cnu_in_valid,
    input  wire [          4:0] cnu_in_addr,
    input  wire [       3071:0] cnu_in_v2c,
    input  wire [         47:0] cnu_in_syn,

    // C2V words, HB_CNU_LAT cycles later
    output wire                 cnu_out_valid,
    output wire [          4:0] cnu_out_addr,
    output wire [       3071:0] cnu_out_c2v,

    output wire                 cnu_integrity_err
);
`include "hb_defs.vh"

endmodule
