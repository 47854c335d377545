module hb_vnu (
    input  wire          clk,
    input  wire          rst_n,

    // class and window parameters
    input  wire [  35:0] vnu_priors,
    input  wire [   5:0] vnu_gamma0,
    input  wire [  95:0] vnu_gamma_table,
    input  wire [   7:0] vnu_erase,

    // pass control from the relay
    input  wire [   1:0] vnu_mode,
    input  wire          vnu_leg_zero,
    input  wire [  31:0] vnu_leg_key,
    input  wire          vnu_marg_swap,

    // issue cycle, same cycle as the C2V read issue
    input  wire          var_issue_valid,
    input  wire [   5:0] var_issue_b,

    // C2V words, HB_VAR_RD_LAT cycles after issue
    input  wire          vnu_in_valid,
    input  wire [   5:0] vnu_in_b,
    input  wire [1535:0] vnu_in_data_c2v,
    input  wire [ 511:0] vnu_in_meas_c2v,
    input  wire [  23:0] vnu_in_types,

    // V2C words, decisions and weight, HB_VNU_LAT cycles later
    output wire          vnu_out_valid,
    output wire [   5:0] vnu_out_b,
    output wire [1535:0] vnu_out_data_v2c,
    output wire [ 511:0] vnu_out_meas_v2c,
    output wire [  95:0] vnu_out_dec,
    output wire [  12:0] vnu_out_weight,
    output wire          vnu_out_any,

    output wire          vnu_integrity_err,

    // access port: marginal read copy
    input  wire          acc_wr_valid,
    input  wire          acc_rd_valid,
    input  wire [  10:0] acc_addr,
    input  wire [  63:0] acc_wdata,
    output wire [  63:0] acc_rdata
);
`include "hb_defs.vh"

endmodule
