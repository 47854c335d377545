// One belief-propagation engine: check-node array, variable-node array, edge
// memory and leg sequencer. The shared units load a window through the access
// port, start it, and read the committed decision (or a context) back through
// the same port once the engine reports DONE or STOPPED. Window and class
// parameters written at load are held here and fanned out to the units.
module hb_eng (
    input  wire        clk,
    input  wire        rst_n,

    // control pulses
    input  wire        eng_start,
    input  wire        eng_resume,
    input  wire        eng_stop_req,
    input  wire        eng_trunc_req,
    input  wire        eng_abort_req,
    input  wire        eng_release,

    // access port
    input  wire        eng_wr_valid,
    input  wire [10:0] eng_wr_addr,
    input  wire [63:0] eng_wr_data,
    input  wire        eng_rd_valid,
    input  wire [10:0] eng_rd_addr,
    output wire        eng_rd_data_valid,
    output wire [63:0] eng_rd_data,

    // status
    output wire [ 1:0] eng_state,
    output wire [63:0] eng_win,
    output wire        eng_iter_tick,
    output wire        eng_leg_tick,
    output wire        eng_done,
    output wire [23:0] eng_result
);
`include "hb_defs.vh"

endmodule
