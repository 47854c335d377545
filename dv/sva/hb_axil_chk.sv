// AXI4-Lite protocol checker, bound to the host port of hb_top
module hb_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [15:0] awaddr,
    input logic [ 2:0] awprot,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [15:0] araddr,
    input logic [ 2:0] arprot,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        irq
);

  // READY sampled on edges 1 to 4 after rst_n rises must be low
  localparam logic [2:0] READY_EDGES = 3'd4;

  logic [2:0] edges_since_reset;
  logic [31:0] aw_count;
  logic [31:0] w_count;
  logic [31:0] b_count;
  logic [31:0] ar_count;
  logic [31:0] r_count;

  // In simulation the synchronized flops start at zero and see no reset edge,
  // so they clear on the first clock edge of the reset. We check reset from
  // its second edge.
  logic reset_held = 1'b0;

  always_ff @(posedge clk) reset_held <= !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_reset <= '0;
    else if (edges_since_reset != '1) edges_since_reset <= edges_since_reset + 3'd1;
  end

  // transfers since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
    end
  end

  // valid held until ready, payload stable
  // verilog_format: off
  property p_held(logic valid, logic ready, logic [47:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_aw_held :
  assert property (p_held(awvalid, awready, {29'd0, awprot, awaddr}))
  else $error("%m: AW changed before AWREADY");

  a_w_held :
  assert property (p_held(wvalid, wready, {12'd0, wstrb, wdata}))
  else $error("%m: W changed before WREADY");

  a_b_held :
  assert property (p_held(bvalid, bready, {46'd0, bresp}))
  else $error("%m: B changed before BREADY");

  a_ar_held :
  assert property (p_held(arvalid, arready, {29'd0, arprot, araddr}))
  else $error("%m: AR changed before ARREADY");

  a_r_held :
  assert property (p_held(rvalid, rready, {14'd0, rresp, rdata}))
  else $error("%m: R changed before RREADY");

  // reset and readiness
  a_not_ready_in_reset :
  assert property (@(posedge clk)
      edges_since_reset < READY_EDGES && (rst_n || reset_held)
      |-> !awready && !wready && !arready)
  else $error("%m: AWREADY, WREADY or ARREADY during reset or before the fourth edge after it");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !bvalid && !rvalid && !irq)
  else $error("%m: BVALID, RVALID or irq during reset");

  // one write and one read at a time
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_count > b_count && w_count > b_count)
  else $error("%m: BVALID before both AW and W were taken");

  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && awready |-> aw_count == b_count)
  else $error("%m: second write address taken before the first write's response");

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> w_count == b_count)
  else $error("%m: second write data taken before the first write's response");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count > r_count)
  else $error("%m: RVALID before AR was taken");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> ar_count == r_count)
  else $error("%m: second read taken before the first one's data");

  // the one-at-a-time rules only bite while a second request is offered
  c_aw_waits :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && aw_count != b_count);

  c_w_waits :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && w_count != b_count);

  c_ar_waits :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && ar_count != r_count);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      wvalid && wready && !(awvalid && awready) && w_count == aw_count && aw_count == b_count);

  c_read_in_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      arvalid && arready && (aw_count != b_count || w_count != b_count));

endmodule
