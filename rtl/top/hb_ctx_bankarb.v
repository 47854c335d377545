// Context bank arbiter. Every cycle each client bids for the set of banks of
// its next access, and the bids are granted greedily: the engine-less commit
// first, then one round robin over the engines, in which each engine bids with
// its save or its restore. Accesses on disjoint banks go in one cycle. A bid
// that failed its owner check is granted at once without banks, so its client
// sees the error in order.
module hb_ctx_bankarb (
    input wire clk,
    input wire rst_n,

    input  wire [  8:0] bank_bid_valid,
    input  wire [107:0] bank_bid_mask,
    input  wire [  8:0] bank_bid_ok,
    output wire [  8:0] bank_grant
);
  `include "hb_defs.vh"

  localparam integer Engines = HB_NUM_ENGINES;
  localparam integer Clients = 2 * HB_NUM_ENGINES + 1;
  localparam integer CommitClient = 2 * HB_NUM_ENGINES;
  localparam integer ClientW = 4;
  localparam integer PadW = ClientW - HB_ENGINE_W;
  localparam [ClientW-1:0] RestoreBase = HB_NUM_ENGINES[ClientW-1:0];

  reg     [ HB_ENGINE_W-1:0] engine_ptr;
  reg     [HB_CTX_BANKS-1:0] banks_used;
  reg     [     Clients-1:0] grant;
  reg                        lead_found;
  reg                        lead_granted;
  reg     [ HB_ENGINE_W-1:0] lead;
  reg     [ HB_ENGINE_W-1:0] probe;
  reg     [     ClientW-1:0] index;
  integer                    step;

  // The lead is the first bidding engine from the pointer. The pointer moves
  // past the lead only when the lead is granted. When the commit takes the
  // lead's banks, the pointer holds, so each such cycle costs a waiting client
  // one cycle and no more. A save bids only while its engine is stopped and a
  // restore only while it is idle, so an engine never bids with both.
  always @(*) begin
    banks_used   = {HB_CTX_BANKS{1'b0}};
    grant        = {Clients{1'b0}};
    lead_found   = 1'b0;
    lead_granted = 1'b0;
    lead         = engine_ptr;

    // engine-less commit
    if (bank_bid_valid[CommitClient]) begin
      grant[CommitClient] = 1'b1;
      if (bank_bid_ok[CommitClient]) begin
        banks_used = bank_bid_mask[CommitClient*HB_CTX_BANKS+:HB_CTX_BANKS];
      end
    end

    // saves and restores
    for (step = 0; step < Engines; step = step + 1) begin
      probe = engine_ptr + step[HB_ENGINE_W-1:0];
      index = bank_bid_valid[{{PadW{1'b0}}, probe}] ? {{PadW{1'b0}}, probe} :
          RestoreBase + {{PadW{1'b0}}, probe};
      if (bank_bid_valid[index]) begin
        if (!bank_bid_ok[index]) begin
          grant[index] = 1'b1;
        end else if ((bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS] & banks_used) ==
                     {HB_CTX_BANKS{1'b0}}) begin
          grant[index] = 1'b1;
          banks_used   = banks_used | bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS];
        end
        if (!lead_found) begin
          lead_found   = 1'b1;
          lead_granted = grant[index];
          lead         = probe;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_ptr <= {HB_ENGINE_W{1'b0}};
    end else if (lead_granted) begin
      engine_ptr <= lead + 1'b1;
    end
  end

  assign bank_grant = grant;

endmodule
