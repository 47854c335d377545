module hb_ctab (
    input  wire        clk,
    input  wire        rst_n,

    // host access to shadow copies, decoded by the register file
    input  wire        host_req_valid,
    output wire        host_req_ready,
    input  wire        host_req_write,
    input  wire [15:0] host_req_addr,
    input  wire [31:0] host_req_wdata,
    output wire        host_rsp_valid,
    output wire [31:0] host_rsp_rdata,
    output wire        host_rsp_err,

    // commit
    input  wire        commit_valid,
    input  wire [ 1:0] commit_class,
    output wire        commit_ready,
    output wire [31:0] class_status,

    // stream selections for the graph checks
    input  wire [15:0] cfg_enabled,
    input  wire [31:0] cfg_class,
    output wire [15:0] same_graph,
    output wire [ 3:0] class_valid,
    output wire [31:0] active_m,
    output wire [35:0] active_n,
    output wire [ 3:0] active_index,
    output wire [ 7:0] copy_dirty,

    // references by windows
    input  wire        ref_set_valid,
    input  wire [ 3:0] ref_set_stream,
    input  wire [ 2:0] ref_set_copy,
    input  wire [15:0] ref_clr,

    // table reads for engine loads
    input  wire        tab_rd_valid,
    output wire        tab_rd_ready,
    input  wire [ 3:0] tab_rd_stream,
    input  wire [ 2:0] tab_rd_copy,
    input  wire [ 7:0] tab_rd_word,
    output wire        tab_rsp_valid,
    output wire [63:0] tab_rsp_data,
    output wire        tab_rsp_tag_err,

    // code table SRAM
    output wire        tabram_en,
    output wire        tabram_we,
    output wire [10:0] tabram_addr,
    output wire [63:0] tabram_wdata,
    output wire [63:0] tabram_bmask,
    input  wire [63:0] tabram_rdata,

    // errors
    output wire        ctab_err_valid,
    output wire [ 4:0] ctab_err_code,
    output wire [ 3:0] ctab_err_stream,
    output wire [15:0] ctab_err_detail
);
`include "hb_defs.vh"

endmodule
