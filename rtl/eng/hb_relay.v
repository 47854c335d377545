module hb_relay (
    input  wire         clk,
    input  wire         rst_n,

    // control pulses and status
    input  wire         rly_start,
    input  wire         rly_resume,
    input  wire         rly_stop_req,
    input  wire         rly_trunc_req,
    input  wire         rly_abort_req,
    input  wire         rly_release,
    output wire [  1:0] rly_state,
    output wire         rly_iter_tick,
    output wire         rly_leg_tick,
    output wire         rly_done,
    output wire [ 23:0] rly_result,

    // window and class parameters
    input  wire [  7:0] rly_cap,
    input  wire [  2:0] rly_solutions,
    input  wire [  6:0] rly_leg_length,
    input  wire [ 31:0] rly_seed,
    input  wire [ 15:0] rly_wseq,

    // phase control
    output wire         phase_start,
    output wire [  1:0] phase_kind,
    input  wire         phase_done,
    output wire [  1:0] vnu_mode,
    output wire         vnu_leg_zero,
    output wire [ 31:0] vnu_leg_key,
    output wire         vnu_marg_swap,

    // syndrome for the check-node array, same cycle as its V2C input
    input  wire         cnu_in_valid,
    input  wire [  4:0] cnu_in_addr,
    output wire [ 47:0] cnu_syn,

    // decisions and parity
    input  wire         vnu_out_valid,
    input  wire [  5:0] vnu_out_b,
    input  wire [ 95:0] vnu_out_dec,
    input  wire [ 12:0] vnu_out_weight,
    input  wire         vnu_out_any,
    input  wire         par_valid,
    input  wire [ 47:0] par_en,
    input  wire [239:0] par_addr,
    input  wire [383:0] par_bits,
    input  wire         integrity_err,

    // access port: syndrome, decision regions, relay state
    input  wire         acc_wr_valid,
    input  wire         acc_rd_valid,
    input  wire [ 10:0] acc_addr,
    input  wire [ 63:0] acc_wdata,
    output wire [ 63:0] acc_rdata
);
`include "hb_defs.vh"

endmodule
