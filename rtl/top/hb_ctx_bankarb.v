// Context bank arbiter. Every cycle each client bids for the set of banks of
// its next access, and the bids are granted greedily in a fixed order: the
// engine-less commit first, then the saves in round-robin order, then the
// restores in round-robin order, so any number of accesses on disjoint banks
// go in one cycle. A bid that failed its owner check is granted at once
// without banks, so its client sees the error in order.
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

  reg     [ HB_ENGINE_W-1:0] save_ptr;
  reg     [ HB_ENGINE_W-1:0] restore_ptr;
  reg     [HB_CTX_BANKS-1:0] banks_used;
  reg     [     Clients-1:0] grant;
  reg                        save_lead_found;
  reg                        save_lead_granted;
  reg     [ HB_ENGINE_W-1:0] save_lead;
  reg                        restore_lead_found;
  reg                        restore_lead_granted;
  reg     [ HB_ENGINE_W-1:0] restore_lead;
  reg     [ HB_ENGINE_W-1:0] probe;
  reg     [     ClientW-1:0] index;
  integer                    step;

  // The lead of a group is its first bidder from the pointer. The pointer
  // moves past the lead only when the lead is granted. When a client ahead
  // of the group takes the lead's banks, the pointer holds, so each such
  // cycle costs a waiting client one cycle and no more.
  always @(*) begin
    banks_used           = {HB_CTX_BANKS{1'b0}};
    grant                = {Clients{1'b0}};
    save_lead_found      = 1'b0;
    save_lead_granted    = 1'b0;
    save_lead            = save_ptr;
    restore_lead_found   = 1'b0;
    restore_lead_granted = 1'b0;
    restore_lead         = restore_ptr;

    // engine-less commit
    if (bank_bid_valid[CommitClient]) begin
      grant[CommitClient] = 1'b1;
      if (bank_bid_ok[CommitClient]) begin
        banks_used = bank_bid_mask[CommitClient*HB_CTX_BANKS+:HB_CTX_BANKS];
      end
    end

    // saves
    for (step = 0; step < Engines; step = step + 1) begin
      probe = save_ptr + step[HB_ENGINE_W-1:0];
      index = {{PadW{1'b0}}, probe};
      if (bank_bid_valid[index]) begin
        if (!bank_bid_ok[index]) begin
          grant[index] = 1'b1;
        end else if ((bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS] & banks_used) ==
                     {HB_CTX_BANKS{1'b0}}) begin
          grant[index] = 1'b1;
          banks_used   = banks_used | bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS];
        end
        if (!save_lead_found) begin
          save_lead_found   = 1'b1;
          save_lead_granted = grant[index];
          save_lead         = probe;
        end
      end
    end

    // restores
    for (step = 0; step < Engines; step = step + 1) begin
      probe = restore_ptr + step[HB_ENGINE_W-1:0];
      index = RestoreBase + {{PadW{1'b0}}, probe};
      if (bank_bid_valid[index]) begin
        if (!bank_bid_ok[index]) begin
          grant[index] = 1'b1;
        end else if ((bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS] & banks_used) ==
                     {HB_CTX_BANKS{1'b0}}) begin
          grant[index] = 1'b1;
          banks_used   = banks_used | bank_bid_mask[index*HB_CTX_BANKS+:HB_CTX_BANKS];
        end
        if (!restore_lead_found) begin
          restore_lead_found   = 1'b1;
          restore_lead_granted = grant[index];
          restore_lead         = probe;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_ptr    <= {HB_ENGINE_W{1'b0}};
      restore_ptr <= {HB_ENGINE_W{1'b0}};
    end else begin
      if (save_lead_granted) begin
        save_ptr <= save_lead + 1'b1;
      end
      if (restore_lead_granted) begin
        restore_ptr <= restore_lead + 1'b1;
      end
    end
  end

  assign bank_grant = grant;

endmodule
