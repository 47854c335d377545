// Syndrome ingest. Packets are parsed at one beat per cycle, and each syndrome
// word is XORed with the stream's previous raw word and written into the
// stream's ring slot, while a missing round only sets a per-slot zero flag.
// A packet's fate is decided on its last beat from the state looked up at its
// header. The syndrome SRAM port is shared with the loads of hb_ctx. The
// codes of a soft packet go to the code ring in hb_ing_code, on the same
// slots and flags.
module hb_ing (
    input wire clk,
    input wire rst_n,

    // syndrome input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire [ 3:0] s_axis_tdest,

    // stream configuration
    input wire         ing_ready_en,
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [ 31:0] ctab_active_m,
    input wire [ 15:0] cfg_soft,

    // stream halt
    input  wire [15:0] halt_set,
    output wire [15:0] ing_halted,

    // window ready
    output wire        win_valid,
    output wire [ 3:0] win_stream,
    output wire [15:0] win_wseq,
    output wire [ 7:0] win_erase,
    output wire [ 2:0] win_lag,

    // ring release after commit
    input wire       release_valid,
    input wire [3:0] release_stream,
    input wire [7:0] release_epoch,

    // syndrome reads for engine loads
    input  wire        syn_rd_valid,
    output wire        syn_rd_ready,
    input  wire [ 3:0] syn_rd_stream,
    input  wire [ 7:0] syn_rd_epoch,
    input  wire [ 3:0] syn_rd_slot,
    input  wire [ 1:0] syn_rd_word,
    output wire        syn_rsp_valid,
    output wire [63:0] syn_rsp_data,
    output wire        syn_rsp_tag_err,

    // syndrome SRAM
    output wire        synram_en,
    output wire        synram_we,
    output wire [ 9:0] synram_addr,
    output wire [63:0] synram_wdata,
    input  wire [63:0] synram_rdata,

    // code reads for engine loads
    input  wire         code_rd_valid,
    output wire         code_rd_ready,
    input  wire [  3:0] code_rd_stream,
    input  wire [  7:0] code_rd_epoch,
    input  wire [  3:0] code_rd_slot,
    output wire         code_rsp_valid,
    output wire [575:0] code_rsp_data,
    output wire         code_rsp_tag_err,

    // code ring banks
    output wire         coderam_en,
    output wire         coderam_we,
    output wire [  7:0] coderam_addr,
    output wire [575:0] coderam_wdata,
    input  wire [575:0] coderam_rdata,

    // events and errors
    output wire        ing_drop,
    output wire        ing_sync_lost,
    output wire        ing_err_valid,
    output wire [ 4:0] ing_err_code,
    output wire [ 3:0] ing_err_stream,
    output wire [15:0] ing_err_detail
);
  `include "hb_defs.vh"
  `include "hb_ing_owner.vh"

  localparam integer RAW_W = HB_MAX_CHECKS;
  localparam integer ROUND_W = HB_WSEQ_W + 2;
  localparam integer COUNT_W = HB_RING_W + 1;
  localparam integer GAP_W = 3;
  localparam [GAP_W-1:0] GAP_MAX = 3'd4;

  // A window is announced at the earliest two cycles after its ready time
  // (round register, then the announcement register), and the age counts on
  // from there.
  localparam [HB_WIN_LAG_W-1:0] LAG_BASE = 3'd2;
  localparam [HB_WIN_LAG_W-1:0] AGE_MAX = 3'd5;

  // SRAM arbitration
  // Ring reads may take three port cycles in a row while a beat waits, then
  // the beat goes. Four loads started together still finish within the load
  // allowance under a saturated input.
  localparam integer ReadRunW = 2;
  localparam [ReadRunW-1:0] ReadRunMax = 2'd3;

  reg [ReadRunW-1:0] ing_read_run;

  wire ing_input_req = s_axis_tvalid && ing_ready_en;
  wire ing_beat_fire = s_axis_tvalid && s_axis_tready;
  wire ing_rd_fire = syn_rd_valid && syn_rd_ready;
  wire ing_read_turn = ing_read_run != ReadRunMax;

  assign s_axis_tready = ing_ready_en && !(syn_rd_valid && ing_read_turn);
  assign syn_rd_ready  = ing_read_turn || !ing_input_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_read_run <= {ReadRunW{1'b0}};
    end else if (ing_beat_fire || !ing_input_req) begin
      ing_read_run <= {ReadRunW{1'b0}};
    end else if (ing_rd_fire) begin
      ing_read_run <= ing_read_run + 1'b1;
    end
  end

  // parser
  wire                       ing_header_s1;
  wire                       ing_last_s1;
  wire [    HB_STREAM_W-1:0] ing_stream_s1;
  wire [       HB_SEQ_W-1:0] ing_seq_s1;
  wire                       ing_write_s1;
  wire [                1:0] ing_word_s1;
  wire [      HB_WORD_W-1:0] ing_raw_s1;
  wire [          RAW_W-1:0] ing_raw_pkt_s1;
  wire [  HB_ERR_CODE_W-1:0] ing_fmt_code_s1;
  wire [HB_ERR_DETAIL_W-1:0] ing_fmt_detail_s1;
  wire                       ing_soft_s1;
  wire                       ing_code_s1;
  wire [                3:0] ing_code_word_s1;
  wire [      HB_WORD_W-1:0] ing_code_data_s1;

  hb_ing_parse u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_beat_fire    (ing_beat_fire),
      .ing_beat_data    (s_axis_tdata),
      .ing_beat_last    (s_axis_tlast),
      .ing_beat_dest    (s_axis_tdest),
      .cfg_class        (cfg_class),
      .ctab_active_m    (ctab_active_m),
      .cfg_soft         (cfg_soft),
      .ing_header_s1    (ing_header_s1),
      .ing_last_s1      (ing_last_s1),
      .ing_stream_s1    (ing_stream_s1),
      .ing_seq_s1       (ing_seq_s1),
      .ing_write_s1     (ing_write_s1),
      .ing_word_s1      (ing_word_s1),
      .ing_raw_s1       (ing_raw_s1),
      .ing_raw_pkt_s1   (ing_raw_pkt_s1),
      .ing_soft_s1      (ing_soft_s1),
      .ing_code_s1      (ing_code_s1),
      .ing_code_word_s1 (ing_code_word_s1),
      .ing_code_data_s1 (ing_code_data_s1),
      .ing_fmt_code_s1  (ing_fmt_code_s1),
      .ing_fmt_detail_s1(ing_fmt_detail_s1)
  );

  // per-stream state, flattened by stream
  wire [HB_NUM_STREAMS-1:0] st_started;
  wire [HB_NUM_STREAMS-1:0] st_halted;
  wire [HB_NUM_STREAMS*HB_SEQ_W-1:0] st_expected;
  wire [HB_NUM_STREAMS*ROUND_W-1:0] st_round;
  wire [HB_NUM_STREAMS*COUNT_W-1:0] st_count;
  wire [HB_NUM_STREAMS*HB_RING_ROUNDS-1:0] st_stored;
  wire [HB_NUM_STREAMS*HB_RING_ROUNDS-1:0] st_missing;
  wire [HB_NUM_STREAMS*RAW_W-1:0] st_prev;
  wire [HB_NUM_STREAMS*HB_WSEQ_W-1:0] st_announced;
  wire [HB_NUM_STREAMS*HB_WIN_LAG_W-1:0] st_age;
  wire [HB_NUM_STREAMS-1:0] announce_wait;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_NUM_STREAMS-1:0] announce_two;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HB_NUM_STREAMS-1:0] announce_pick;

  // header lookup
  wire [HB_STREAM_W-1:0] hs = ing_stream_s1;
  wire stream_off = !cfg_enabled[hs] || cfg_enable_pulse[hs];
  wire [HB_EPOCH_W-1:0] hdr_epoch = cfg_epoch[hs*HB_EPOCH_W+:HB_EPOCH_W];
  wire hdr_started = st_started[hs];
  wire [HB_SEQ_W-1:0] hdr_expected = st_expected[hs*HB_SEQ_W+:HB_SEQ_W];
  wire [ROUND_W-1:0] hdr_round = st_round[hs*ROUND_W+:ROUND_W];
  wire [COUNT_W-1:0] hdr_count = st_count[hs*COUNT_W+:COUNT_W];
  wire [RAW_W-1:0] hdr_prev = st_prev[hs*RAW_W+:RAW_W];

  wire [HB_SEQ_W-1:0] hdr_gap = hdr_started ? ing_seq_s1 - hdr_expected : {HB_SEQ_W{1'b0}};
  wire hdr_gap_ok = (hdr_gap <= {{(HB_SEQ_W - GAP_W) {1'b0}}, GAP_MAX});
  wire [GAP_W-1:0] hdr_gap_small = hdr_gap[GAP_W-1:0];
  wire hdr_room = ({1'b0, hdr_count} + {3'd0, hdr_gap_small}) < 6'd16;
  wire [HB_RING_W-1:0] hdr_slot = hdr_round[HB_RING_W-1:0] + {1'b0, hdr_gap_small};

  // packet context
  reg ing_pkt_disabled;
  reg [HB_SEQ_W-1:0] ing_pkt_gap;
  reg ing_pkt_gap_ok;
  reg ing_pkt_room;
  reg [ROUND_W-1:0] ing_pkt_round;
  reg [HB_RING_W-1:0] ing_pkt_slot;
  reg [HB_SEQ_W-1:0] ing_pkt_seq;
  reg [HB_EPOCH_W-1:0] ing_pkt_epoch;
  reg [RAW_W-1:0] ing_pkt_prev;
  reg ing_pkt_write_ok;

  wire hdr_write_ok = !stream_off && !(st_halted[hs] || halt_set[hs]) && hdr_gap_ok && hdr_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pkt_disabled <= 1'b1;
      ing_pkt_gap      <= {HB_SEQ_W{1'b0}};
      ing_pkt_gap_ok   <= 1'b0;
      ing_pkt_room     <= 1'b0;
      ing_pkt_round    <= {ROUND_W{1'b0}};
      ing_pkt_slot     <= {HB_RING_W{1'b0}};
      ing_pkt_seq      <= {HB_SEQ_W{1'b0}};
      ing_pkt_epoch    <= {HB_EPOCH_W{1'b0}};
      ing_pkt_write_ok <= 1'b0;
    end else if (ing_header_s1) begin
      ing_pkt_disabled <= stream_off;
      ing_pkt_gap      <= hdr_gap;
      ing_pkt_gap_ok   <= hdr_gap_ok;
      ing_pkt_room     <= hdr_room;
      ing_pkt_round    <= hdr_round;
      ing_pkt_slot     <= hdr_slot;
      ing_pkt_seq      <= ing_seq_s1;
      ing_pkt_epoch    <= hdr_epoch;
      ing_pkt_write_ok <= hdr_write_ok;
    end else if (stream_off) begin
      // Watched in every cycle, not only on beats, because a packet can be
      // stalled between beats while its stream is disabled and enabled again.
      ing_pkt_disabled <= 1'b1;
      ing_pkt_write_ok <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ing_header_s1) begin
      ing_pkt_prev <= hdr_prev;
    end
  end

  // last-beat context
  wire                 pkt_disabled = ing_header_s1 ? stream_off : ing_pkt_disabled;
  wire [ HB_SEQ_W-1:0] pkt_gap = ing_header_s1 ? hdr_gap : ing_pkt_gap;
  wire                 pkt_gap_ok = ing_header_s1 ? hdr_gap_ok : ing_pkt_gap_ok;
  wire                 pkt_room = ing_header_s1 ? hdr_room : ing_pkt_room;
  wire [  ROUND_W-1:0] pkt_round = ing_header_s1 ? hdr_round : ing_pkt_round;
  wire [HB_RING_W-1:0] pkt_slot = ing_header_s1 ? hdr_slot : ing_pkt_slot;
  wire [ HB_SEQ_W-1:0] pkt_seq = ing_header_s1 ? ing_seq_s1 : ing_pkt_seq;
  wire [    GAP_W-1:0] pkt_gap_small = pkt_gap[GAP_W-1:0];

  // event word into the ring
  reg  [HB_WORD_W-1:0] prev_word;

  always @(*) begin
    case (ing_word_s1)
      2'd0: prev_word = ing_pkt_prev[0+:HB_WORD_W];
      2'd1: prev_word = ing_pkt_prev[HB_WORD_W+:HB_WORD_W];
      default: prev_word = {{(3 * HB_WORD_W - RAW_W) {1'b0}}, ing_pkt_prev[RAW_W-1:2*HB_WORD_W]};
    endcase
  end

  // Words are written before the packet is decided. They only ever go to free
  // slots, and a dropped packet leaves its slot unmarked, so no read sees them.
  wire                       ing_wr_s1 = ing_write_s1 && ing_pkt_write_ok;
  wire [  HB_SYN_ADDR_W-1:0] ing_wr_addr_s1 = {ing_stream_s1, ing_pkt_slot, ing_word_s1};
  wire [      HB_WORD_W-1:0] ing_wr_data_s1 = ing_raw_s1 ^ prev_word;

  // Decision on the last beat, checks in order of precedence. The ring room
  // is looked at after the sequence check because the room needed depends on
  // the gap.
  wire                       halted_now = st_halted[hs] || halt_set[hs];
  wire                       epoch_moved = !ing_header_s1 && (ing_pkt_epoch != hdr_epoch);
  wire                       dropped_disabled = pkt_disabled || stream_off || epoch_moved;
  reg  [  HB_ERR_CODE_W-1:0] dec_code;
  reg  [HB_ERR_DETAIL_W-1:0] dec_detail;
  reg                        dec_accept;
  reg                        dec_lost;

  always @(*) begin
    dec_code   = {HB_ERR_CODE_W{1'b0}};
    dec_detail = {HB_ERR_DETAIL_W{1'b0}};
    dec_accept = 1'b0;
    dec_lost   = 1'b0;
    if (ing_fmt_code_s1 != {HB_ERR_CODE_W{1'b0}}) begin
      dec_code   = ing_fmt_code_s1;
      dec_detail = ing_fmt_detail_s1;
    end else if (dropped_disabled) begin
      dec_code = HB_ERR_DISABLED;
    end else if (halted_now) begin
      dec_code = HB_ERR_HALTED;
    end else if (!pkt_gap_ok) begin
      dec_code   = HB_ERR_SYNC_LOST;
      dec_detail = pkt_gap;
      dec_lost   = 1'b1;
    end else if (!pkt_room) begin
      dec_code = HB_ERR_RING_FULL;
    end else begin
      dec_accept = 1'b1;
      if (pkt_gap_small != {GAP_W{1'b0}}) begin
        dec_code   = HB_ERR_GAP;
        dec_detail = pkt_gap;
      end
    end
  end

  wire accept = ing_last_s1 && dec_accept;
  wire lost = ing_last_s1 && dec_lost;

  // ring slots, missing rounds first
  wire [HB_RING_ROUNDS-1:0] fill_run = ~({HB_RING_ROUNDS{1'b1}} << ({1'b0, pkt_gap_small} + 4'd1));
  wire [HB_RING_ROUNDS-1:0] miss_run = ~({HB_RING_ROUNDS{1'b1}} << pkt_gap_small);
  wire [HB_RING_W:0] rotate_back = 5'd16 - {1'b0, pkt_round[HB_RING_W-1:0]};
  wire [HB_RING_W-1:0] rotate = pkt_round[HB_RING_W-1:0];
  wire [HB_RING_ROUNDS-1:0] fill_mask = (fill_run << rotate) | (fill_run >> rotate_back);
  wire [HB_RING_ROUNDS-1:0] miss_mask = (miss_run << rotate) | (miss_run >> rotate_back);
  wire [ROUND_W-1:0] next_round = pkt_round + {{(ROUND_W - GAP_W) {1'b0}}, pkt_gap_small} + 1'b1;

  // stream state
  genvar s;
  generate
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin : g_stream
      reg started;
      reg halted;
      reg [HB_WSEQ_W-1:0] announced;
      reg [HB_WIN_LAG_W-1:0] age;
      reg [HB_SEQ_W-1:0] expected;
      reg [ROUND_W-1:0] round;
      reg [COUNT_W-1:0] count;
      reg [HB_RING_W-1:0] tail;
      reg [HB_RING_ROUNDS-1:0] stored;
      reg [HB_RING_ROUNDS-1:0] missing;
      reg [RAW_W-1:0] prev;

      wire enable = cfg_enable_pulse[s];
      wire take = accept && (hs == s);
      wire                      release_hit = release_valid && (release_stream == s) &&
          (release_epoch == cfg_epoch[s*HB_EPOCH_W+:HB_EPOCH_W]) && (count >= 5'd4);
      wire [HB_RING_ROUNDS-1:0] release_mask = {{(HB_RING_ROUNDS - 4) {1'b0}}, 4'hF} << tail;
      wire [COUNT_W-1:0] count_add = take ? {2'd0, pkt_gap_small} + 5'd1 : 5'd0;
      wire [COUNT_W-1:0] count_sub = release_hit ? 5'd4 : 5'd0;
      wire [HB_RING_ROUNDS-1:0] clear_mask = release_hit ? release_mask : {HB_RING_ROUNDS{1'b0}};
      wire [HB_RING_ROUNDS-1:0] set_mask = take ? fill_mask : {HB_RING_ROUNDS{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started   <= 1'b0;
          halted    <= 1'b0;
          announced <= {HB_WSEQ_W{1'b0}};
          age       <= {HB_WIN_LAG_W{1'b0}};
          expected  <= {HB_SEQ_W{1'b0}};
          round     <= {ROUND_W{1'b0}};
          count     <= {COUNT_W{1'b0}};
          tail      <= {HB_RING_W{1'b0}};
          stored    <= {HB_RING_ROUNDS{1'b0}};
          missing   <= {HB_RING_ROUNDS{1'b0}};
        end else if (enable) begin
          started   <= 1'b0;
          halted    <= 1'b0;
          announced <= {HB_WSEQ_W{1'b0}};
          age       <= {HB_WIN_LAG_W{1'b0}};
          expected  <= {HB_SEQ_W{1'b0}};
          round     <= {ROUND_W{1'b0}};
          count     <= {COUNT_W{1'b0}};
          tail      <= {HB_RING_W{1'b0}};
          stored    <= {HB_RING_ROUNDS{1'b0}};
          missing   <= {HB_RING_ROUNDS{1'b0}};
        end else begin
          if (halt_set[s] || (lost && (hs == s))) begin
            halted <= 1'b1;
          end
          if (take) begin
            started  <= 1'b1;
            expected <= pkt_seq + 1'b1;
            round    <= next_round;
            age      <= {HB_WIN_LAG_W{1'b0}};
          end else if (age != AGE_MAX) begin
            age <= age + 1'b1;
          end
          if (announce_pick[s]) begin
            announced <= announced + 1'b1;
          end
          if (release_hit) begin
            tail <= tail + 4'd4;
          end
          count   <= count + count_add - count_sub;
          stored  <= (stored & ~clear_mask) | set_mask;
          missing <= (missing & ~clear_mask & ~set_mask) | (take ? miss_mask : 16'd0);
        end
      end

      // previous raw syndrome
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prev <= {RAW_W{1'b0}};
        end else if (enable) begin
          prev <= {RAW_W{1'b0}};
        end else if (take) begin
          prev <= ing_raw_pkt_s1;
        end
      end

      assign st_started[s] = started;
      assign st_halted[s] = halted;
      assign st_announced[s*HB_WSEQ_W+:HB_WSEQ_W] = announced;
      assign st_age[s*HB_WIN_LAG_W+:HB_WIN_LAG_W] = age;

      // window w is complete once round 4w + 7 is stored, so it waits while
      // the round counter is two or more quads ahead of it
      wire [HB_WSEQ_W-1:0] quads_ahead = round[ROUND_W-1:2] - announced;
      assign announce_wait[s] = cfg_enabled[s] && !enable && (quads_ahead >= 16'd2);
      assign announce_two[s] = quads_ahead >= 16'd3;
      assign st_expected[s*HB_SEQ_W+:HB_SEQ_W] = expected;
      assign st_round[s*ROUND_W+:ROUND_W] = round;
      assign st_count[s*COUNT_W+:COUNT_W] = count;
      assign st_stored[s*HB_RING_ROUNDS+:HB_RING_ROUNDS] = stored;
      assign st_missing[s*HB_RING_ROUNDS+:HB_RING_ROUNDS] = missing;
      assign st_prev[s*RAW_W+:RAW_W] = prev;
    end
  endgenerate

  assign ing_halted = st_halted;

  // decision outputs
  reg                       ing_err_valid_q;
  reg [  HB_ERR_CODE_W-1:0] ing_err_code_q;
  reg [    HB_STREAM_W-1:0] ing_err_stream_q;
  reg [HB_ERR_DETAIL_W-1:0] ing_err_detail_q;
  reg                       ing_drop_q;
  reg                       ing_sync_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_err_valid_q  <= 1'b0;
      ing_err_code_q   <= {HB_ERR_CODE_W{1'b0}};
      ing_err_stream_q <= {HB_STREAM_W{1'b0}};
      ing_err_detail_q <= {HB_ERR_DETAIL_W{1'b0}};
      ing_drop_q       <= 1'b0;
      ing_sync_lost_q  <= 1'b0;
    end else begin
      ing_err_valid_q  <= ing_last_s1 && (dec_code != {HB_ERR_CODE_W{1'b0}});
      ing_err_code_q   <= dec_code;
      ing_err_stream_q <= hs;
      ing_err_detail_q <= dec_detail;
      ing_drop_q       <= ing_last_s1 && !dec_accept;
      ing_sync_lost_q  <= lost;
    end
  end

  assign ing_err_valid = ing_err_valid_q;
  assign ing_err_code = ing_err_code_q;
  assign ing_err_stream = ing_err_stream_q;
  assign ing_err_detail = ing_err_detail_q;
  assign ing_drop = ing_drop_q;
  assign ing_sync_lost = ing_sync_lost_q;

  // window announcement
  reg                       announce_any;
  reg     [HB_STREAM_W-1:0] announce_stream;
  integer                   w;

  always @(*) begin
    announce_any    = 1'b0;
    announce_stream = {HB_STREAM_W{1'b0}};
    for (w = HB_NUM_STREAMS - 1; w >= 0; w = w - 1) begin
      if (announce_wait[w]) begin
        announce_any    = 1'b1;
        announce_stream = w[HB_STREAM_W-1:0];
      end
    end
  end

  assign announce_pick = announce_any ? ({{(HB_NUM_STREAMS - 1) {1'b0}}, 1'b1} << announce_stream) :
      {HB_NUM_STREAMS{1'b0}};

  // erasure flags
  wire [HB_WSEQ_W-1:0] announce_wseq = st_announced[announce_stream*HB_WSEQ_W+:HB_WSEQ_W];
  wire [HB_RING_ROUNDS-1:0] announce_missing =
      st_missing[announce_stream*HB_RING_ROUNDS+:HB_RING_ROUNDS];
  wire [1:0] group_first = announce_wseq[1:0];
  wire [1:0] group_second = group_first + 2'd1;
  wire [HB_ROUNDS-1:0] announce_erase = {
    announce_missing[group_second*4+:4], announce_missing[group_first*4+:4]
  };

  // Every window of a stream waiting here was made ready by the stream's last
  // accepted packet, so the stream's age since that packet gives the lag.
  wire [HB_WIN_LAG_W-1:0] announce_age = st_age[announce_stream*HB_WIN_LAG_W+:HB_WIN_LAG_W];

  reg ing_win_valid_q;
  reg [HB_STREAM_W-1:0] ing_win_stream_q;
  reg [HB_WSEQ_W-1:0] ing_win_wseq_q;
  reg [HB_ROUNDS-1:0] ing_win_erase_q;
  reg [HB_WIN_LAG_W-1:0] ing_win_lag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_win_valid_q  <= 1'b0;
      ing_win_stream_q <= {HB_STREAM_W{1'b0}};
      ing_win_wseq_q   <= {HB_WSEQ_W{1'b0}};
      ing_win_erase_q  <= {HB_ROUNDS{1'b0}};
      ing_win_lag_q    <= {HB_WIN_LAG_W{1'b0}};
    end else begin
      ing_win_valid_q <= announce_any;
      if (announce_any) begin
        ing_win_stream_q <= announce_stream;
        ing_win_wseq_q   <= announce_wseq;
        ing_win_erase_q  <= announce_erase;
        ing_win_lag_q    <= announce_age + LAG_BASE;
      end
    end
  end

  assign win_valid  = ing_win_valid_q;
  assign win_stream = ing_win_stream_q;
  assign win_wseq   = ing_win_wseq_q;
  assign win_erase  = ing_win_erase_q;
  assign win_lag    = ing_win_lag_q;

  // ring reads
  wire [HB_CLASS_W-1:0] rd_class = cfg_class[syn_rd_stream*HB_CLASS_W+:HB_CLASS_W];
  wire [HB_CHECK_W-1:0] rd_m = ctab_active_m[rd_class*HB_CHECK_W+:HB_CHECK_W];
  wire rd_tag_ok = hb_ing_tag_ok(st_stored, cfg_epoch, syn_rd_stream, syn_rd_slot, syn_rd_epoch);
  wire rd_word_used = ({syn_rd_word, 6'd0} < rd_m);
  wire rd_keep = rd_tag_ok && !st_missing[{syn_rd_stream, syn_rd_slot}] && rd_word_used;

  reg ing_rd_valid_s1;
  reg [HB_SYN_ADDR_W-1:0] ing_rd_addr_s1;
  reg ing_rd_keep_s1;
  reg ing_rd_tag_err_s1;
  reg ing_rd_valid_s2;
  reg ing_rd_keep_s2;
  reg ing_rd_tag_err_s2;
  reg ing_rsp_valid_s3;
  reg ing_rsp_keep_s3;
  reg ing_rsp_tag_err_s3;
  reg [HB_WORD_W-1:0] ing_rsp_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rd_valid_s1    <= 1'b0;
      ing_rd_addr_s1     <= {HB_SYN_ADDR_W{1'b0}};
      ing_rd_keep_s1     <= 1'b0;
      ing_rd_tag_err_s1  <= 1'b0;
      ing_rd_valid_s2    <= 1'b0;
      ing_rd_keep_s2     <= 1'b0;
      ing_rd_tag_err_s2  <= 1'b0;
      ing_rsp_valid_s3   <= 1'b0;
      ing_rsp_keep_s3    <= 1'b0;
      ing_rsp_tag_err_s3 <= 1'b0;
    end else begin
      ing_rd_valid_s1    <= ing_rd_fire;
      ing_rd_addr_s1     <= {syn_rd_stream, syn_rd_slot, syn_rd_word};
      ing_rd_keep_s1     <= rd_keep;
      ing_rd_tag_err_s1  <= !rd_tag_ok;
      ing_rd_valid_s2    <= ing_rd_valid_s1;
      ing_rd_keep_s2     <= ing_rd_keep_s1;
      ing_rd_tag_err_s2  <= ing_rd_tag_err_s1;
      ing_rsp_valid_s3   <= ing_rd_valid_s2;
      ing_rsp_keep_s3    <= ing_rd_keep_s2;
      ing_rsp_tag_err_s3 <= ing_rd_tag_err_s2;
    end
  end

  always @(posedge clk) begin
    if (ing_rd_valid_s2) begin
      ing_rsp_data_s3 <= synram_rdata;
    end
  end

  assign syn_rsp_valid   = ing_rsp_valid_s3;
  assign syn_rsp_data    = ing_rsp_data_s3 & {HB_WORD_W{ing_rsp_keep_s3}};
  assign syn_rsp_tag_err = ing_rsp_valid_s3 && ing_rsp_tag_err_s3;

  // SRAM port
  assign synram_en    = ing_rd_valid_s1 || ing_wr_s1;
  assign synram_we    = !ing_rd_valid_s1 && ing_wr_s1;
  assign synram_addr  = ing_rd_valid_s1 ? ing_rd_addr_s1 : ing_wr_addr_s1;
  assign synram_wdata = ing_wr_data_s1;

  // code ring
  wire code_accept = accept && ing_soft_s1;

  hb_ing_code u_code (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_code_s1       (ing_code_s1),
      .ing_code_word_s1  (ing_code_word_s1),
      .ing_code_data_s1  (ing_code_data_s1),
      .code_accept       (code_accept),
      .code_accept_stream(ing_stream_s1),
      .code_accept_slot  (pkt_slot),
      .cfg_epoch         (cfg_epoch),
      .cfg_class         (cfg_class),
      .ctab_active_m     (ctab_active_m),
      .st_stored         (st_stored),
      .st_missing        (st_missing),
      .code_rd_valid     (code_rd_valid),
      .code_rd_ready     (code_rd_ready),
      .code_rd_stream    (code_rd_stream),
      .code_rd_epoch     (code_rd_epoch),
      .code_rd_slot      (code_rd_slot),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data),
      .code_rsp_tag_err  (code_rsp_tag_err),
      .coderam_en        (coderam_en),
      .coderam_we        (coderam_we),
      .coderam_addr      (coderam_addr),
      .coderam_wdata     (coderam_wdata),
      .coderam_rdata     (coderam_rdata)
  );

endmodule
