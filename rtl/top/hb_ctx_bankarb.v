// Context bank arbiter. Every cycle each client bids for the set of banks of
// its next access, and the bids are granted greedily in round-robin order
// among the saves and restores, then the engine-less commit, so any number of
// accesses on disjoint banks go in one cycle. A bid that failed its owner check
// is granted at once without banks, so its client sees the error in order.
module hb_ctx_bankarb (
    input wire clk,
    input wire rst_n,

    input  wire [  8:0] bank_bid_valid,
    input  wire [107:0] bank_bid_mask,
    input  wire [  8:0] bank_bid_ok,
    output wire [  8:0] bank_grant
);
  `include "hb_defs.vh"

  localparam integer Clients = 2 * HB_NUM_ENGINES + 1;
  localparam integer RingClients = 2 * HB_NUM_ENGINES;
  localparam integer ClientW = 3;
  localparam integer LowClient = Clients - 1;

  reg     [     ClientW-1:0] rr_ptr;
  reg     [HB_CTX_BANKS-1:0] banks_used;
  reg     [     Clients-1:0] grant;
  reg                        first_found;
  reg     [     ClientW-1:0] first_client;
  reg     [     ClientW-1:0] probe;
  reg     [       ClientW:0] index;
  integer                    step;

  // The round-robin pointer moves past the first client granted banks, so a
  // client that keeps bidding waits at most one grant of every other client.
  always @(*) begin
    banks_used   = {HB_CTX_BANKS{1'b0}};
    grant        = {Clients{1'b0}};
    first_found  = 1'b0;
    first_client = rr_ptr;
    for (step = 0; step < RingClients; step = step + 1) begin
      probe = rr_ptr + step[ClientW-1:0];
      index = {1'b0, probe};
      if (bank_bid_valid[index]) begin
        if (!bank_bid_ok[index]) begin
          grant[index] = 1'b1;
        end else if ((bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS] & banks_used) ==
                     {HB_CTX_BANKS{1'b0}}) begin
          grant[index] = 1'b1;
          banks_used   = banks_used | bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS];
          if (!first_found) begin
            first_found  = 1'b1;
            first_client = probe;
          end
        end
      end
    end
    if (bank_bid_valid[LowClient] && (!bank_bid_ok[LowClient] ||
        ((bank_bid_mask[LowClient*HB_CTX_BANKS+:HB_CTX_BANKS] & banks_used) ==
         {HB_CTX_BANKS{1'b0}}))) begin
      grant[LowClient] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= {ClientW{1'b0}};
    end else if (first_found) begin
      rr_ptr <= first_client + 1'b1;
    end
  end

  assign bank_grant = grant;

endmodule
