// Routed syndrome ingest netlist against the RTL on the same seeded traffic
`timescale 1ns / 1ps
module hb_ing_gls_tb;
  `include "hb_defs.vh"

  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam integer X_CYCLES = 3;
  localparam integer RESET_CYCLES = 4;
  localparam integer READY_DELAY = 2;
  localparam integer SETTLE_NS = 1;
  localparam integer MAX_REPORTED = 10;
  localparam integer MAX_BEATS = 8;
  localparam integer LOAD_READS = HB_SYN_WORDS * HB_ROUNDS;
  localparam integer WINDOW_DEPTH = 64;
  localparam integer RELEASE_DEPTH = 16;
  localparam integer ERROR_CODES = 32;

  // odds out of 1000
  localparam integer BAD_LENGTH_ODDS = 30;
  localparam integer BAD_TDEST_ODDS = 30;
  localparam integer GAP_ODDS = 40;
  localparam integer STALE_ODDS = 8;
  localparam integer STRAY_STREAM_ODDS = 40;
  localparam integer PACKET_IDLE_ODDS = 150;
  localparam integer TVALID_ODDS = 750;
  localparam integer RD_VALID_ODDS = 875;
  localparam integer STALE_LOAD_ODDS = 60;
  localparam integer HALT_ODDS_PER_CYCLE = 2;
  localparam integer TOGGLE_ODDS_PER_CYCLE = 3;
  localparam integer UNHALT_ODDS_PER_CYCLE = 10;
  localparam integer ACTIVE_STREAMS = 6;

  reg          clk;
  reg          rst_n;

  reg          s_axis_tvalid;
  reg  [ 63:0] s_axis_tdata;
  reg          s_axis_tlast;
  reg  [  3:0] s_axis_tdest;
  reg          ing_ready_en;
  reg  [ 15:0] cfg_enabled;
  reg  [ 15:0] cfg_enable_pulse;
  reg  [127:0] cfg_epoch;
  reg  [ 31:0] cfg_class;
  reg  [ 31:0] ctab_active_m;
  reg  [ 15:0] halt_set;
  reg          release_valid;
  reg  [  3:0] release_stream;
  reg  [  7:0] release_epoch;
  reg          syn_rd_valid;
  reg  [  3:0] syn_rd_stream;
  reg  [  7:0] syn_rd_epoch;
  reg  [  3:0] syn_rd_slot;
  reg  [  1:0] syn_rd_word;

  // outputs of both models
  wire         rtl_s_axis_tready;
  wire [ 15:0] rtl_ing_halted;
  wire         rtl_win_valid;
  wire [  3:0] rtl_win_stream;
  wire [ 15:0] rtl_win_wseq;
  wire [  7:0] rtl_win_erase;
  wire [  2:0] rtl_win_lag;
  wire         rtl_syn_rd_ready;
  wire         rtl_syn_rsp_valid;
  wire [ 63:0] rtl_syn_rsp_data;
  wire         rtl_syn_rsp_tag_err;
  wire         rtl_ing_drop;
  wire         rtl_ing_sync_lost;
  wire         rtl_ing_err_valid;
  wire [  4:0] rtl_ing_err_code;
  wire [  3:0] rtl_ing_err_stream;
  wire [ 15:0] rtl_ing_err_detail;

  wire         gate_s_axis_tready;
  wire [ 15:0] gate_ing_halted;
  wire         gate_win_valid;
  wire [  3:0] gate_win_stream;
  wire [ 15:0] gate_win_wseq;
  wire [  7:0] gate_win_erase;
  wire [  2:0] gate_win_lag;
  wire         gate_syn_rd_ready;
  wire         gate_syn_rsp_valid;
  wire [ 63:0] gate_syn_rsp_data;
  wire         gate_syn_rsp_tag_err;
  wire         gate_ing_drop;
  wire         gate_ing_sync_lost;
  wire         gate_ing_err_valid;
  wire [  4:0] gate_ing_err_code;
  wire [  3:0] gate_ing_err_stream;
  wire [ 15:0] gate_ing_err_detail;

  hb_ing_ram u_rtl (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (rtl_s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .ing_ready_en    (ing_ready_en),
      .cfg_enabled     (cfg_enabled),
      .cfg_enable_pulse(cfg_enable_pulse),
      .cfg_epoch       (cfg_epoch),
      .cfg_class       (cfg_class),
      .ctab_active_m   (ctab_active_m),
      .halt_set        (halt_set),
      .ing_halted      (rtl_ing_halted),
      .win_valid       (rtl_win_valid),
      .win_stream      (rtl_win_stream),
      .win_wseq        (rtl_win_wseq),
      .win_erase       (rtl_win_erase),
      .win_lag         (rtl_win_lag),
      .release_valid   (release_valid),
      .release_stream  (release_stream),
      .release_epoch   (release_epoch),
      .syn_rd_valid    (syn_rd_valid),
      .syn_rd_ready    (rtl_syn_rd_ready),
      .syn_rd_stream   (syn_rd_stream),
      .syn_rd_epoch    (syn_rd_epoch),
      .syn_rd_slot     (syn_rd_slot),
      .syn_rd_word     (syn_rd_word),
      .syn_rsp_valid   (rtl_syn_rsp_valid),
      .syn_rsp_data    (rtl_syn_rsp_data),
      .syn_rsp_tag_err (rtl_syn_rsp_tag_err),
      .ing_drop        (rtl_ing_drop),
      .ing_sync_lost   (rtl_ing_sync_lost),
      .ing_err_valid   (rtl_ing_err_valid),
      .ing_err_code    (rtl_ing_err_code),
      .ing_err_stream  (rtl_ing_err_stream),
      .ing_err_detail  (rtl_ing_err_detail)
  );

  hb_ing_ram_routed u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (gate_s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .ing_ready_en    (ing_ready_en),
      .cfg_enabled     (cfg_enabled),
      .cfg_enable_pulse(cfg_enable_pulse),
      .cfg_epoch       (cfg_epoch),
      .cfg_class       (cfg_class),
      .ctab_active_m   (ctab_active_m),
      .halt_set        (halt_set),
      .ing_halted      (gate_ing_halted),
      .win_valid       (gate_win_valid),
      .win_stream      (gate_win_stream),
      .win_wseq        (gate_win_wseq),
      .win_erase       (gate_win_erase),
      .win_lag         (gate_win_lag),
      .release_valid   (release_valid),
      .release_stream  (release_stream),
      .release_epoch   (release_epoch),
      .syn_rd_valid    (syn_rd_valid),
      .syn_rd_ready    (gate_syn_rd_ready),
      .syn_rd_stream   (syn_rd_stream),
      .syn_rd_epoch    (syn_rd_epoch),
      .syn_rd_slot     (syn_rd_slot),
      .syn_rd_word     (syn_rd_word),
      .syn_rsp_valid   (gate_syn_rsp_valid),
      .syn_rsp_data    (gate_syn_rsp_data),
      .syn_rsp_tag_err (gate_syn_rsp_tag_err),
      .ing_drop        (gate_ing_drop),
      .ing_sync_lost   (gate_ing_sync_lost),
      .ing_err_valid   (gate_ing_err_valid),
      .ing_err_code    (gate_ing_err_code),
      .ing_err_stream  (gate_ing_err_stream),
      .ing_err_detail  (gate_ing_err_detail)
  );

  // run control and counts
  integer        seed;
  integer        cycles;
  integer        min_cycles;
  integer        min_windows;
  integer        min_responses;
  integer        min_errors;
  integer        cycle;
  reg            in_reset;
  integer        errors;
  integer        reported;
  integer        compared;
  integer        beats;
  integer        packets;
  integer        windows;
  integer        windows_skipped;
  integer        erased_windows;
  integer        loads;
  integer        responses;
  integer        kept_responses;
  integer        tag_errors;
  integer        releases;
  integer        drops;
  integer        halts;
  integer        error_events;
  integer        code_count         [   0:ERROR_CODES-1];

  // host view of the streams
  reg     [15:0] active;
  integer        enable_at          [0:HB_NUM_STREAMS-1];
  reg     [15:0] source_seq         [0:HB_NUM_STREAMS-1];

  // packet in flight
  reg     [63:0] packet_data        [     0:MAX_BEATS-1];
  reg     [ 3:0] packet_dest        [     0:MAX_BEATS-1];
  integer        packet_beats;
  integer        packet_beat;
  reg            beat_fire;

  // announced windows waiting for a load
  reg     [ 3:0] window_stream      [  0:WINDOW_DEPTH-1];
  reg     [15:0] window_wseq        [  0:WINDOW_DEPTH-1];
  reg     [ 7:0] window_epoch       [  0:WINDOW_DEPTH-1];
  integer        window_head;
  integer        window_count;

  // load in progress
  reg            load_busy;
  reg     [ 3:0] load_stream;
  reg     [ 3:0] load_base;
  reg     [ 7:0] load_epoch;
  integer        load_issued;
  reg            rd_fire;

  // releases after the load, in window order
  reg     [ 3:0] release_fifo_stream[ 0:RELEASE_DEPTH-1];
  reg     [ 7:0] release_fifo_epoch [ 0:RELEASE_DEPTH-1];
  integer        release_fifo_at    [ 0:RELEASE_DEPTH-1];
  integer        release_head;
  integer        release_count;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  function [31:0] draw_word;
    begin
      draw_word = $random(seed);
    end
  endfunction

  function integer draw(input integer range);
    reg [31:0] word;
    begin
      word = draw_word();
      draw = word % range;
    end
  endfunction

  function [7:0] epoch_of(input integer stream);
    begin
      epoch_of = cfg_epoch[stream*HB_EPOCH_W+:HB_EPOCH_W];
    end
  endfunction

  function integer data_beats_of(input integer stream);
    reg [HB_CLASS_W-1:0] class_index;
    reg [HB_CHECK_W-1:0] checks;
    begin
      class_index   = cfg_class[stream*HB_CLASS_W+:HB_CLASS_W];
      checks        = ctab_active_m[class_index*HB_CHECK_W+:HB_CHECK_W];
      data_beats_of = (checks + HB_WORD_W - 1) / HB_WORD_W;
    end
  endfunction

  task automatic report(input string what);
    begin
      errors = errors + 1;
      if (reported < MAX_REPORTED) begin
        if (in_reset) begin
          $display("gls: reset cycle %0d: %s", cycle, what);
        end else begin
          $display("gls: cycle %0d: %s", cycle, what);
        end
        reported = reported + 1;
      end
    end
  endtask

  // Every bit that the RTL knows must match, so an X from the netlist there
  // fails.
  task automatic compare_port(input string name, input [63:0] rtl_value, input [63:0] gate_value,
                              input integer width);
    integer bit_index;
    reg     differs;
    begin
      differs = 1'b0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if ((rtl_value[bit_index] === 1'b0 || rtl_value[bit_index] === 1'b1) &&
            gate_value[bit_index] !== rtl_value[bit_index]) begin
          differs = 1'b1;
        end
      end
      if (differs) begin
        report($sformatf("%s netlist %h, RTL %h", name, gate_value, rtl_value));
      end
    end
  endtask

  // Handshake and event outputs must be known in the RTL too, or the
  // stimulus has gone wrong.
  task automatic check_control_known;
    begin
      if (^{rtl_s_axis_tready, rtl_syn_rd_ready, rtl_win_valid, rtl_syn_rsp_valid,
            rtl_syn_rsp_tag_err, rtl_ing_drop, rtl_ing_sync_lost, rtl_ing_err_valid,
            rtl_ing_halted} === 1'bx) begin
        report("RTL handshake or event output unknown");
      end
    end
  endtask

  // Every port is compared in every cycle, except the error code, stream and
  // detail while ing_err_valid is low. Those registers load the decision
  // logic in every cycle, and before the first beat the netlist gives X there
  // from the unreset input register where the RTL's muxes give a value.
  task automatic compare_outputs;
    begin
      check_control_known;
      compare_port("s_axis_tready", rtl_s_axis_tready, gate_s_axis_tready, 1);
      compare_port("syn_rd_ready", rtl_syn_rd_ready, gate_syn_rd_ready, 1);
      compare_port("ing_halted", rtl_ing_halted, gate_ing_halted, 16);
      compare_port("win_valid", rtl_win_valid, gate_win_valid, 1);
      compare_port("win_stream", rtl_win_stream, gate_win_stream, 4);
      compare_port("win_wseq", rtl_win_wseq, gate_win_wseq, 16);
      compare_port("win_erase", rtl_win_erase, gate_win_erase, 8);
      compare_port("win_lag", rtl_win_lag, gate_win_lag, 3);
      compare_port("syn_rsp_valid", rtl_syn_rsp_valid, gate_syn_rsp_valid, 1);
      compare_port("syn_rsp_data", rtl_syn_rsp_data, gate_syn_rsp_data, 64);
      compare_port("syn_rsp_tag_err", rtl_syn_rsp_tag_err, gate_syn_rsp_tag_err, 1);
      compare_port("ing_drop", rtl_ing_drop, gate_ing_drop, 1);
      compare_port("ing_sync_lost", rtl_ing_sync_lost, gate_ing_sync_lost, 1);
      compare_port("ing_err_valid", rtl_ing_err_valid, gate_ing_err_valid, 1);
      if (rtl_ing_err_valid !== 1'b0) begin
        compare_port("ing_err_code", rtl_ing_err_code, gate_ing_err_code, 5);
        compare_port("ing_err_stream", rtl_ing_err_stream, gate_ing_err_stream, 4);
        compare_port("ing_err_detail", rtl_ing_err_detail, gate_ing_err_detail, 16);
      end
    end
  endtask

  // packet builder
  task automatic build_packet;
    integer stream;
    integer kind;
    integer data_beats;
    integer beat;
    integer gap;
    reg [15:0] seq;
    reg [31:0] word;
    begin
      if (draw(1000) < STRAY_STREAM_ODDS) begin
        stream = draw(HB_NUM_STREAMS);
      end else begin
        stream = draw(HB_NUM_STREAMS);
        while (!active[stream]) begin
          stream = (stream + 1) % HB_NUM_STREAMS;
        end
      end
      data_beats = data_beats_of(stream);
      packet_beats = data_beats + 1;
      seq = source_seq[stream];
      source_seq[stream] = seq + 1'b1;

      // rare stale numbers, small gaps
      kind = draw(1000);
      if (kind < STALE_ODDS) begin
        seq = seq - 1'b1 - draw(3);
      end else if (kind < STALE_ODDS + GAP_ODDS) begin
        gap = 1 + draw(4);
        seq = seq + gap;
        source_seq[stream] = seq + 1'b1;
      end

      word = draw_word();
      packet_data[0] = {draw_word(), seq, word[15:4], stream[3:0]};
      for (beat = 1; beat < MAX_BEATS; beat = beat + 1) begin
        packet_data[beat] = {draw_word(), draw_word()};
      end
      for (beat = 0; beat < MAX_BEATS; beat = beat + 1) begin
        packet_dest[beat] = stream[3:0];
      end

      // malformed packets
      kind = draw(1000);
      if (kind < BAD_LENGTH_ODDS) begin
        case (draw(
            3
        ))
          0: packet_beats = (packet_beats > 1) ? packet_beats - 1 : packet_beats + 1;
          1: packet_beats = packet_beats + 1;
          default: packet_beats = packet_beats + 2;
        endcase
      end else if (kind < BAD_LENGTH_ODDS + BAD_TDEST_ODDS) begin
        beat = draw(packet_beats);
        packet_dest[beat] = stream[3:0] ^ (1 + draw(HB_NUM_STREAMS - 1));
      end
      packet_beat = 0;
      packets = packets + 1;
    end
  endtask

  task automatic drive_input;
    begin
      if (packet_beat >= packet_beats && draw(1000) >= PACKET_IDLE_ODDS) begin
        build_packet;
      end
      if (packet_beat < packet_beats) begin
        if (!s_axis_tvalid) begin
          s_axis_tvalid = draw(1000) < TVALID_ODDS;
        end
        s_axis_tdata = packet_data[packet_beat];
        s_axis_tdest = packet_dest[packet_beat];
        s_axis_tlast = (packet_beat == packet_beats - 1);
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = {draw_word(), draw_word()};
        s_axis_tdest  = draw(HB_NUM_STREAMS);
        s_axis_tlast  = draw(2);
      end
    end
  endtask

  // host: one enable or disable per cycle, as the register file does
  task automatic enable_stream(input integer stream);
    integer class_index;
    begin
      class_index = draw(HB_NUM_CLASSES);
      cfg_class[stream*HB_CLASS_W+:HB_CLASS_W] = class_index;
      cfg_enabled[stream] = 1'b1;
      cfg_enable_pulse[stream] = 1'b1;
      cfg_epoch[stream*HB_EPOCH_W+:HB_EPOCH_W] = epoch_of(stream) + 1'b1;
      source_seq[stream] = draw_word();
      enable_at[stream] = -1;
    end
  endtask

  task automatic disable_stream(input integer stream);
    begin
      cfg_enabled[stream] = 1'b0;
      enable_at[stream]   = cycle + 5 + draw(60);
    end
  endtask

  task automatic drive_host;
    integer stream;
    reg     done;
    begin
      cfg_enable_pulse = 16'd0;
      done = 1'b0;
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (!done && enable_at[stream] >= 0 && enable_at[stream] <= cycle) begin
          enable_stream(stream);
          done = 1'b1;
        end
      end
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (!done && cfg_enabled[stream] && rtl_ing_halted[stream] === 1'b1 && draw(
                1000
            ) < UNHALT_ODDS_PER_CYCLE) begin
          disable_stream(stream);
          done = 1'b1;
        end
      end
      if (!done && draw(1000) < TOGGLE_ODDS_PER_CYCLE) begin
        stream = draw(HB_NUM_STREAMS);
        if (active[stream] && cfg_enabled[stream]) begin
          disable_stream(stream);
        end
      end

      halt_set = 16'd0;
      if (draw(1000) < HALT_ODDS_PER_CYCLE) begin
        halt_set[draw(HB_NUM_STREAMS)] = 1'b1;
      end
    end
  endtask

  // Engine loads read a window's 8 rounds word by word, as the load
  // sequencers do, and release its first 4 rounds some time after.
  task automatic drive_loads;
    integer index;
    integer slot;
    begin
      if (!load_busy && window_count > 0) begin
        index = window_head;
        window_head = (window_head + 1) % WINDOW_DEPTH;
        window_count = window_count - 1;
        if (cfg_enabled[window_stream[index]] && epoch_of(
                window_stream[index]
            ) == window_epoch[index]) begin
          load_busy   = 1'b1;
          load_stream = window_stream[index];
          load_base   = {window_wseq[index][1:0], 2'b00};
          load_epoch  = window_epoch[index];
          if (draw(1000) < STALE_LOAD_ODDS) begin
            load_epoch = load_epoch - 1'b1;
          end
          load_issued = 0;
          loads = loads + 1;
        end else begin
          windows_skipped = windows_skipped + 1;
        end
      end

      if (load_busy) begin
        if (!syn_rd_valid) begin
          syn_rd_valid = draw(1000) < RD_VALID_ODDS;
        end
        slot = load_base + load_issued % HB_ROUNDS;
        syn_rd_stream = load_stream;
        syn_rd_epoch = load_epoch;
        syn_rd_slot = slot[3:0];
        syn_rd_word = load_issued / HB_ROUNDS;
      end else begin
        syn_rd_valid  = 1'b0;
        syn_rd_stream = draw(HB_NUM_STREAMS);
        syn_rd_epoch  = draw(256);
        syn_rd_slot   = draw(HB_RING_ROUNDS);
        syn_rd_word   = draw(4);
      end

      release_valid  = 1'b0;
      release_stream = draw(HB_NUM_STREAMS);
      release_epoch  = draw(256);
      if (release_count > 0 && release_fifo_at[release_head] <= cycle) begin
        release_valid  = 1'b1;
        release_stream = release_fifo_stream[release_head];
        release_epoch  = release_fifo_epoch[release_head];
        release_head   = (release_head + 1) % RELEASE_DEPTH;
        release_count  = release_count - 1;
        releases       = releases + 1;
      end
    end
  endtask

  // bookkeeping of the edge just passed, from the RTL's outputs
  task automatic observe_edge;
    integer index;
    begin
      if (beat_fire) begin
        beats = beats + 1;
        packet_beat = packet_beat + 1;
        s_axis_tvalid = 1'b0;
      end

      if (rd_fire) begin
        syn_rd_valid = 1'b0;
        load_issued  = load_issued + 1;
        if (load_issued == LOAD_READS) begin
          load_busy = 1'b0;
          if (release_count < RELEASE_DEPTH) begin
            index = (release_head + release_count) % RELEASE_DEPTH;
            release_fifo_stream[index] = load_stream;
            release_fifo_epoch[index] = load_epoch;
            release_fifo_at[index] = cycle + 4 + draw(40);
            release_count = release_count + 1;
          end
        end
      end

      if (rtl_win_valid === 1'b1) begin
        windows = windows + 1;
        if (rtl_win_erase != 8'd0) begin
          erased_windows = erased_windows + 1;
        end
        if (window_count < WINDOW_DEPTH) begin
          index = (window_head + window_count) % WINDOW_DEPTH;
          window_stream[index] = rtl_win_stream;
          window_wseq[index] = rtl_win_wseq;
          window_epoch[index] = epoch_of(rtl_win_stream);
          window_count = window_count + 1;
        end else begin
          windows_skipped = windows_skipped + 1;
        end
      end

      if (rtl_syn_rsp_valid === 1'b1) begin
        responses = responses + 1;
        if (rtl_syn_rsp_tag_err === 1'b1) begin
          tag_errors = tag_errors + 1;
        end
        if (rtl_syn_rsp_data !== 64'd0) begin
          kept_responses = kept_responses + 1;
        end
      end

      if (rtl_ing_err_valid === 1'b1) begin
        error_events = error_events + 1;
        code_count[rtl_ing_err_code] = code_count[rtl_ing_err_code] + 1;
      end
      if (rtl_ing_drop === 1'b1) begin
        drops = drops + 1;
      end
      if (halt_set != 16'd0) begin
        halts = halts + 1;
      end
    end
  endtask

  task automatic require(input integer seen, input integer least, input string what);
    begin
      if (seen < least) begin
        report($sformatf("only %0d %s, at least %0d needed", seen, what, least));
      end
    end
  endtask

  integer stream;
  integer code;
  reg [7:0] small_checks;
  reg [7:0] middle_checks;
  reg arguments_given;

  initial begin
    arguments_given = $value$plusargs("seed=%d", seed);
    arguments_given = arguments_given && $value$plusargs("cycles=%d", cycles);
    arguments_given = arguments_given && $value$plusargs("min_cycles=%d", min_cycles);
    arguments_given = arguments_given && $value$plusargs("min_windows=%d", min_windows);
    arguments_given = arguments_given && $value$plusargs("min_responses=%d", min_responses);
    arguments_given = arguments_given && $value$plusargs("min_errors=%d", min_errors);
    if (!arguments_given) begin
      $display("gls: FAIL, give +seed, +cycles and the +min_ counts");
      $finish;
    end
    errors = 0;
    reported = 0;
    compared = 0;
    beats = 0;
    packets = 0;
    windows = 0;
    windows_skipped = 0;
    erased_windows = 0;
    loads = 0;
    responses = 0;
    kept_responses = 0;
    tag_errors = 0;
    releases = 0;
    drops = 0;
    halts = 0;
    error_events = 0;
    for (code = 0; code < ERROR_CODES; code = code + 1) begin
      code_count[code] = 0;
    end
    packet_beats = 0;
    packet_beat = 0;
    beat_fire = 1'b0;
    rd_fire = 1'b0;
    window_head = 0;
    window_count = 0;
    load_busy = 1'b0;
    load_issued = 0;
    release_head = 0;
    release_count = 0;
    cycle = 0;

    // A few streams carry traffic. The classes have 1, 2 or 3 data beats, and
    // m is a multiple of 4 as the code tables require.
    small_checks = 8'd4 * (1 + draw(16));
    middle_checks = 8'd4 * (17 + draw(15));
    active = 16'd0;
    while ($countones(
        active
    ) < ACTIVE_STREAMS) begin
      active[draw(HB_NUM_STREAMS)] = 1'b1;
    end
    for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
      enable_at[stream]  = active[stream] ? stream : -1;
      source_seq[stream] = 16'd0;
    end

    // inputs and reset start unknown, so every flop and the SRAM start from X
    rst_n = 1'bx;
    s_axis_tvalid = 1'bx;
    s_axis_tdata = 'x;
    s_axis_tlast = 1'bx;
    s_axis_tdest = 'x;
    ing_ready_en = 1'bx;
    cfg_enabled = 'x;
    cfg_enable_pulse = 'x;
    cfg_epoch = 'x;
    cfg_class = 'x;
    ctab_active_m = 'x;
    halt_set = 'x;
    release_valid = 1'bx;
    release_stream = 'x;
    release_epoch = 'x;
    syn_rd_valid = 1'bx;
    syn_rd_stream = 'x;
    syn_rd_epoch = 'x;
    syn_rd_slot = 'x;
    syn_rd_word = 'x;
    repeat (X_CYCLES) @(negedge clk);

    // reset, with the register file's reset values
    rst_n = 1'b0;
    in_reset = 1'b1;
    s_axis_tvalid = 1'b0;
    ing_ready_en = 1'b0;
    cfg_enabled = 16'd0;
    cfg_enable_pulse = 16'd0;
    cfg_epoch = 128'd0;
    cfg_class = 32'd0;
    ctab_active_m = {small_checks, middle_checks, 8'd128, 8'd144};
    halt_set = 16'd0;
    release_valid = 1'b0;
    syn_rd_valid = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      drive_input;
      drive_loads;
      #(SETTLE_NS);
      compare_outputs;
      @(negedge clk);
    end
    packet_beats = 0;
    packet_beat = 0;
    s_axis_tvalid = 1'b0;

    // traffic
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      observe_edge;
      ing_ready_en = (cycle >= READY_DELAY);
      drive_host;
      drive_input;
      drive_loads;
      #(SETTLE_NS);
      compare_outputs;
      compared  = compared + 1;
      beat_fire = s_axis_tvalid && rtl_s_axis_tready;
      rd_fire   = syn_rd_valid && rtl_syn_rd_ready;
      @(negedge clk);
    end

    $display("gls: %0d cycles compared, %0d packets in %0d beats", compared, packets, beats);
    $display("gls: %0d windows, %0d with erasures, %0d not loaded", windows, erased_windows,
             windows_skipped);
    $display("gls: %0d loads, %0d responses (%0d with data, %0d tag errors), %0d releases", loads,
             responses, kept_responses, tag_errors, releases);
    $display("gls: %0d error events, %0d drops, %0d halt pulses", error_events, drops, halts);
    $display("gls: BAD_TDEST %0d, BAD_LENGTH %0d, RING_FULL %0d, GAP %0d",
             code_count[HB_ERR_BAD_TDEST], code_count[HB_ERR_BAD_LENGTH],
             code_count[HB_ERR_RING_FULL], code_count[HB_ERR_GAP]);
    $display("gls: SYNC_LOST %0d, DISABLED %0d, HALTED %0d", code_count[HB_ERR_SYNC_LOST],
             code_count[HB_ERR_DISABLED], code_count[HB_ERR_HALTED]);

    // a run in which nothing happened fails
    require(compared, min_cycles, "cycles compared");
    require(windows, min_windows, "windows");
    require(erased_windows, 1, "windows with erasures");
    require(responses, min_responses, "syndrome responses");
    require(kept_responses, 1, "responses with data");
    require(tag_errors, 1, "responses with a tag error");
    require(error_events, min_errors, "error events");
    require(code_count[HB_ERR_BAD_TDEST], 1, "BAD_TDEST errors");
    require(code_count[HB_ERR_BAD_LENGTH], 1, "BAD_LENGTH errors");
    require(code_count[HB_ERR_RING_FULL], 1, "RING_FULL errors");
    require(code_count[HB_ERR_GAP], 1, "GAP errors");
    require(code_count[HB_ERR_SYNC_LOST], 1, "SYNC_LOST errors");
    require(code_count[HB_ERR_DISABLED], 1, "DISABLED errors");
    require(code_count[HB_ERR_HALTED], 1, "HALTED errors");
    if (errors == 0) begin
      $display("gls: PASS");
    end else begin
      $display("gls: FAIL, %0d mismatches or shortfalls", errors);
    end
    $finish;
  end

endmodule
