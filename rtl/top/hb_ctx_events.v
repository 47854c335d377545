// Window events for the load channel. It reads a window's rounds from the
// syndrome ring, three words a round, and keeps them by round with the carry
// folded into round 0. A load then shifts them out six checks per engine word,
// and a commit without an engine folds rounds 0 to 3 back into the carry.
module hb_ctx_events (
    input wire clk,
    input wire rst_n,

    // window and control from the load channel
    input  wire        ev_start,
    input  wire        ev_short,
    input  wire        ev_issue_en,
    input  wire [ 3:0] ev_stream,
    input  wire [ 7:0] ev_epoch,
    input  wire [ 1:0] ev_wseq_low,
    input  wire        ev_shift,
    input  wire        ev_fold,
    output wire [47:0] ev_bits,
    output wire        ev_complete,
    output wire        ev_drained,
    output wire        ev_tag_err,

    // syndrome ring
    output wire        syn_rd_valid,
    input  wire        syn_rd_ready,
    output wire [ 3:0] syn_rd_stream,
    output wire [ 7:0] syn_rd_epoch,
    output wire [ 3:0] syn_rd_slot,
    output wire [ 1:0] syn_rd_word,
    input  wire        syn_rsp_valid,
    input  wire [63:0] syn_rsp_data,
    input  wire        syn_rsp_tag_err,

    // carry of every stream
    input wire [ 15:0] cfg_enable_pulse,
    input wire [127:0] cfg_epoch,
    input wire         carry_wr_valid,
    input wire [  3:0] carry_wr_stream,
    input wire [  7:0] carry_wr_epoch,
    input wire [143:0] carry_wr_data
);
  `include "hb_defs.vh"

  localparam integer SynCountW = 5;
  localparam [SynCountW-1:0] SynTotalFull = 5'd24;
  localparam [SynCountW-1:0] SynTotalShort = 5'd12;
  localparam integer RoundW = 3;
  localparam [1:0] LastSynWord = 2'd2;
  localparam integer LastWordBits = HB_MAX_CHECKS - 2 * HB_WORD_W;

  // ring reads
  reg                                        syn_valid_q;
  reg     [                   SynCountW-1:0] syn_issued;
  reg     [                      RoundW-1:0] syn_round_q;
  reg     [                             1:0] syn_word_q;
  reg     [                   SynCountW-1:0] syn_received;
  reg     [                      RoundW-1:0] rsp_round;
  reg     [                             1:0] rsp_word;
  reg     [                   SynCountW-1:0] syn_total;
  wire                                       syn_fire;

  // events by round and the carry store
  reg     [     HB_ROUNDS*HB_MAX_CHECKS-1:0] evt_round;
  reg     [HB_NUM_STREAMS*HB_MAX_CHECKS-1:0] carry_store;
  reg     [               HB_MAX_CHECKS-1:0] ev_carry;
  wire    [               HB_MAX_CHECKS-1:0] ev_folded;

  integer                                    t;
  integer                                    k;

  // ring reads, round by round, three words each
  assign syn_fire = syn_valid_q && syn_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid_q  <= 1'b0;
      syn_issued   <= {SynCountW{1'b0}};
      syn_round_q  <= {RoundW{1'b0}};
      syn_word_q   <= 2'd0;
      syn_received <= {SynCountW{1'b0}};
      rsp_round    <= {RoundW{1'b0}};
      rsp_word     <= 2'd0;
      syn_total    <= SynTotalFull;
    end else if (ev_start) begin
      syn_valid_q  <= 1'b1;
      syn_issued   <= {SynCountW{1'b0}};
      syn_round_q  <= {RoundW{1'b0}};
      syn_word_q   <= 2'd0;
      syn_received <= {SynCountW{1'b0}};
      rsp_round    <= {RoundW{1'b0}};
      rsp_word     <= 2'd0;
      syn_total    <= ev_short ? SynTotalShort : SynTotalFull;
    end else begin
      // Reads stop being issued once the load channel sees a tag error, but a
      // request that is already offered stays valid until it is taken.
      if (syn_fire) begin
        syn_issued  <= syn_issued + 1'b1;
        syn_valid_q <= ((syn_issued + 1'b1) != syn_total) && ev_issue_en;
        if (syn_word_q == LastSynWord) begin
          syn_word_q  <= 2'd0;
          syn_round_q <= syn_round_q + 1'b1;
        end else begin
          syn_word_q <= syn_word_q + 1'b1;
        end
      end
      if (syn_rsp_valid) begin
        syn_received <= syn_received + 1'b1;
        if (rsp_word == LastSynWord) begin
          rsp_word  <= 2'd0;
          rsp_round <= rsp_round + 1'b1;
        end else begin
          rsp_word <= rsp_word + 1'b1;
        end
      end
    end
  end

  assign ev_complete = syn_received == syn_total;
  assign ev_drained = !syn_valid_q && (syn_received == syn_issued);
  assign ev_tag_err = syn_rsp_valid && syn_rsp_tag_err;

  // Carry store. Enable clears the carry, and a carry of an older epoch is
  // dropped. No reset is needed because every stream starts with an enable.
  // A commit without an engine replaces the carry with rounds 0 to 3 folded
  // in, and never meets a commit-unit write of the same stream.
  assign ev_folded = evt_round[0+:HB_MAX_CHECKS] ^ evt_round[HB_MAX_CHECKS+:HB_MAX_CHECKS] ^
      evt_round[2*HB_MAX_CHECKS+:HB_MAX_CHECKS] ^ evt_round[3*HB_MAX_CHECKS+:HB_MAX_CHECKS];

  always @(posedge clk) begin
    for (k = 0; k < HB_NUM_STREAMS; k = k + 1) begin
      if (cfg_enable_pulse[k]) begin
        carry_store[k*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= {HB_MAX_CHECKS{1'b0}};
      end else if (carry_wr_valid && (carry_wr_stream == k[HB_STREAM_W-1:0]) &&
                   (carry_wr_epoch == cfg_epoch[k*HB_EPOCH_W+:HB_EPOCH_W])) begin
        carry_store[k*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= carry_wr_data;
      end else if (ev_fold && (ev_stream == k[HB_STREAM_W-1:0]) &&
                   (ev_epoch == cfg_epoch[k*HB_EPOCH_W+:HB_EPOCH_W])) begin
        carry_store[k*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= ev_folded;
      end
    end
  end

  // The stream is latched at accept and the first ring word returns three
  // cycles later, so the carry select is registered.
  always @(posedge clk) begin
    ev_carry <= carry_store[ev_stream*HB_MAX_CHECKS+:HB_MAX_CHECKS];
  end

  // Each event word is written into its round, with the carry folded into
  // round 0. Once all words are in, every round shifts out six checks per
  // engine word.
  always @(posedge clk) begin
    for (t = 0; t < HB_ROUNDS; t = t + 1) begin
      if (syn_rsp_valid && (rsp_round == t[RoundW-1:0])) begin
        case (rsp_word)
          2'd0: begin
            evt_round[t*HB_MAX_CHECKS+:HB_WORD_W] <= syn_rsp_data ^
                ((t == 0) ? ev_carry[0+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          2'd1: begin
            evt_round[t*HB_MAX_CHECKS+HB_WORD_W+:HB_WORD_W] <= syn_rsp_data ^
                ((t == 0) ? ev_carry[HB_WORD_W+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          default: begin
            evt_round[t*HB_MAX_CHECKS+2*HB_WORD_W+:LastWordBits] <= syn_rsp_data[0+:LastWordBits] ^
                ((t == 0) ? ev_carry[2*HB_WORD_W+:LastWordBits] : {LastWordBits{1'b0}});
          end
        endcase
      end else if (ev_shift) begin
        evt_round[t*HB_MAX_CHECKS+:HB_MAX_CHECKS] <=
            evt_round[t*HB_MAX_CHECKS+:HB_MAX_CHECKS] >> HB_CHECK_LANES;
      end
    end
  end

  generate
    genvar lane;
    genvar round;
    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin : g_syn_lane
      for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_syn_round
        assign ev_bits[lane*HB_ROUNDS+round] = evt_round[round*HB_MAX_CHECKS+lane];
      end
    end
  endgenerate

  assign syn_rd_valid  = syn_valid_q;
  assign syn_rd_stream = ev_stream;
  assign syn_rd_epoch  = ev_epoch;
  assign syn_rd_slot   = {ev_wseq_low, 2'b00} + {{(HB_RING_W - RoundW) {1'b0}}, syn_round_q};
  assign syn_rd_word   = syn_word_q;

endmodule
