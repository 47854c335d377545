// Outcome reports of the context manager's units, one a cycle
module hb_ctx_report (
    input wire clk,
    input wire rst_n,

    // load aborts
    input wire [ 3:0] seq_rep_valid,
    input wire [ 3:0] seq_rep_err,
    input wire [15:0] seq_rep_stream,
    input wire [63:0] seq_rep_detail,

    // save outcomes
    input wire [ 3:0] sv_rep_valid,
    input wire [ 3:0] sv_rep_done,
    input wire [ 3:0] sv_rep_drop,
    input wire [ 3:0] sv_rep_err,
    input wire [15:0] sv_rep_stream,
    input wire [31:0] sv_rep_epoch,
    input wire [63:0] sv_rep_detail,

    // engine-less commit outcomes
    input wire        tr_rep_valid,
    input wire        tr_rep_drop,
    input wire        tr_rep_err,
    input wire [ 3:0] tr_rep_stream,
    input wire [15:0] tr_rep_detail,

    output wire [ 8:0] rep_ack,
    output wire [ 3:0] rep_abort,
    output wire [ 3:0] rep_release,
    output wire [15:0] rep_halt,
    output wire        rep_err,
    output wire        rep_done,
    output wire        rep_drop,
    output wire [ 3:0] rep_stream,
    output wire [ 7:0] rep_epoch,
    output wire [15:0] rep_detail
);
  `include "hb_defs.vh"

  localparam integer Engines = HB_NUM_ENGINES;
  localparam integer Reporters = 2 * HB_NUM_ENGINES + 1;
  localparam integer ReporterW = 4;

  reg     [      Reporters-1:0] rep_valid;
  reg     [      Reporters-1:0] ack;
  reg                           found;
  reg     [      ReporterW-1:0] pick;
  reg     [    HB_STREAM_W-1:0] pick_stream;
  reg     [     HB_EPOCH_W-1:0] pick_epoch;
  reg     [HB_ERR_DETAIL_W-1:0] pick_detail;
  reg                           pick_err;
  reg                           pick_done;
  reg                           pick_drop;
  integer                       unit;
  integer                       engine;

  // Each unit holds its report until it is taken, and the lowest-numbered
  // unit goes first. No unit reports twice per window, so none waits more
  // than eight cycles.
  always @(*) begin
    rep_valid = {tr_rep_valid, sv_rep_valid, seq_rep_valid};
    found     = 1'b0;
    pick      = {ReporterW{1'b0}};
    ack       = {Reporters{1'b0}};
    for (unit = Reporters - 1; unit >= 0; unit = unit - 1) begin
      if (rep_valid[unit]) begin
        found = 1'b1;
        pick  = unit[ReporterW-1:0];
      end
    end
    if (found) begin
      ack[pick] = 1'b1;
    end
  end

  // fields of the report taken
  always @(*) begin
    pick_stream = tr_rep_stream;
    pick_epoch  = {HB_EPOCH_W{1'b0}};
    pick_detail = tr_rep_detail;
    pick_err    = tr_rep_err;
    pick_done   = 1'b0;
    pick_drop   = tr_rep_drop;
    for (engine = 0; engine < Engines; engine = engine + 1) begin
      if (ack[engine]) begin
        pick_stream = seq_rep_stream[engine*HB_STREAM_W+:HB_STREAM_W];
        pick_detail = seq_rep_detail[engine*HB_ERR_DETAIL_W+:HB_ERR_DETAIL_W];
        pick_err    = seq_rep_err[engine];
        pick_drop   = 1'b0;
      end
      if (ack[Engines+engine]) begin
        pick_stream = sv_rep_stream[engine*HB_STREAM_W+:HB_STREAM_W];
        pick_epoch  = sv_rep_epoch[engine*HB_EPOCH_W+:HB_EPOCH_W];
        pick_detail = sv_rep_detail[engine*HB_ERR_DETAIL_W+:HB_ERR_DETAIL_W];
        pick_err    = sv_rep_err[engine];
        pick_done   = sv_rep_done[engine];
        pick_drop   = sv_rep_drop[engine];
      end
    end
  end

  reg [ HB_NUM_ENGINES-1:0] abort_q;
  reg [ HB_NUM_ENGINES-1:0] release_q;
  reg [ HB_NUM_STREAMS-1:0] halt_q;
  reg                       err_q;
  reg                       done_q;
  reg                       drop_q;
  reg [    HB_STREAM_W-1:0] stream_q;
  reg [     HB_EPOCH_W-1:0] epoch_q;
  reg [HB_ERR_DETAIL_W-1:0] detail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      release_q <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= 1'b0;
      done_q    <= 1'b0;
      drop_q    <= 1'b0;
      stream_q  <= {HB_STREAM_W{1'b0}};
      epoch_q   <= {HB_EPOCH_W{1'b0}};
      detail_q  <= {HB_ERR_DETAIL_W{1'b0}};
    end else begin
      abort_q <= ack[Engines-1:0];
      release_q <= ack[2*Engines-1:Engines];
      err_q <= found && pick_err;
      done_q <= found && pick_done;
      drop_q <= found && pick_drop;
      halt_q    <= (found && pick_err) ?
          ({{(HB_NUM_STREAMS - 1) {1'b0}}, 1'b1} << pick_stream) : {HB_NUM_STREAMS{1'b0}};
      if (found) begin
        stream_q <= pick_stream;
        epoch_q  <= pick_epoch;
        detail_q <= pick_detail;
      end
    end
  end

  assign rep_ack     = ack;
  assign rep_abort   = abort_q;
  assign rep_release = release_q;
  assign rep_halt    = halt_q;
  assign rep_err     = err_q;
  assign rep_done    = done_q;
  assign rep_drop    = drop_q;
  assign rep_stream  = stream_q;
  assign rep_epoch   = epoch_q;
  assign rep_detail  = detail_q;

endmodule
