// Assertions bound into hb_cmt
module hb_cmt_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] eng_state,
    input logic [  3:0] eng_rd_valid,
    input logic [  3:0] eng_release,
    input logic [ 15:0] cfg_enabled,
    input logic [127:0] cfg_epoch,
    input logic [ 31:0] cfg_class,
    input logic [ 31:0] ctab_active_m,
    input logic [ 35:0] ctab_active_n,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [ 63:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic [  3:0] m_axis_tdest,
    input logic         out_push,
    input logic         out_pop,
    input logic         out_full,
    input logic         out_empty,
    input logic         commit,
    input logic [  3:0] cmt_win_stream,
    input logic [  7:0] cmt_win_epoch,
    input logic [ 15:0] cmt_win_wseq
);

  localparam logic [1:0] ESTATE_DONE = 2'd2;

  // Flops see no reset edge at power-up when the reset starts low, so they
  // clear on its first clock edge, and the reset checks start from the second.
  logic reset_held = 1'b0;

  always_ff @(posedge clk) reset_held <= !rst_n;

  // output port
  a_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !m_axis_tvalid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tdest
  ));

  // prefetch FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_push && out_full));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_pop && out_empty));

  // engine access only while the engine is done
  for (genvar e = 0; e < 4; e++) begin : g_engine
    a_read_done_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_rd_valid[e] |-> eng_state[e*2+:2] == ESTATE_DONE);

    a_release_done_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_release[e] |-> eng_state[e*2+:2] == ESTATE_DONE);
  end

  // a commit is for an enabled stream in the window's own epoch
  a_commit_stream_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> cfg_enabled[cmt_win_stream] && (cfg_epoch[cmt_win_stream*8+:8] == cmt_win_epoch));

  // commits of one stream and epoch in window order
  logic        seen             [16];
  logic [ 7:0] seen_epoch       [16];
  logic [15:0] seen_wseq        [16];
  logic [15:0] wseq_step;
  logic        commit_order_bad;

  assign wseq_step = cmt_win_wseq - seen_wseq[cmt_win_stream];
  assign commit_order_bad = commit && seen[cmt_win_stream] && (seen_epoch[cmt_win_stream] == cmt_win_epoch) &&
      ((wseq_step == 16'd0) || wseq_step[15]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) begin
        seen[s]       <= 1'b0;
        seen_epoch[s] <= 8'd0;
        seen_wseq[s]  <= 16'd0;
      end
    end else if (commit) begin
      seen[cmt_win_stream]       <= 1'b1;
      seen_epoch[cmt_win_stream] <= cmt_win_epoch;
      seen_wseq[cmt_win_stream]  <= cmt_win_wseq;
    end
  end

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_order_bad);

  // frames leave in commit order with the beat count of their class
  localparam int QUEUE_DEPTH = 8;

  function automatic logic [5:0] frame_beats(input logic [8:0] n, input logic [7:0] m);
    logic [3:0] data_beats;
    logic [3:0] meas_beats;
    data_beats = 4'((n + 9'd63) >> 6);
    meas_beats = 4'(({1'b0, m} + 9'd63) >> 6);
    return 6'(1 + 4 * (int'(data_beats) + int'(meas_beats)));
  endfunction

  logic [ 1:0] commit_class;
  logic [25:0] frame_queue    [QUEUE_DEPTH];
  logic [ 2:0] queue_head;
  logic [ 2:0] queue_tail;
  logic [ 3:0] queue_level;
  logic [ 5:0] beat_index;
  logic [25:0] frame_expected;
  logic        frame_bad;
  logic        beat_fire;

  assign commit_class = cfg_class[cmt_win_stream*2+:2];
  assign beat_fire = m_axis_tvalid && m_axis_tready;
  assign frame_expected = frame_queue[queue_head];

  always_comb begin
    frame_bad = 1'b0;
    if (beat_fire) begin
      if (queue_level == 4'd0) frame_bad = 1'b1;
      else if (m_axis_tdest != frame_expected[25:22]) frame_bad = 1'b1;
      else if (m_axis_tlast != (beat_index == frame_expected[5:0] - 6'd1)) frame_bad = 1'b1;
      else if ((beat_index == 6'd0) && ((m_axis_tdata[3:0] != frame_expected[25:22]) ||
                                         (m_axis_tdata[31:16] != frame_expected[21:6])))
        frame_bad = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= 3'd0;
      queue_tail  <= 3'd0;
      queue_level <= 4'd0;
      beat_index  <= 6'd0;
    end else begin
      if (commit) begin
        frame_queue[queue_tail] <= {
          cmt_win_stream,
          cmt_win_wseq,
          frame_beats(ctab_active_n[commit_class*9+:9], ctab_active_m[commit_class*8+:8])
        };
        queue_tail <= queue_tail + 3'd1;
      end
      if (beat_fire) begin
        beat_index <= m_axis_tlast ? 6'd0 : beat_index + 6'd1;
        if (m_axis_tlast) queue_head <= queue_head + 3'd1;
      end
      queue_level <= queue_level + 4'(commit) - 4'(beat_fire && m_axis_tlast);
    end
  end

  a_frame_shape :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_bad);

  a_frame_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 4'd5);

endmodule

bind hb_cmt hb_cmt_chk u_hb_cmt_chk (.*);
