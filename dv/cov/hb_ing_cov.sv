// Ingest cover points, sampled at the ports of hb_ing
module hb_ing_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        s_axis_tlast,
    input logic [ 3:0] s_axis_tdest,
    input logic [31:0] cfg_class,
    input logic [31:0] ctab_active_m,
    input logic [15:0] cfg_enabled,
    input logic [15:0] cfg_soft,
    input logic        ing_err_valid,
    input logic [ 4:0] ing_err_code,
    input logic [ 3:0] ing_err_stream,
    input logic [15:0] ing_err_detail
);

  localparam int ClassW = 2;
  localparam int CheckW = 8;
  localparam int WordBits = 64;
  localparam int CodesPerWord = 16;

  localparam logic [4:0] ErrBadTdest = 5'd1;
  localparam logic [4:0] ErrBadLength = 5'd2;
  localparam logic [4:0] ErrRingFull = 5'd3;
  localparam logic [4:0] ErrGap = 5'd4;
  localparam logic [4:0] ErrSyncLost = 5'd5;
  localparam logic [4:0] ErrDisabled = 5'd6;
  localparam logic [4:0] ErrHalted = 5'd7;

  typedef enum int {
    KindBadTdest,
    KindShort,
    KindLong,
    KindRingFull,
    KindGap,
    KindLongGap,
    KindStale,
    KindDuplicate,
    KindDisabled,
    KindHalted,
    KindOther
  } error_kind_e;

  typedef enum int {
    OneWordPartial,
    OneWordFull,
    TwoWordsPartial,
    TwoWordsFull,
    ThreeWordsPartial,
    OtherShape
  } packet_shape_e;

  typedef enum int {
    HardLengthOnSoft,
    SoftLengthOnHard,
    OtherLength
  } mode_length_e;

  function automatic int unsigned stream_m(input logic [3:0] stream);
    logic [ClassW-1:0] class_index;
    class_index = cfg_class[stream*ClassW+:ClassW];
    return int'(ctab_active_m[class_index*CheckW+:CheckW]);
  endfunction

  // header, syndrome words, then the code words of a soft stream
  function automatic int unsigned hard_beats(input int unsigned m);
    return 1 + (m + WordBits - 1) / WordBits;
  endfunction

  function automatic int unsigned soft_beats(input int unsigned m);
    return hard_beats(m) + (m + CodesPerWord - 1) / CodesPerWord;
  endfunction

  error_kind_e error_kind;
  int unsigned gap_rounds;
  packet_shape_e packet_shape;
  int unsigned ready_wait;
  int unsigned wait_count;
  logic packet_soft;
  int unsigned packet_beats;
  mode_length_e mode_length;

  covergroup cg_ing_error;
    cp_kind: coverpoint error_kind {
      bins bad_tdest = {KindBadTdest};
      bins bad_length_short = {KindShort};
      bins bad_length_long = {KindLong};
      bins ring_full = {KindRingFull};
      bins gap = {KindGap};
      bins sync_lost_long_gap = {KindLongGap};
      bins sync_lost_stale = {KindStale};
      bins sync_lost_duplicate = {KindDuplicate};
      bins disabled = {KindDisabled};
      bins halted = {KindHalted};
    }
  endgroup

  covergroup cg_ing_gap;
    cp_rounds: coverpoint gap_rounds {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
  endgroup

  // a packet's last word is full when m is a multiple of 64
  covergroup cg_ing_packet;
    cp_shape: coverpoint packet_shape {
      bins one_word_partial = {OneWordPartial};
      bins one_word_full = {OneWordFull};
      bins two_words_partial = {TwoWordsPartial};
      bins two_words_full = {TwoWordsFull};
      bins three_words_partial = {ThreeWordsPartial};
    }
  endgroup

  covergroup cg_ing_ready;
    cp_wait: coverpoint ready_wait {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
  endgroup

  covergroup cg_ing_mode;
    cp_mode: coverpoint packet_soft {
      bins hard_stream = {1'b0};
      bins soft_stream = {1'b1};
    }
  endgroup

  // a packet sent with the other mode's length
  covergroup cg_ing_mode_length;
    cp_length: coverpoint mode_length {
      bins hard_length_on_soft = {HardLengthOnSoft};
      bins soft_length_on_hard = {SoftLengthOnHard};
    }
  endgroup

  cg_ing_error cov_error = new();
  cg_ing_gap cov_gap = new();
  cg_ing_packet cov_packet = new();
  cg_ing_ready cov_ready = new();
  cg_ing_mode cov_mode = new();
  cg_ing_mode_length cov_mode_length = new();

  // error kinds
  always @(posedge clk) begin
    if (rst_n && ing_err_valid) begin
      int unsigned m;
      int unsigned expected_beats;
      logic stream_soft;
      m = stream_m(ing_err_stream);
      stream_soft = cfg_soft[ing_err_stream];
      expected_beats = stream_soft ? soft_beats(m) : hard_beats(m);
      case (ing_err_code)
        ErrBadTdest: error_kind = KindBadTdest;
        ErrBadLength: error_kind = (int'(ing_err_detail) < expected_beats) ? KindShort : KindLong;
        ErrRingFull: error_kind = KindRingFull;
        ErrGap: error_kind = KindGap;
        ErrSyncLost:
        error_kind = (ing_err_detail == 16'hFFFF) ? KindDuplicate :
            (ing_err_detail[15] ? KindStale : KindLongGap);
        ErrDisabled: error_kind = KindDisabled;
        ErrHalted: error_kind = KindHalted;
        default: error_kind = KindOther;
      endcase
      cov_error.sample();
      if (ing_err_code == ErrBadLength) begin
        if (stream_soft && int'(ing_err_detail) == hard_beats(m)) mode_length = HardLengthOnSoft;
        else if (!stream_soft && int'(ing_err_detail) == soft_beats(m))
          mode_length = SoftLengthOnHard;
        else mode_length = OtherLength;
        cov_mode_length.sample();
      end
      if (ing_err_code == ErrGap) begin
        gap_rounds = int'(ing_err_detail);
        cov_gap.sample();
      end
    end
  end

  // packet shapes
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tlast) begin
      int unsigned m;
      m = stream_m(s_axis_tdest);
      case ((m + WordBits - 1) / WordBits)
        1: packet_shape = (m % WordBits == 0) ? OneWordFull : OneWordPartial;
        2: packet_shape = (m % WordBits == 0) ? TwoWordsFull : TwoWordsPartial;
        3: packet_shape = ThreeWordsPartial;
        default: packet_shape = OtherShape;
      endcase
      cov_packet.sample();

      // a packet of the stream's own length on an enabled stream
      packet_soft = cfg_soft[s_axis_tdest];
      if (cfg_enabled[s_axis_tdest] && packet_beats + 1 == (packet_soft ? soft_beats(
              m
          ) : hard_beats(
              m
          ))) begin
        cov_mode.sample();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) packet_beats <= 0;
    else if (s_axis_tvalid && s_axis_tready) packet_beats <= s_axis_tlast ? 0 : packet_beats + 1;
  end

  // beats held back by the ready
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= 0;
    end else if (s_axis_tvalid && !s_axis_tready) begin
      wait_count <= wait_count + 1;
    end else begin
      if (s_axis_tvalid && wait_count != 0) begin
        ready_wait = wait_count;
        cov_ready.sample();
      end
      wait_count <= 0;
    end
  end

endmodule

bind hb_ing hb_ing_cov u_ing_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tdest  (s_axis_tdest),
    .cfg_class     (cfg_class),
    .ctab_active_m (ctab_active_m),
    .cfg_enabled   (cfg_enabled),
    .cfg_soft      (cfg_soft),
    .ing_err_valid (ing_err_valid),
    .ing_err_code  (ing_err_code),
    .ing_err_stream(ing_err_stream),
    .ing_err_detail(ing_err_detail)
);
