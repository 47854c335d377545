// Shared read port of the context manager's clients. Requests are granted one
// a cycle, round robin among the first clients, and with FIRST_LAST set the
// last client goes ahead of them whenever it asks. A request offered and not
// taken is kept, because the port holds it stable. The port answers in request
// order, so a FIFO of client numbers routes every response back.
module hb_ctx_portarb #(
    parameter integer CLIENTS    = 5,
    parameter integer CLIENT_W   = 3,
    parameter integer PAYLOAD_W  = 16,
    parameter integer FIRST_LAST = 1,
    parameter integer DEPTH      = 4,
    parameter integer DEPTH_W    = 2
) (
    input wire clk,
    input wire rst_n,

    // clients
    input  wire [          CLIENTS-1:0] arb_req_valid,
    input  wire [CLIENTS*PAYLOAD_W-1:0] arb_req_payload,
    output wire [          CLIENTS-1:0] arb_req_ready,

    // shared port
    output wire                 arb_out_valid,
    output wire [PAYLOAD_W-1:0] arb_out_payload,
    input  wire                 arb_out_ready,
    input  wire                 arb_rsp_valid,

    // response owner, one-hot while arb_rsp_valid
    output wire [CLIENTS-1:0] arb_rsp_client,
    output wire               arb_overrun
);

  localparam integer RingClients = CLIENTS - FIRST_LAST;
  localparam integer RingLastIndex = RingClients - 1;
  localparam integer FirstIndex = CLIENTS - 1;
  localparam [CLIENT_W-1:0] RingLast = RingLastIndex[CLIENT_W-1:0];
  localparam [CLIENT_W-1:0] FirstClient = FirstIndex[CLIENT_W-1:0];
  localparam [CLIENT_W:0] RingSize = RingClients[CLIENT_W:0];

  reg     [CLIENT_W-1:0] arb_ptr;
  reg                    arb_lock;
  reg     [CLIENT_W-1:0] arb_lock_client;
  reg                    pick_valid;
  reg     [CLIENT_W-1:0] pick_client;
  reg     [  CLIENT_W:0] probe;
  integer                step;

  wire                   sel_valid;
  wire    [CLIENT_W-1:0] sel_client;
  wire                   fire;
  wire    [ CLIENTS-1:0] sel_hot;

  // priority client, else round robin from the pointer
  always @(*) begin
    pick_valid  = 1'b0;
    pick_client = arb_ptr;
    for (step = RingClients - 1; step >= 0; step = step - 1) begin
      probe = {1'b0, arb_ptr} + step[CLIENT_W:0];
      if (probe >= RingSize) begin
        probe = probe - RingSize;
      end
      if (arb_req_valid[probe[CLIENT_W-1:0]]) begin
        pick_valid  = 1'b1;
        pick_client = probe[CLIENT_W-1:0];
      end
    end
    if ((FIRST_LAST != 0) && arb_req_valid[FirstClient]) begin
      pick_valid  = 1'b1;
      pick_client = FirstClient;
    end
  end

  assign sel_valid = arb_lock || pick_valid;
  assign sel_client = arb_lock ? arb_lock_client : pick_client;
  assign fire = sel_valid && arb_out_ready;
  assign sel_hot = {{(CLIENTS - 1) {1'b0}}, 1'b1} << sel_client;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ptr         <= {CLIENT_W{1'b0}};
      arb_lock        <= 1'b0;
      arb_lock_client <= {CLIENT_W{1'b0}};
    end else begin
      arb_lock        <= sel_valid && !arb_out_ready;
      arb_lock_client <= sel_client;
      if (fire && !((FIRST_LAST != 0) && (sel_client == FirstClient))) begin
        arb_ptr <= (sel_client == RingLast) ? {CLIENT_W{1'b0}} : sel_client + 1'b1;
      end
    end
  end

  // response owners in request order
  wire [CLIENT_W-1:0] owner_head;
  wire                owner_empty;
  wire                owner_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   DEPTH_W:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hb_fifo #(
      .WIDTH (CLIENT_W),
      .DEPTH (DEPTH),
      .ADDR_W(DEPTH_W)
  ) u_owner (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fire),
      .fifo_wdata(sel_client),
      .fifo_pop  (arb_rsp_valid),
      .fifo_rdata(owner_head),
      .fifo_empty(owner_empty),
      .fifo_full (owner_full),
      .fifo_count(owner_count)
  );

  assign arb_req_ready = fire ? sel_hot : {CLIENTS{1'b0}};
  assign arb_out_valid = sel_valid;
  assign arb_out_payload = arb_req_payload[sel_client*PAYLOAD_W+:PAYLOAD_W];
  assign arb_rsp_client = (arb_rsp_valid && !owner_empty) ?
      ({{(CLIENTS - 1) {1'b0}}, 1'b1} << owner_head) : {CLIENTS{1'b0}};
  assign arb_overrun = (fire && owner_full && !arb_rsp_valid) || (arb_rsp_valid && owner_empty);

endmodule
