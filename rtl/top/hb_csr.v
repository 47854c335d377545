module hb_csr (
    input  wire         clk,
    input  wire         rst_n,

    // AXI4-Lite slave
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 15:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 15:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         irq,

    input  wire         csr_ready_en,

    // stream configuration
    output wire [ 15:0] cfg_enabled,
    output wire [ 15:0] cfg_enable_pulse,
    output wire [ 15:0] cfg_disable_pulse,
    output wire [127:0] cfg_epoch,
    output wire [ 31:0] cfg_class,
    output wire [ 63:0] cfg_weight,
    output wire [127:0] cfg_cap,
    output wire [ 47:0] cfg_solutions,
    output wire [383:0] cfg_period,
    output wire [511:0] cfg_seed,
    input  wire [ 15:0] stream_active,
    input  wire [ 15:0] stream_halted,

    // code tables
    output wire         host_req_valid,
    input  wire         host_req_ready,
    output wire         host_req_write,
    output wire [ 15:0] host_req_addr,
    output wire [ 31:0] host_req_wdata,
    input  wire         host_rsp_valid,
    input  wire [ 31:0] host_rsp_rdata,
    input  wire         host_rsp_err,
    output wire         commit_valid,
    output wire [  1:0] commit_class,
    input  wire         commit_ready,
    input  wire [ 31:0] class_status,
    input  wire [ 15:0] same_graph,
    input  wire [  3:0] class_valid,

    // status and counters
    input  wire [  3:0] engine_busy,
    input  wire [ 15:0] cnt_window_inc,
    input  wire [ 15:0] cnt_iter_inc,
    input  wire [ 15:0] cnt_preempt_inc,
    input  wire [ 15:0] cnt_miss_inc,
    input  wire [ 15:0] cnt_unconv_inc,
    input  wire         ev_drop,
    input  wire         ev_sync_lost,
    input  wire         ev_integrity,

    // error sources: ingest, code tables, context manager, commit
    input  wire [  3:0] err_valid,
    input  wire [ 19:0] err_code,
    input  wire [ 15:0] err_stream,
    input  wire [ 63:0] err_detail
);
`include "hb_defs.vh"
`include "hb_regs.vh"

endmodule
