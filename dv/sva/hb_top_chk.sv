// Bound checker of hb_top across units
module hb_top_chk (
    input logic         clk,
    input logic         rst_sync_n,
    input logic         top_ready_en,
    input logic         s_axis_tready,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic [127:0] cfg_epoch,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  1:0] disp_engine,
    input logic         syn_rd_valid,
    input logic [  3:0] syn_rd_stream,
    input logic [  7:0] syn_rd_epoch,
    input logic [  3:0] eng_wr_valid,
    input logic [ 43:0] eng_wr_addr,
    input logic [  3:0] eng_start,
    input logic [  7:0] eng_state,
    input logic [255:0] eng_win,
    input logic [ 15:0] ing_halted,
    input logic         release_valid,
    input logic [  3:0] release_stream
);

  localparam int Engines = 4;
  localparam logic [1:0] EngineIdle = 2'd0;
  localparam logic [1:0] EngineStopped = 2'd3;
  localparam logic [10:0] AddrSynFirst = 11'h0A0;
  localparam logic [10:0] AddrSoftLast = 11'h0C7;

  logic shared_stream;
  logic write_busy_engine;
  logic start_busy_engine;

  always_comb begin
    shared_stream = 1'b0;
    write_busy_engine = 1'b0;
    start_busy_engine = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      for (int f = e + 1; f < Engines; f++) begin
        if ((eng_state[e*2+:2] != EngineIdle) && (eng_state[f*2+:2] != EngineIdle) &&
            (eng_win[e*64+:4] == eng_win[f*64+:4])) begin
          shared_stream = 1'b1;
        end
      end
      // A stopped engine also takes the next window's load words beside its
      // save (syndrome to SOFT2), and nothing else.
      if (eng_wr_valid[e] && (eng_state[e*2+:2] != EngineIdle) &&
          !((eng_state[e*2+:2] == EngineStopped) && (eng_wr_addr[e*11+:11] >= AddrSynFirst) &&
            (eng_wr_addr[e*11+:11] <= AddrSoftLast))) begin
        write_busy_engine = 1'b1;
      end
      if (eng_start[e] && (eng_state[e*2+:2] != EngineIdle)) start_busy_engine = 1'b1;
    end
  end

  // one window per stream
  a_one_window_per_stream :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !shared_stream)
  else $error("%m: two busy engines hold windows of one stream");

  // Engines are dispatched while idle, or while stopped so that the next
  // window loads beside the save, and started only while idle.
  a_dispatch_idle :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      disp_valid && disp_ready |-> eng_state[disp_engine*2+:2] == EngineIdle ||
      eng_state[disp_engine*2+:2] == EngineStopped)
  else $error("%m: dispatch to a running or done engine");

  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !write_busy_engine)
  else $error("%m: load write to a busy engine");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !start_busy_engine)
  else $error("%m: start of a busy engine");

  // ring reads carry the stream's epoch
  a_ring_epoch :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      syn_rd_valid |-> syn_rd_epoch == cfg_epoch[syn_rd_stream*8+:8])
  else $error("%m: ring read with a stale epoch");

  // A halted stream commits no frame, whichever unit halted it.
  a_no_frame_halted :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      release_valid |-> !ing_halted[release_stream])
  else $error("%m: frame committed for a halted stream");

  // no ready right after reset
  a_not_ready_early :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      !top_ready_en |-> !s_axis_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("%m: a port is ready before the readiness delay");

endmodule

bind hb_top hb_top_chk u_hb_top_chk (.*);
