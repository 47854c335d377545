// Offer of the commit lane, which commits a window without an engine. Of the
// heads past their lane points the earliest deadline is offered, the lower
// stream first on ties, and only while the context manager is ready. A stream
// that holds the lane for its second window keeps every later deadline back
// as if its head were past its point.
module hb_sched_lane #(
    parameter integer STREAMS  = 16,
    parameter integer STREAM_W = 4,
    parameter integer WSEQ_W   = 16,
    parameter integer ROUNDS   = 8
) (
    input wire clk,
    input wire rst_n,

    // heads past their lane points
    input wire [        STREAMS-1:0] trunc_need,
    input wire [        STREAMS-1:0] lane_hold,
    input wire [STREAMS*STREAMS-1:0] head_before,
    input wire [ STREAMS*WSEQ_W-1:0] head_wseq,
    input wire [ STREAMS*ROUNDS-1:0] head_erase,
    input wire [        STREAMS-1:0] head_preempted,

    // offer to the context manager
    input  wire                trunc_ready,
    output wire [STREAM_W-1:0] pick,
    output wire                fire,
    output wire                offer_valid,
    output wire [STREAM_W-1:0] offer_stream,
    output wire [  WSEQ_W-1:0] offer_wseq,
    output wire [  ROUNDS-1:0] offer_erase,
    output wire                offer_saved
);

  // A window past its point is waiting or preempted, so its order against the other heads has
  // been registered for at least a cycle and no wide compare is needed here.
  wire [STREAMS-1:0] lane_ahead = trunc_need | lane_hold;
  reg [STREAMS-1:0] trunc_first;
  reg [STREAM_W-1:0] pick_stream;
  reg pick_valid;
  reg offer_valid_q;
  reg [STREAM_W-1:0] offer_stream_q;
  reg [WSEQ_W-1:0] offer_wseq_q;
  reg [ROUNDS-1:0] offer_erase_q;
  reg offer_saved_q;
  integer need;
  integer rival;

  always @(*) begin
    for (need = 0; need < STREAMS; need = need + 1) begin
      trunc_first[need] = trunc_need[need];
      for (rival = 0; rival < STREAMS; rival = rival + 1) begin
        if (lane_ahead[rival] && head_before[need*STREAMS+rival]) begin
          trunc_first[need] = 1'b0;
        end
      end
    end
    pick_stream = {STREAM_W{1'b0}};
    pick_valid  = 1'b0;
    for (need = STREAMS - 1; need >= 0; need = need - 1) begin
      if (trunc_first[need]) begin
        pick_stream = need[STREAM_W-1:0];
        pick_valid  = 1'b1;
      end
    end
  end

  // The lane is offered a window only while it is ready to take one, so an
  // offer never stands while an earlier deadline falls due.
  assign fire = pick_valid && !offer_valid_q && trunc_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b0;
      offer_stream_q <= {STREAM_W{1'b0}};
      offer_wseq_q   <= {WSEQ_W{1'b0}};
      offer_erase_q  <= {ROUNDS{1'b0}};
      offer_saved_q  <= 1'b0;
    end else if (fire) begin
      offer_valid_q  <= 1'b1;
      offer_stream_q <= pick_stream;
      offer_wseq_q   <= head_wseq[pick_stream*WSEQ_W+:WSEQ_W];
      offer_erase_q  <= head_erase[pick_stream*ROUNDS+:ROUNDS];
      offer_saved_q  <= head_preempted[pick_stream];
    end else if (trunc_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign pick = pick_stream;
  assign offer_valid = offer_valid_q;
  assign offer_stream = offer_stream_q;
  assign offer_wseq = offer_wseq_q;
  assign offer_erase = offer_erase_q;
  assign offer_saved = offer_saved_q;

endmodule
