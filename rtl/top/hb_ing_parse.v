// Syndrome packet parser. Every accepted beat is registered once and then
// classified as header, syndrome word or confidence word, with the raw
// syndrome bits and codes at or above m cleared. The stream's size and input
// mode are looked up at the header and fix the packet's length. The format
// checks (TDEST on every beat, TLAST position) are resolved on the last beat,
// where the whole raw syndrome is also presented for the stream state update.
module hb_ing_parse (
    input wire clk,
    input wire rst_n,

    // accepted input beat
    input wire        ing_beat_fire,
    input wire [63:0] ing_beat_data,
    input wire        ing_beat_last,
    input wire [ 3:0] ing_beat_dest,

    // class sizes and input modes
    input wire [31:0] cfg_class,
    input wire [31:0] ctab_active_m,
    input wire [15:0] cfg_soft,

    // classified beat
    output wire         ing_header_s1,
    output wire         ing_last_s1,
    output wire [  3:0] ing_stream_s1,
    output wire [ 15:0] ing_seq_s1,
    output wire         ing_write_s1,
    output wire [  1:0] ing_word_s1,
    output wire [ 63:0] ing_raw_s1,
    output wire [143:0] ing_raw_pkt_s1,
    output wire         ing_soft_s1,
    output wire         ing_code_s1,
    output wire [  3:0] ing_code_word_s1,
    output wire [ 63:0] ing_code_data_s1,
    output wire [  4:0] ing_fmt_code_s1,
    output wire [ 15:0] ing_fmt_detail_s1
);
  `include "hb_defs.vh"

  localparam integer BEATS_W = 8;
  localparam [BEATS_W-1:0] BEATS_MAX = {BEATS_W{1'b1}};
  localparam integer RAW_W = HB_MAX_CHECKS;
  localparam integer LAST_WORD_W = RAW_W - 2 * HB_WORD_W;

  // input register
  reg                   ing_in_valid_s1;
  reg [  HB_WORD_W-1:0] ing_in_data_s1;
  reg                   ing_in_last_s1;
  reg [HB_STREAM_W-1:0] ing_in_dest_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_valid_s1 <= 1'b0;
    end else begin
      ing_in_valid_s1 <= ing_beat_fire;
    end
  end

  always @(posedge clk) begin
    if (ing_beat_fire) begin
      ing_in_data_s1 <= ing_beat_data;
      ing_in_last_s1 <= ing_beat_last;
      ing_in_dest_s1 <= ing_beat_dest;
    end
  end

  // packet context
  reg                           ing_expect_header;
  reg         [HB_STREAM_W-1:0] ing_pkt_stream;
  reg         [ HB_CHECK_W-1:0] ing_pkt_m;
  reg                           ing_pkt_soft;
  reg         [    BEATS_W-1:0] ing_pkt_index;
  reg                           ing_pkt_dest_bad;
  reg         [HB_STREAM_W-1:0] ing_pkt_dest_first;
  reg         [      RAW_W-1:0] ing_pkt_raw;

  wire                          header = ing_in_valid_s1 && ing_expect_header;
  wire        [HB_STREAM_W-1:0] header_stream = ing_in_data_s1[HB_PKT_STREAM_LSB+:HB_STREAM_W];
  wire        [ HB_CLASS_W-1:0] header_class = cfg_class[header_stream*HB_CLASS_W+:HB_CLASS_W];
  wire        [ HB_CHECK_W-1:0] header_m = ctab_active_m[header_class*HB_CHECK_W+:HB_CHECK_W];
  wire                          header_soft = cfg_soft[header_stream];

  wire        [HB_STREAM_W-1:0] stream = header ? header_stream : ing_pkt_stream;
  wire        [ HB_CHECK_W-1:0] pkt_m = header ? header_m : ing_pkt_m;
  wire                          pkt_soft = header ? header_soft : ing_pkt_soft;
  wire        [    BEATS_W-1:0] index = header ? {BEATS_W{1'b0}} : ing_pkt_index;

  // data beats expected, confidence beats after the syndrome beats
  wire        [            2:0] hard_beats_full = {1'b0, pkt_m[7:6]} + {2'd0, (pkt_m[5:0] != 6'd0)};
  wire        [    BEATS_W-1:0] hard_beats = {5'd0, hard_beats_full};
  wire        [            4:0] code_beats_full = {1'b0, pkt_m[7:4]} + {4'd0, (pkt_m[3:0] != 4'd0)};
  wire        [    BEATS_W-1:0] code_beats = pkt_soft ? {3'd0, code_beats_full} : {BEATS_W{1'b0}};
  wire        [    BEATS_W-1:0] data_beats = hard_beats + code_beats;

  // data word and mask
  wire        [    BEATS_W-1:0] word_index = index - 1'b1;
  wire                          data_beat = ing_in_valid_s1 && !header;
  wire                          word_in_ring = (word_index < HB_SYN_WORDS[BEATS_W-1:0]);
  wire        [            1:0] word = word_index[1:0];
  wire signed [            9:0] word_bits = $signed({2'b00, pkt_m}) - $signed({2'b00, word, 6'd0});
  reg         [  HB_WORD_W-1:0] word_mask;

  always @(*) begin
    if (word_bits <= 10'sd0) begin
      word_mask = {HB_WORD_W{1'b0}};
    end else if (word_bits >= 10'sd64) begin
      word_mask = {HB_WORD_W{1'b1}};
    end else begin
      word_mask = ~({HB_WORD_W{1'b1}} << word_bits[5:0]);
    end
  end

  wire [HB_WORD_W-1:0] raw = ing_in_data_s1 & word_mask;
  wire                 store_word = data_beat && word_in_ring && (word_index < hard_beats);

  // raw syndrome so far
  reg  [    RAW_W-1:0] raw_pkt;

  always @(*) begin
    raw_pkt = header ? {RAW_W{1'b0}} : ing_pkt_raw;
    if (store_word) begin
      case (word)
        2'd0: raw_pkt[0+:HB_WORD_W] = raw;
        2'd1: raw_pkt[HB_WORD_W+:HB_WORD_W] = raw;
        default: raw_pkt[2*HB_WORD_W+:LAST_WORD_W] = raw[LAST_WORD_W-1:0];
      endcase
    end
  end

  // confidence word and mask
  wire code_beat = data_beat && (word_index >= hard_beats) && (word_index < data_beats);
  wire [3:0] code_word = word_index[3:0] - hard_beats[3:0];
  wire signed [9:0] code_count = $signed({2'b00, pkt_m}) - $signed({2'b00, code_word, 4'd0});
  reg [HB_WORD_W-1:0] code_mask;

  always @(*) begin
    if (code_count <= 10'sd0) begin
      code_mask = {HB_WORD_W{1'b0}};
    end else if (code_count >= 10'sd16) begin
      code_mask = {HB_WORD_W{1'b1}};
    end else begin
      code_mask = ~({HB_WORD_W{1'b1}} << {code_count[3:0], 2'b00});
    end
  end

  // format checks
  wire [    HB_STREAM_W-1:0] expected_dest = header ? header_stream : ing_pkt_stream;
  wire                       dest_bad_now = (ing_in_dest_s1 != expected_dest);
  wire                       dest_bad_before = !header && ing_pkt_dest_bad;
  wire                       dest_bad = dest_bad_before || dest_bad_now;
  wire [    HB_STREAM_W-1:0] dest_first = dest_bad_before ? ing_pkt_dest_first : ing_in_dest_s1;
  wire                       length_bad = (index != data_beats);
  wire [        BEATS_W-1:0] beats_seen = (index == BEATS_MAX) ? BEATS_MAX : index + 1'b1;

  reg  [  HB_ERR_CODE_W-1:0] fmt_code;
  reg  [HB_ERR_DETAIL_W-1:0] fmt_detail;

  always @(*) begin
    fmt_code   = {HB_ERR_CODE_W{1'b0}};
    fmt_detail = {HB_ERR_DETAIL_W{1'b0}};
    if (length_bad) begin
      fmt_code   = HB_ERR_BAD_LENGTH;
      fmt_detail = {{(HB_ERR_DETAIL_W - BEATS_W) {1'b0}}, beats_seen};
    end else if (dest_bad) begin
      fmt_code   = HB_ERR_BAD_TDEST;
      fmt_detail = {{(HB_ERR_DETAIL_W - HB_STREAM_W) {1'b0}}, dest_first};
    end
  end

  // context update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_expect_header  <= 1'b1;
      ing_pkt_stream     <= {HB_STREAM_W{1'b0}};
      ing_pkt_m          <= {HB_CHECK_W{1'b0}};
      ing_pkt_soft       <= 1'b0;
      ing_pkt_index      <= {BEATS_W{1'b0}};
      ing_pkt_dest_bad   <= 1'b0;
      ing_pkt_dest_first <= {HB_STREAM_W{1'b0}};
    end else if (ing_in_valid_s1) begin
      ing_expect_header <= ing_in_last_s1;
      if (header) begin
        ing_pkt_stream <= header_stream;
        ing_pkt_m      <= header_m;
        ing_pkt_soft   <= header_soft;
      end
      ing_pkt_index      <= beats_seen;
      ing_pkt_dest_bad   <= dest_bad;
      ing_pkt_dest_first <= dest_first;
    end
  end

  always @(posedge clk) begin
    if (ing_in_valid_s1) begin
      ing_pkt_raw <= raw_pkt;
    end
  end

  assign ing_header_s1 = header;
  assign ing_last_s1 = ing_in_valid_s1 && ing_in_last_s1;
  assign ing_stream_s1 = stream;
  assign ing_seq_s1 = ing_in_data_s1[HB_PKT_SEQ_LSB+:HB_SEQ_W];
  assign ing_write_s1 = store_word;
  assign ing_word_s1 = word;
  assign ing_raw_s1 = raw;
  assign ing_raw_pkt_s1 = raw_pkt;
  assign ing_soft_s1 = pkt_soft;
  assign ing_code_s1 = code_beat;
  assign ing_code_word_s1 = code_word;
  assign ing_code_data_s1 = ing_in_data_s1 & code_mask;
  assign ing_fmt_code_s1 = fmt_code;
  assign ing_fmt_detail_s1 = fmt_detail;

endmodule
