// Window events of one load sequencer. The ring is read word by word across
// the 8 rounds (word 0 of rounds 0 to 7 first), with the carry folded into
// round 0, and each engine syndrome word (six checks of all rounds) is offered
// as soon as every ring word it needs has arrived.
module hb_ctx_events (
    input wire clk,
    input wire rst_n,

    // window from the sequencer
    input wire       ev_start,
    input wire       ev_halt,
    input wire [1:0] ev_wseq_low,

    // ring reads
    output wire        ev_rd_valid,
    output wire [ 3:0] ev_rd_slot,
    output wire [ 1:0] ev_rd_word,
    input  wire        ev_rd_ready,
    input  wire        ev_rsp_valid,
    input  wire [63:0] ev_rsp_data,
    input  wire        ev_rsp_tag_err,

    // carry of the window's stream
    input wire [143:0] ev_carry,

    // engine syndrome words
    input  wire [ 4:0] ev_syn_index,
    output wire        ev_syn_ready,
    output wire [47:0] ev_syn_bits,

    // status
    output wire ev_drained,
    output wire ev_tag_err
);
  `include "hb_defs.vh"

  localparam integer CountW = 5;
  localparam integer RoundW = 3;
  localparam integer SynWords = HB_SYN_WORDS * HB_ROUNDS;
  localparam [CountW-1:0] ReadsTotal = SynWords[CountW-1:0];
  localparam integer LastWordBits = HB_MAX_CHECKS - 2 * HB_WORD_W;

  // last engine word whose checks lie in the first one or two ring words
  localparam integer ReadyOneIndex = (HB_WORD_W - HB_CHECK_LANES) / HB_CHECK_LANES;
  localparam integer ReadyTwoIndex = (2 * HB_WORD_W - HB_CHECK_LANES) / HB_CHECK_LANES;
  localparam [4:0] ReadyOne = ReadyOneIndex[4:0];
  localparam [4:0] ReadyTwo = ReadyTwoIndex[4:0];

  reg                                   syn_valid_q;
  reg     [                 CountW-1:0] syn_issued;
  reg     [                 CountW-1:0] syn_received;
  reg     [HB_ROUNDS*HB_MAX_CHECKS-1:0] evt_round;
  wire                                  syn_fire;
  wire    [                 RoundW-1:0] rsp_round;
  wire    [                        1:0] rsp_word;
  wire    [                        1:0] words_in;
  integer                               t;

  // reads in ring-word order: request k is word k / 8 of round k mod 8
  assign syn_fire = syn_valid_q && ev_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid_q  <= 1'b0;
      syn_issued   <= {CountW{1'b0}};
      syn_received <= {CountW{1'b0}};
    end else if (ev_start) begin
      syn_valid_q  <= 1'b1;
      syn_issued   <= {CountW{1'b0}};
      syn_received <= {CountW{1'b0}};
    end else begin
      // A request already offered stays valid until it is taken.
      if (syn_fire) begin
        syn_issued  <= syn_issued + 1'b1;
        syn_valid_q <= ((syn_issued + 1'b1) != ReadsTotal) && !ev_halt;
      end
      if (ev_rsp_valid) begin
        syn_received <= syn_received + 1'b1;
      end
    end
  end

  assign rsp_round = syn_received[RoundW-1:0];
  assign rsp_word  = syn_received[CountW-1:RoundW];
  assign words_in  = syn_received[CountW-1:RoundW];

  // Each ring word lands in its round, round 0 with the carry folded in. The
  // buffer is data only and every word is written before it is offered.
  always @(posedge clk) begin
    for (t = 0; t < HB_ROUNDS; t = t + 1) begin
      if (ev_rsp_valid && (rsp_round == t[RoundW-1:0])) begin
        case (rsp_word)
          2'd0: begin
            evt_round[t*HB_MAX_CHECKS+:HB_WORD_W] <= ev_rsp_data ^
                ((t == 0) ? ev_carry[0+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          2'd1: begin
            evt_round[t*HB_MAX_CHECKS+HB_WORD_W+:HB_WORD_W] <= ev_rsp_data ^
                ((t == 0) ? ev_carry[HB_WORD_W+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          default: begin
            evt_round[t*HB_MAX_CHECKS+2*HB_WORD_W+:LastWordBits] <=
                ev_rsp_data[0+:LastWordBits] ^
                ((t == 0) ? ev_carry[2*HB_WORD_W+:LastWordBits] : {LastWordBits{1'b0}});
          end
        endcase
      end
    end
  end

  // engine word a holds checks 6a to 6a + 5, bit 8k + t for check 6a + k
  generate
    genvar lane;
    genvar round;
    for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_syn_round
      wire [HB_MAX_CHECKS-1:0] round_bits = evt_round[round*HB_MAX_CHECKS+:HB_MAX_CHECKS];
      wire [HB_CHECK_LANES-1:0] round_lanes = round_bits[ev_syn_index*HB_CHECK_LANES+:HB_CHECK_LANES];
      for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin : g_syn_lane
        assign ev_syn_bits[lane*HB_ROUNDS+round] = round_lanes[lane];
      end
    end
  endgenerate

  assign ev_syn_ready = ((words_in != 2'd0) && (ev_syn_index <= ReadyOne)) ||
      ((words_in[1]) && (ev_syn_index <= ReadyTwo)) || (syn_received == ReadsTotal);

  assign ev_rd_valid = syn_valid_q;
  assign ev_rd_slot = {ev_wseq_low, 2'b00} + {{(HB_RING_W - RoundW) {1'b0}}, syn_issued[RoundW-1:0]};
  assign ev_rd_word = syn_issued[CountW-1:RoundW];
  assign ev_drained = !syn_valid_q && (syn_received == syn_issued);
  assign ev_tag_err = ev_rsp_valid && ev_rsp_tag_err;

endmodule
