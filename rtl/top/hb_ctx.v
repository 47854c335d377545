module hb_ctx (
    input  wire         clk,
    input  wire         rst_n,

    // dispatch
    input  wire         disp_valid,
    output wire         disp_ready,
    input  wire [  3:0] disp_stream,
    input  wire [  1:0] disp_engine,
    input  wire [ 15:0] disp_wseq,
    input  wire [  7:0] disp_erase,
    input  wire         disp_resume,

    // stream configuration latched at dispatch
    input  wire [ 15:0] cfg_enable_pulse,
    input  wire [127:0] cfg_epoch,
    input  wire [ 31:0] cfg_class,
    input  wire [127:0] cfg_cap,
    input  wire [ 47:0] cfg_solutions,
    input  wire [511:0] cfg_seed,

    // class copies
    input  wire [  3:0] ctab_active_index,
    input  wire [  7:0] ctab_copy_dirty,
    output wire         ref_set_valid,
    output wire [  3:0] ref_set_stream,
    output wire [  2:0] ref_set_copy,
    output wire         tab_rd_valid,
    input  wire         tab_rd_ready,
    output wire [  3:0] tab_rd_stream,
    output wire [  2:0] tab_rd_copy,
    output wire [  7:0] tab_rd_word,
    input  wire         tab_rsp_valid,
    input  wire [ 63:0] tab_rsp_data,
    input  wire         tab_rsp_tag_err,

    // syndrome ring
    output wire         syn_rd_valid,
    input  wire         syn_rd_ready,
    output wire [  3:0] syn_rd_stream,
    output wire [  7:0] syn_rd_epoch,
    output wire [  3:0] syn_rd_slot,
    output wire [  1:0] syn_rd_word,
    input  wire         syn_rsp_valid,
    input  wire [ 63:0] syn_rsp_data,
    input  wire         syn_rsp_tag_err,

    // carry from the commit unit
    input  wire         carry_wr_valid,
    input  wire [  3:0] carry_wr_stream,
    input  wire [  7:0] carry_wr_epoch,
    input  wire [143:0] carry_wr_data,

    // engine loads
    output wire [  3:0] eng_wr_valid,
    output wire [ 10:0] eng_wr_addr,
    output wire [ 63:0] eng_wr_data,
    output wire [  3:0] eng_start,
    output wire [  3:0] eng_resume,

    // a load aborted by a tag mismatch
    output wire [ 15:0] ctx_halt_set,
    output wire [  3:0] ctx_load_abort,

    output wire         ctx_err_valid,
    output wire [  4:0] ctx_err_code,
    output wire [  3:0] ctx_err_stream,
    output wire [ 15:0] ctx_err_detail
);
`include "hb_defs.vh"

endmodule
