// Bound checker of hb_ing
module hb_ing_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_ready_en,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [ 63:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic [  3:0] s_axis_tdest,
    input logic [ 15:0] cfg_enabled,
    input logic [ 15:0] cfg_soft,
    input logic [ 31:0] cfg_class,
    input logic [ 31:0] ctab_active_m,
    input logic [ 15:0] cfg_enable_pulse,
    input logic [127:0] cfg_epoch,
    input logic         syn_rd_valid,
    input logic         syn_rd_ready,
    input logic [  3:0] syn_rd_stream,
    input logic [  7:0] syn_rd_epoch,
    input logic [  3:0] syn_rd_slot,
    input logic [  1:0] syn_rd_word,
    input logic         syn_rsp_valid,
    input logic [ 63:0] syn_rsp_data,
    input logic         syn_rsp_tag_err,
    input logic         ing_rd_valid_s1,
    input logic         ing_wr_s1,
    input logic         ing_header_s1,
    input logic [  3:0] ing_stream_s1,
    input logic         accept,
    input logic         win_valid,
    input logic [  3:0] win_stream,
    input logic [ 15:0] win_wseq,
    input logic [  2:0] win_lag,
    input logic [ 15:0] announce_wait,
    input logic [ 15:0] announce_two,
    input logic [ 15:0] announce_pick,
    input logic         release_valid,
    input logic [  3:0] release_stream,
    input logic [  7:0] release_epoch,
    input logic [ 79:0] st_count,
    input logic [255:0] st_stored,
    input logic [255:0] st_missing,
    input logic         code_rd_valid,
    input logic         code_rd_ready,
    input logic [  3:0] code_rd_stream,
    input logic [  7:0] code_rd_epoch,
    input logic [  3:0] code_rd_slot,
    input logic         code_rsp_valid,
    input logic [575:0] code_rsp_data,
    input logic         code_rsp_tag_err,
    input logic         coderam_en,
    input logic         coderam_we,
    input logic [  7:0] coderam_addr,
    input logic [575:0] coderam_wdata,
    input logic         code_accept,
    input logic [  3:0] pkt_slot,
    input logic         ing_drop,
    input logic         ing_err_valid,
    input logic [  4:0] ing_err_code
);
  `include "hb_defs.vh"

  localparam logic [4:0] ERR_GAP = 5'd4;

  // Flops see no reset edge at power-up when the reset starts low, so they
  // clear on its first clock edge, and the reset checks start from the second.
  logic reset_held = 1'b0;

  always_ff @(posedge clk) reset_held <= !rst_n;

  // input port
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !s_axis_tready);

  a_tready_before_enable :
  assert property (@(posedge clk) !ing_ready_en |-> !s_axis_tready);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tdest
  ));

  // beat wait for the SRAM
  logic [2:0] beat_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_wait <= '0;
    else if (s_axis_tvalid && ing_ready_en && !s_axis_tready) beat_wait <= beat_wait + 3'd1;
    else beat_wait <= '0;
  end

  a_beat_wait :
  assert property (@(posedge clk) disable iff (!rst_n) beat_wait <= 3'd3)
  else $error("%m: input beat waited more than three cycles for the syndrome SRAM");

  // ring read port
  a_rd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid && !syn_rd_ready |=> syn_rd_valid);

  a_rd_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rd_valid && !syn_rd_ready |=> $stable(
      syn_rd_stream
  ) && $stable(
      syn_rd_epoch
  ) && $stable(
      syn_rd_slot
  ) && $stable(
      syn_rd_word
  ));

  a_rsp_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid && syn_rd_ready |-> ##3 syn_rsp_valid);

  a_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rsp_valid |-> $past(
      syn_rd_valid && syn_rd_ready, 3
  ));

  a_tag_err_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rsp_tag_err |-> syn_rsp_valid && (syn_rsp_data == 64'd0));

  // one SRAM access per cycle
  a_sram_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_rd_valid_s1 && ing_wr_s1));

  // ring occupancy and releases
  for (genvar s = 0; s < 16; s++) begin : g_ring
    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n) st_count[s*5+:5] <= 5'd16);

    a_release_has_rounds :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid && (release_stream == s) && (release_epoch == cfg_epoch[s*8+:8]) &&
        !cfg_enable_pulse[s] |-> st_count[s*5+:5] >= 5'd4);
  end

  // window order after enable
  logic [15:0] next_wseq      [16];
  logic [15:0] enabled_before;
  logic        win_order_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) next_wseq[s] <= 16'd0;
      enabled_before <= '0;
    end else begin
      if (win_valid) next_wseq[win_stream] <= win_wseq + 16'd1;
      for (int s = 0; s < 16; s++) begin
        if (cfg_enable_pulse[s]) next_wseq[s] <= 16'd0;
      end
      enabled_before <= cfg_enabled;
    end
  end

  // An announcement leaves a cycle after ingest sampled its stream's enable,
  // so it can show in the first cycle in which the stream reads disabled.
  assign win_order_bad = win_valid && ((win_wseq != next_wseq[win_stream]) ||
      !enabled_before[win_stream]);

  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) !win_order_bad);

  // The window announced by a win_valid pulse was made ready by the stream's
  // last packet accepted at least two cycles earlier. That holds only while no
  // window of an older packet is still waiting, which is checked below.
  logic [31:0] now;
  logic [31:0] accept_time  [16];
  logic [31:0] accept_before[16];
  logic [31:0] lag_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 32'd0;
      for (int s = 0; s < 16; s++) begin
        accept_time[s]   <= 32'd0;
        accept_before[s] <= 32'd0;
      end
    end else begin
      now <= now + 32'd1;
      if (accept) begin
        accept_time[ing_stream_s1]   <= now;
        accept_before[ing_stream_s1] <= accept_time[ing_stream_s1];
      end
    end
  end

  assign lag_seen = (now - accept_time[win_stream] == 32'd1) ? now - accept_before[win_stream] :
      now - accept_time[win_stream];

  a_lag_exact :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> lag_seen == 32'(win_lag));

  a_lag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> win_lag inside {[2 : 6]});

  for (genvar s = 0; s < 16; s++) begin : g_lag
    a_no_older_window_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && (ing_stream_s1 == s) |->
        !announce_wait[s] || (announce_pick[s] && !announce_two[s]));
  end

  // A packet whose stream is disabled or enabled at any time from its header
  // to its last beat is never stored.
  logic stream_off_now;
  logic pkt_disturbed;

  assign stream_off_now = !cfg_enabled[ing_stream_s1] || cfg_enable_pulse[ing_stream_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pkt_disturbed <= 1'b0;
    else if (ing_header_s1) pkt_disturbed <= stream_off_now;
    else pkt_disturbed <= pkt_disturbed || stream_off_now;
  end

  a_accept_undisturbed :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !stream_off_now && (ing_header_s1 || !pkt_disturbed));

  // dropped packets logged
  a_drop_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_drop |-> ing_err_valid && (ing_err_code != ERR_GAP));

  // code read port
  logic code_rd_fire;

  assign code_rd_fire = code_rd_valid && code_rd_ready;

  a_code_rd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_valid && !code_rd_ready |=> code_rd_valid);

  a_code_rd_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd_valid && !code_rd_ready |=> $stable(
      code_rd_stream
  ) && $stable(
      code_rd_epoch
  ) && $stable(
      code_rd_slot
  ));

  a_code_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_fire |-> ##HB_CODE_RD_LAT code_rsp_valid);

  a_code_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) code_rsp_valid |-> $past(
      code_rd_fire, HB_CODE_RD_LAT
  ));

  // A read fails its tag exactly when the slot is not stored or the epoch is
  // not the stream's, both seen at the request, and a failed read is all zero.
  logic code_rd_tag_ok;

  assign code_rd_tag_ok = st_stored[{code_rd_stream, code_rd_slot}] &&
      (cfg_epoch[code_rd_stream*8+:8] == code_rd_epoch);

  a_code_tag_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_fire |-> ##HB_CODE_RD_LAT code_rsp_tag_err == $past(
      !code_rd_tag_ok, HB_CODE_RD_LAT
  ));

  a_code_tag_err_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rsp_tag_err |-> code_rsp_valid && (code_rsp_data == '0));

  // A read never meets the write of an accepted packet at the banks.
  a_code_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) coderam_en && coderam_we |-> !$past(
      code_rd_fire
  ));

  a_code_write_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) coderam_en && coderam_we |-> $past(
      code_accept, 2
  ));

  // Codes of every accepted soft packet, collected from the input beats, and
  // the row a read of each slot must return.
  logic [  3:0] in_stream;
  logic [  7:0] in_index;
  logic         in_header;
  logic [  7:0] in_m;
  logic         in_soft;
  logic [575:0] in_row;
  logic [575:0] code_expect[256];
  logic [  7:0] rd_m;
  logic [575:0] rd_expect;

  function automatic logic [7:0] class_m(logic [3:0] stream);
    logic [1:0] cls;
    cls = cfg_class[stream*2+:2];
    return ctab_active_m[cls*8+:8];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_header <= 1'b1;
      in_index  <= '0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      in_header <= s_axis_tlast;
      in_index  <= in_header ? 8'd1 : in_index + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      if (in_header) begin
        in_stream <= s_axis_tdata[3:0];
        in_m      <= class_m(s_axis_tdata[3:0]);
        in_soft   <= cfg_soft[s_axis_tdata[3:0]];
        in_row    <= '0;
      end else if (in_soft) begin
        for (int c = 0; c < 144; c++) begin
          int hard_beats;
          hard_beats = (int'(in_m) + 63) / 64;
          if ((c < int'(in_m)) && (int'(in_index) == 1 + hard_beats + c / 16)) begin
            in_row[4*c+:4] <= s_axis_tdata[4*(c%16)+:4];
          end
        end
      end
    end
  end

  // The packet's last beat is still in the parser's input register at the
  // accept, one cycle after the input port took it, so in_row holds the whole
  // packet by then.
  always_ff @(posedge clk) begin
    if (code_accept) code_expect[{in_stream, pkt_slot}] <= in_row;
  end

  // The round written into the banks is the accepted packet's codes, in the
  // words the packet fills, which checks the parser's code masks with no read.
  logic [  7:0] accept_m;
  logic [575:0] wr_expect;
  logic [575:0] wr_seen;

  always_ff @(posedge clk) begin
    if (code_accept) accept_m <= in_m;
  end

  always_comb begin
    wr_expect = code_expect[coderam_addr];
    wr_seen   = coderam_wdata;
    for (int c = 0; c < 144; c++) begin
      if (c >= ((int'(accept_m) + 15) / 16) * 16) begin
        wr_expect[4*c+:4] = 4'd0;
        wr_seen[4*c+:4]   = 4'd0;
      end
    end
  end

  a_code_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) coderam_en && coderam_we |-> wr_seen == wr_expect);

  assign rd_m = class_m(code_rd_stream);

  always_comb begin
    rd_expect = code_expect[{code_rd_stream, code_rd_slot}];
    if (st_missing[{code_rd_stream, code_rd_slot}]) rd_expect = '0;
    for (int c = 0; c < 144; c++) if (c >= ((int'(rd_m) + 15) / 16) * 16) rd_expect[4*c+:4] = 4'd0;
  end

  a_code_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_fire && code_rd_tag_ok |-> ##HB_CODE_RD_LAT code_rsp_data == $past(
      rd_expect, HB_CODE_RD_LAT
  ));

endmodule

bind hb_ing hb_ing_chk u_hb_ing_chk (.*);
