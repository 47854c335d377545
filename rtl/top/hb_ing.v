module hb_ing (
    input  wire         clk,
    input  wire         rst_n,

    // syndrome input
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [ 63:0] s_axis_tdata,
    input  wire         s_axis_tlast,
    input  wire [  3:0] s_axis_tdest,

    // stream configuration
    input  wire         ing_ready_en,
    input  wire [ 15:0] cfg_enabled,
    input  wire [ 15:0] cfg_enable_pulse,
    input  wire [127:0] cfg_epoch,
    input  wire [ 31:0] cfg_class,
    input  wire [ 31:0] ctab_active_m,

    // stream halt on a tag or integrity error
    input  wire [ 15:0] halt_set,
    output wire [ 15:0] ing_halted,

    // window ready
    output wire         win_valid,
    output wire [  3:0] win_stream,
    output wire [ 15:0] win_wseq,
    output wire [  7:0] win_erase,

    // ring release after commit
    input  wire         release_valid,
    input  wire [  3:0] release_stream,
    input  wire [  7:0] release_epoch,

    // syndrome reads for engine loads
    input  wire         syn_rd_valid,
    output wire         syn_rd_ready,
    input  wire [  3:0] syn_rd_stream,
    input  wire [  7:0] syn_rd_epoch,
    input  wire [  3:0] syn_rd_slot,
    input  wire [  1:0] syn_rd_word,
    output wire         syn_rsp_valid,
    output wire [ 63:0] syn_rsp_data,
    output wire         syn_rsp_tag_err,

    // syndrome SRAM
    output wire         synram_en,
    output wire         synram_we,
    output wire [  9:0] synram_addr,
    output wire [ 63:0] synram_wdata,
    input  wire [ 63:0] synram_rdata,

    // events and errors
    output wire         ing_drop,
    output wire         ing_sync_lost,
    output wire         ing_err_valid,
    output wire [  4:0] ing_err_code,
    output wire [  3:0] ing_err_stream,
    output wire [ 15:0] ing_err_detail
);
`include "hb_defs.vh"

endmodule
