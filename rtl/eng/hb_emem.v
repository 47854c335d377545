module hb_emem (
    input  wire          clk,
    input  wire          rst_n,

    // phase control from the relay
    input  wire          phase_start,
    input  wire [   1:0] phase_kind,
    output wire          phase_done,

    // check phase
    output wire          cnu_in_valid,
    output wire [   4:0] cnu_in_addr,
    output wire [3071:0] cnu_in_v2c,
    input  wire          cnu_out_valid,
    input  wire [   4:0] cnu_out_addr,
    input  wire [3071:0] cnu_out_c2v,

    // variable phase
    output wire          var_issue_valid,
    output wire [   5:0] var_issue_b,
    output wire          vnu_in_valid,
    output wire [   5:0] vnu_in_b,
    output wire [1535:0] vnu_in_data_c2v,
    output wire [ 511:0] vnu_in_meas_c2v,
    output wire [  23:0] vnu_in_types,
    input  wire          vnu_out_valid,
    input  wire [   5:0] vnu_out_b,
    input  wire [1535:0] vnu_out_data_v2c,
    input  wire [ 511:0] vnu_out_meas_v2c,
    input  wire [  95:0] vnu_out_dec,

    // parity updates, one per bank, in the cycle of the V2C write
    output wire          par_valid,
    output wire [  47:0] par_en,
    output wire [ 239:0] par_addr,
    output wire [ 383:0] par_bits,

    // access port: schedule copy
    input  wire          acc_wr_valid,
    input  wire          acc_rd_valid,
    input  wire [  10:0] acc_addr,
    input  wire [  63:0] acc_wdata,
    output wire [  63:0] acc_rdata
);
`include "hb_defs.vh"

endmodule
