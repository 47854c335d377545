// Bound checker of hb_cmt
module hb_cmt_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] eng_state,
    input logic [  3:0] cmt_rd_valid,
    input logic [  3:0] eng_rd_data_valid,
    input logic [  3:0] cmt_eng_release,
    input logic         ctxc_valid,
    input logic         ctxc_ready,
    input logic [  3:0] ctxc_stream,
    input logic [  7:0] ctxc_epoch,
    input logic [ 15:0] ctxc_wseq,
    input logic         ctxc_word_valid,
    input logic         ctxc_drop,
    input logic [ 15:0] cfg_enabled,
    input logic [127:0] cfg_epoch,
    input logic [ 31:0] cfg_class,
    input logic [ 31:0] ctab_active_m,
    input logic [ 35:0] ctab_active_n,
    input logic         release_valid,
    input logic         carry_wr_valid,
    input logic [ 15:0] cmt_halt_set,
    input logic [ 15:0] cnt_window_inc,
    input logic [ 15:0] cnt_miss_inc,
    input logic [ 15:0] stream_late,
    input logic         cmt_err_valid,
    input logic [  4:0] cmt_err_code,
    input logic [  3:0] cmt_err_stream,
    input logic [  3:0] release_stream,
    input logic [  7:0] release_epoch,
    input logic         cmt_done_valid,
    input logic [ 15:0] cmt_err_detail,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [ 63:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic [  3:0] m_axis_tdest,
    input logic [  4:0] lane_req,
    input logic [  4:0] lane_done,
    input logic [  4:0] lane_framed,
    input logic [  4:0] lane_slot_free,
    input logic [  4:0] lane_wr_valid,
    input logic [ 39:0] lane_wr_addr,
    input logic         hdr_wr_valid,
    input logic [  2:0] hdr_wr_lane,
    input logic [  7:0] hdr_wr_addr,
    input logic [ 63:0] hdr_wr_data,
    input logic         rd_valid,
    input logic [  2:0] rd_lane,
    input logic [  7:0] rd_addr,
    input logic         order_push,
    input logic         order_full,
    input logic         out_push,
    input logic         out_pop,
    input logic         out_full,
    input logic         out_empty
);

  localparam logic [1:0] ESTATE_DONE = 2'd2;
  localparam int EACC_RD_LAT = 3;
  localparam int HANDOVER_MAX = 64;
  localparam int PACKED_WORDS = 36;
  localparam logic [5:0] LAST_WORD = 6'd36;
  localparam int CTX_LANE = 4;
  localparam int DROP_RETIRE_MAX = 8;
  localparam int LATE_BIT = 50;
  localparam int TRUNC_BIT = 51;
  localparam logic [4:0] ERR_DEADLINE = 5'd15;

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

  // order queue and prefetch FIFO
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(order_push && order_full));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_push && out_full));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_pop && out_empty));

  // one window per cycle, only when asked
  a_done_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_done));

  a_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_done & ~lane_req) == 5'd0);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_done_valid == (lane_done != 5'd0));

  // lane writes never meet the header
  for (genvar l = 0; l < 5; l++) begin : g_bank
    a_bank_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(lane_wr_valid[l] && hdr_wr_valid && (hdr_wr_lane == l)));
  end

  // The context lane's bank is two-port. The reader takes a frame of it in
  // 37 reads back to back, and never reads the slot that the lane or the
  // header writes in that cycle, whose address the macro would not order.
  logic       ctx_read;
  logic       ctx_write;
  logic [1:0] ctx_write_slot;

  assign ctx_read = rd_valid && (rd_lane == 3'(CTX_LANE));
  assign ctx_write = lane_wr_valid[CTX_LANE] || (hdr_wr_valid && (hdr_wr_lane == 3'(CTX_LANE)));
  assign ctx_write_slot = lane_wr_valid[CTX_LANE] ? lane_wr_addr[CTX_LANE*8+6+:2] : hdr_wr_addr[7:6];

  logic       ctx_read_due;
  logic [7:0] ctx_read_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_read_due  <= 1'b0;
      ctx_read_next <= 8'd0;
    end else begin
      ctx_read_due  <= ctx_read && (rd_addr[5:0] != LAST_WORD);
      ctx_read_next <= rd_addr + 8'd1;
    end
  end

  a_ctx_read_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_read_due |-> ctx_read && (rd_addr == ctx_read_next));

  a_ctx_read_other_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_read && ctx_write |-> ctx_write_slot != rd_addr[7:6]);

  // engine reads only while done
  for (genvar e = 0; e < 4; e++) begin : g_engine
    a_read_done_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmt_rd_valid[e] |-> eng_state[e*2+:2] == ESTATE_DONE);

    a_read_returns :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmt_rd_valid[e] |-> ##EACC_RD_LAT eng_rd_data_valid[e]);

    a_release_done_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmt_eng_release[e] |-> eng_state[e*2+:2] == ESTATE_DONE);
  end

  // Hand-over bound: while the lane's bank has a free slot when its engine
  // reports done, the window leaves within 64 cycles.
  logic [1:0] state_before[4];
  logic       waiting     [4];
  logic       slot_at_done[4];
  logic [7:0] wait_cycles [4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 4; e++) begin
        state_before[e] <= 2'd0;
        waiting[e]      <= 1'b0;
        slot_at_done[e] <= 1'b0;
        wait_cycles[e]  <= 8'd0;
      end
    end else begin
      for (int e = 0; e < 4; e++) begin
        state_before[e] <= eng_state[e*2+:2];
        if (lane_done[e]) begin
          waiting[e] <= 1'b0;
        end else if (!waiting[e] && (eng_state[e*2+:2] == ESTATE_DONE) &&
                     (state_before[e] != ESTATE_DONE)) begin
          waiting[e]      <= 1'b1;
          slot_at_done[e] <= lane_slot_free[e];
          wait_cycles[e]  <= 8'd1;
        end else if (waiting[e] && (wait_cycles[e] != 8'hFF)) begin
          wait_cycles[e] <= wait_cycles[e] + 8'd1;
        end
      end
    end
  end

  for (genvar e = 0; e < 4; e++) begin : g_handover
    a_handover_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[e] && slot_at_done[e] |-> wait_cycles[e] <= 8'(HANDOVER_MAX));
  end

  // context manager hand-over: valid held, a free slot behind every ready,
  // and exactly 36 words after each transfer
  a_ctxc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_valid && !ctxc_ready |=> ctxc_valid);

  a_ctxc_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_valid && !ctxc_ready |=> $stable(
      ctxc_stream
  ) && $stable(
      ctxc_epoch
  ) && $stable(
      ctxc_wseq
  ));

  a_ctxc_ready_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_ready |-> lane_slot_free[4]);

  logic [5:0] ctxc_words_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctxc_words_due <= 6'd0;
    else if (ctxc_valid && ctxc_ready) ctxc_words_due <= 6'(PACKED_WORDS);
    else if (ctxc_word_valid && (ctxc_words_due != 6'd0)) ctxc_words_due <= ctxc_words_due - 6'd1;
  end

  a_ctxc_word_due :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_word_valid |-> ctxc_words_due != 6'd0);

  // Drops come only for a window the context lane holds, up to its commit
  // cycle. A dropped window never becomes a frame, and its commit cycle only
  // releases the reference.
  logic       ctxc_held;
  logic       ctxc_drop_seen;
  logic [3:0] drop_wait;
  logic       dropped_now;

  assign dropped_now = ctxc_drop_seen || ctxc_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctxc_held      <= 1'b0;
      ctxc_drop_seen <= 1'b0;
      drop_wait      <= 4'd0;
    end else begin
      if (ctxc_valid && ctxc_ready) begin
        ctxc_held      <= 1'b1;
        ctxc_drop_seen <= 1'b0;
      end else begin
        if (lane_done[CTX_LANE]) ctxc_held <= 1'b0;
        if (ctxc_drop) ctxc_drop_seen <= 1'b1;
      end
      if (lane_done[CTX_LANE]) drop_wait <= 4'd0;
      else if (dropped_now && ctxc_held && (drop_wait != 4'hF)) drop_wait <= drop_wait + 4'd1;
    end
  end

  a_drop_held_window :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_drop |-> ctxc_held);

  a_drop_never_framed :
  assert property (@(posedge clk) disable iff (!rst_n) lane_framed[CTX_LANE] |-> !dropped_now);

  a_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_done[CTX_LANE] && dropped_now |-> !release_valid && !carry_wr_valid &&
      (cnt_window_inc == 16'd0) && (cmt_halt_set == 16'd0) && !cmt_err_valid);

  a_drop_retired :
  assert property (@(posedge clk) disable iff (!rst_n) drop_wait <= 4'(DROP_RETIRE_MAX));

  // after a drop the context manager may cut the words short
  a_ctxc_words_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid && ctxc_ready |-> (ctxc_words_due == 6'd0) || ctxc_drop_seen);

  // enabled stream, own epoch
  a_commit_stream_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> cfg_enabled[release_stream] &&
      (cfg_epoch[release_stream*8+:8] == release_epoch));

  // Late flag and misses. The late flag is the scheduler's view of the
  // commit cycle against the deadline, and a miss is a late or a truncated
  // window, counted once, logged as DEADLINE and nothing else.
  logic commit_miss;

  assign commit_miss = hdr_wr_data[LATE_BIT] || hdr_wr_data[TRUNC_BIT];

  a_header_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_wr_valid == release_valid);

  a_late_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> hdr_wr_data[LATE_BIT] == stream_late[release_stream]);

  a_miss_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_miss_inc == ((release_valid && commit_miss) ? (16'd1 << release_stream) : 16'd0));

  a_miss_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (cmt_err_valid == commit_miss) &&
      (!commit_miss || (cmt_err_code == ERR_DEADLINE && cmt_err_stream == release_stream &&
                        cmt_err_detail == hdr_wr_data[31:16])));

  // window order per stream
  logic        seen             [16];
  logic [ 7:0] seen_epoch       [16];
  logic [15:0] seen_wseq        [16];
  logic [15:0] wseq_step;
  logic        commit_order_bad;

  assign wseq_step = cmt_err_detail - seen_wseq[release_stream];
  assign commit_order_bad = release_valid && seen[release_stream] &&
      (seen_epoch[release_stream] == release_epoch) && ((wseq_step == 16'd0) || wseq_step[15]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) begin
        seen[s]       <= 1'b0;
        seen_epoch[s] <= 8'd0;
        seen_wseq[s]  <= 16'd0;
      end
    end else if (release_valid) begin
      seen[release_stream]       <= 1'b1;
      seen_epoch[release_stream] <= release_epoch;
      seen_wseq[release_stream]  <= cmt_err_detail;
    end
  end

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_order_bad);

  // Frames leave in commit order with the beat count of their class. Up to
  // 20 frames wait in the slots, two in the expansion buffers and the tail
  // of one more in the prefetch FIFO.
  localparam int QUEUE_DEPTH = 32;
  localparam int FRAMES_MAX = 23;

  function automatic logic [5:0] frame_beats(input logic [8:0] n, input logic [7:0] m);
    logic [3:0] data_beats;
    logic [3:0] meas_beats;
    data_beats = 4'((n + 9'd63) >> 6);
    meas_beats = 4'(({1'b0, m} + 9'd63) >> 6);
    return 6'(1 + 4 * (int'(data_beats) + int'(meas_beats)));
  endfunction

  logic [ 1:0] commit_class;
  logic [25:0] frame_queue    [QUEUE_DEPTH];
  logic [ 4:0] queue_head;
  logic [ 4:0] queue_tail;
  logic [ 5:0] queue_level;
  logic [ 5:0] beat_index;
  logic [25:0] frame_expected;
  logic        frame_bad;
  logic        beat_fire;

  assign commit_class = cfg_class[release_stream*2+:2];
  assign beat_fire = m_axis_tvalid && m_axis_tready;
  assign frame_expected = frame_queue[queue_head];

  always_comb begin
    frame_bad = 1'b0;
    if (beat_fire) begin
      if (queue_level == 6'd0) frame_bad = 1'b1;
      else if (m_axis_tdest != frame_expected[25:22]) frame_bad = 1'b1;
      else if (m_axis_tlast != (beat_index == frame_expected[5:0] - 6'd1)) frame_bad = 1'b1;
      else if ((beat_index == 6'd0) && ((m_axis_tdata[3:0] != frame_expected[25:22]) ||
                                         (m_axis_tdata[31:16] != frame_expected[21:6])))
        frame_bad = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= 5'd0;
      queue_tail  <= 5'd0;
      queue_level <= 6'd0;
      beat_index  <= 6'd0;
    end else begin
      if (release_valid) begin
        frame_queue[queue_tail] <= {
          release_stream,
          cmt_err_detail,
          frame_beats(ctab_active_n[commit_class*9+:9], ctab_active_m[commit_class*8+:8])
        };
        queue_tail <= queue_tail + 5'd1;
      end
      if (beat_fire) begin
        beat_index <= m_axis_tlast ? 6'd0 : beat_index + 6'd1;
        if (m_axis_tlast) queue_head <= queue_head + 5'd1;
      end
      queue_level <= queue_level + 6'(release_valid) - 6'(beat_fire && m_axis_tlast);
    end
  end

  a_frame_shape :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_bad);

  a_frame_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 6'(FRAMES_MAX));

endmodule

bind hb_cmt hb_cmt_chk u_hb_cmt_chk (.*);
