module hb_sched (
    input  wire         clk,
    input  wire         rst_n,

    // stream configuration
    input  wire [ 15:0] cfg_enabled,
    input  wire [ 15:0] cfg_enable_pulse,
    input  wire [ 15:0] cfg_disable_pulse,
    input  wire [ 63:0] cfg_weight,
    input  wire [383:0] cfg_period,

    // window ready from ingest
    input  wire         win_valid,
    input  wire [  3:0] win_stream,
    input  wire [ 15:0] win_wseq,
    input  wire [  7:0] win_erase,

    // dispatch to the context manager
    output wire         disp_valid,
    input  wire         disp_ready,
    output wire [  3:0] disp_stream,
    output wire [  1:0] disp_engine,
    output wire [ 15:0] disp_wseq,
    output wire [  7:0] disp_erase,
    output wire         disp_resume,

    // engines
    input  wire [  7:0] eng_state,
    input  wire [  3:0] eng_iter_tick,
    input  wire [  3:0] eng_leg_tick,
    input  wire [  3:0] eng_done,
    output wire [  3:0] eng_stop_req,
    output wire [  3:0] eng_trunc_req,
    output wire [  3:0] eng_abort_req,
    input  wire [  3:0] ctx_load_abort,

    // window committed or discarded by the commit unit
    input  wire         cmt_done_valid,
    input  wire [  3:0] cmt_done_stream,

    // stream status
    output wire [ 15:0] stream_late,
    output wire [ 15:0] stream_active,
    output wire [ 15:0] sched_ref_clr,
    output wire [ 15:0] cnt_iter_inc,
    output wire [ 15:0] cnt_preempt_inc
);
`include "hb_defs.vh"

endmodule
