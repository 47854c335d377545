module hb_cmt (
    input  wire         clk,
    input  wire         rst_n,

    // engines
    input  wire [  7:0] eng_state,
    input  wire [255:0] eng_win,
    input  wire [ 95:0] eng_result,
    output wire [  3:0] eng_rd_valid,
    output wire [ 10:0] eng_rd_addr,
    input  wire [  3:0] eng_rd_data_valid,
    input  wire [255:0] eng_rd_data,
    output wire [  3:0] eng_release,

    // stream state
    input  wire [ 15:0] cfg_enabled,
    input  wire [127:0] cfg_epoch,
    input  wire [ 31:0] cfg_class,
    input  wire [ 31:0] ctab_active_m,
    input  wire [ 35:0] ctab_active_n,
    input  wire [ 15:0] stream_late,

    // effects of a commit
    output wire         release_valid,
    output wire [  3:0] release_stream,
    output wire [  7:0] release_epoch,
    output wire         carry_wr_valid,
    output wire [  3:0] carry_wr_stream,
    output wire [  7:0] carry_wr_epoch,
    output wire [143:0] carry_wr_data,
    output wire [ 15:0] cmt_ref_clr,
    output wire [ 15:0] cmt_halt_set,
    output wire         cmt_done_valid,
    output wire [  3:0] cmt_done_stream,

    // counters and interrupt causes
    output wire [ 15:0] cnt_window_inc,
    output wire [ 15:0] cnt_miss_inc,
    output wire [ 15:0] cnt_unconv_inc,
    output wire         cmt_irq_integrity,

    // output buffer SRAM
    output wire         obuf_en,
    output wire         obuf_we,
    output wire [  7:0] obuf_addr,
    output wire [ 63:0] obuf_wdata,
    input  wire [ 63:0] obuf_rdata,

    // correction output
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [ 63:0] m_axis_tdata,
    output wire         m_axis_tlast,
    output wire [  3:0] m_axis_tdest,

    output wire         cmt_err_valid,
    output wire [  4:0] cmt_err_code,
    output wire [  3:0] cmt_err_stream,
    output wire [ 15:0] cmt_err_detail
);
`include "hb_defs.vh"

endmodule
