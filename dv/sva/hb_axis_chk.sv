// AXI4-Stream protocol checker, bound to either stream port of hb_top
module hb_axis_chk #(
    parameter bit DUT_SENDS = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic        tlast,
    input logic [ 3:0] tdest
);

  // The internal reset ends on the second rising edge after rst_n rises and
  // the ports are ready from the fourth, so READY sampled on edges 1 to 4
  // must be low.
  localparam logic [2:0] READY_EDGES = 3'd4;

  logic [2:0] edges_since_reset;
  logic       in_packet;
  logic [3:0] packet_dest;

  // In simulation the synchronized flops start at zero and see no reset edge,
  // so they clear on the first clock edge of the reset. We check reset from
  // its second edge.
  logic       reset_held = 1'b0;

  always_ff @(posedge clk) reset_held <= !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_reset <= '0;
    else if (edges_since_reset != '1) edges_since_reset <= edges_since_reset + 3'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      packet_dest <= '0;
    end else if (tvalid && tready) begin
      in_packet   <= !tlast;
      packet_dest <= tdest;
    end
  end

  // handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%m: TVALID dropped before TREADY");

  // verilog_format: off
  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable({tdest, tlast, tdata}))
  else $error("%m: TDATA, TLAST or TDEST changed while waiting for TREADY");
  // verilog_format: on

  if (DUT_SENDS) begin : g_sender
    a_no_valid_in_reset :
    assert property (@(posedge clk) !rst_n && reset_held |-> !tvalid)
    else $error("%m: TVALID during reset");

    a_dest_in_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && in_packet |-> tdest == packet_dest)
    else $error("%m: TDEST changed inside a frame");
  end else begin : g_receiver
    a_not_ready_in_reset :
    assert property (@(posedge clk)
        edges_since_reset < READY_EDGES && (rst_n || reset_held) |-> !tready)
    else $error("%m: TREADY during reset or before the fourth edge after it");
  end

endmodule
