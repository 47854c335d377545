// Output reader. Committed frames are queued in commit order. The reader reads
// the head frame's header and 36 packed words from its lane's bank into one of
// two expansion buffers, while the other buffer sends its frame beat by beat
// through a small prefetch FIFO, so the beats of a frame leave at full rate.
// Lane writes have priority on an engine lane's bank, and a read they displace
// is retried. The context lane's bank has a read port of its own.
module hb_cmt_out (
    input wire clk,
    input wire rst_n,

    // frames in commit order
    input wire       order_push,
    input wire [2:0] order_lane,
    input wire [8:0] order_n,
    input wire [7:0] order_m,

    // bank reads
    input  wire [  4:0] bank_busy,
    output wire         rd_valid,
    output wire [  2:0] rd_lane,
    output wire [  7:0] rd_addr,
    input  wire [319:0] bank_rdata_q,
    output wire [  4:0] lane_frame_read,

    // correction output
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,
    output wire [ 3:0] m_axis_tdest,

    // seen by the bound checker
    output wire order_full,
    output wire out_push,
    output wire out_pop,
    output wire out_full,
    output wire out_empty
);
  `include "hb_defs.vh"

  localparam integer SLOT_W = 2;
  localparam integer WORD_W = 6;
  localparam integer QUAD_W = 7;
  localparam [WORD_W-1:0] LAST_WORD = 6'd36;
  localparam integer BUFFERS = 2;
  localparam integer ORDER_W = HB_CMT_LANE_W + HB_QUBIT_W + HB_CHECK_W;
  localparam integer ORDER_DEPTH = HB_CMT_LANES * HB_CMT_SLOTS;
  localparam integer ORDER_ADDR_W = 5;
  localparam integer OUT_W = HB_WORD_W + HB_STREAM_W + 1;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer BEATS_W = 3;

  // commit order
  wire order_empty;
  wire order_pop;
  wire [ORDER_W-1:0] order_head;
  // level unused, room for every slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ORDER_ADDR_W:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hb_fifo #(
      .WIDTH (ORDER_W),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (order_push),
      .fifo_wdata({order_lane, order_n, order_m}),
      .fifo_pop  (order_pop),
      .fifo_rdata(order_head),
      .fifo_empty(order_empty),
      .fifo_full (order_full),
      .fifo_count(order_count)
  );

  wire [HB_CMT_LANE_W-1:0] head_lane = order_head[ORDER_W-1-:HB_CMT_LANE_W];
  wire [HB_QUBIT_W-1:0] head_n = order_head[HB_CHECK_W+:HB_QUBIT_W];
  wire [HB_CHECK_W-1:0] head_m = order_head[0+:HB_CHECK_W];

  // buffer ownership
  reg [BUFFERS-1:0] out_buf_full;
  reg out_fill_sel;
  reg out_send_sel;

  // fill, yielding to lane writes
  reg out_filling;
  reg [HB_CMT_LANE_W-1:0] out_fill_lane;
  reg [SLOT_W-1:0] out_fill_slot;
  reg [WORD_W-1:0] out_fill_word;
  reg [HB_QUBIT_W-1:0] out_fill_n;
  reg [HB_CHECK_W-1:0] out_fill_m;
  reg [HB_CMT_LANES*SLOT_W-1:0] out_rd_slot;
  reg out_fill_busy;

  assign order_pop = !out_fill_busy && !order_empty && !out_buf_full[out_fill_sel];
  wire issue = out_filling && !bank_busy[out_fill_lane];
  wire issue_last = issue && (out_fill_word == LAST_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_filling   <= 1'b0;
      out_fill_lane <= {HB_CMT_LANE_W{1'b0}};
      out_fill_slot <= {SLOT_W{1'b0}};
      out_fill_word <= {WORD_W{1'b0}};
      out_fill_n    <= {HB_QUBIT_W{1'b0}};
      out_fill_m    <= {HB_CHECK_W{1'b0}};
      out_rd_slot   <= {(HB_CMT_LANES * SLOT_W) {1'b0}};
    end else begin
      if (order_pop) begin
        out_filling   <= 1'b1;
        out_fill_lane <= head_lane;
        out_fill_slot <= out_rd_slot[head_lane*SLOT_W+:SLOT_W];
        out_fill_word <= {WORD_W{1'b0}};
        out_fill_n    <= head_n;
        out_fill_m    <= head_m;
      end else if (issue) begin
        out_fill_word <= out_fill_word + 1'b1;
        if (issue_last) begin
          out_filling <= 1'b0;
          out_rd_slot[out_fill_lane*SLOT_W+:SLOT_W] <=
              out_rd_slot[out_fill_lane*SLOT_W+:SLOT_W] + 1'b1;
        end
      end
    end
  end

  assign rd_valid = issue;
  assign rd_lane = out_fill_lane;
  assign rd_addr = {out_fill_slot, out_fill_word};

  // The slot is free once its last word has been read.
  assign lane_frame_read = issue_last ?
      ({{(HB_CMT_LANES - 1) {1'b0}}, 1'b1} << out_fill_lane) : {HB_CMT_LANES{1'b0}};

  // read pipeline
  reg out_rd_valid_s1;
  reg [HB_CMT_LANE_W-1:0] out_rd_lane_s1;
  reg [WORD_W-1:0] out_rd_word_s1;
  reg out_rd_valid_s2;
  reg [HB_CMT_LANE_W-1:0] out_rd_lane_s2;
  reg [WORD_W-1:0] out_rd_word_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd_valid_s1 <= 1'b0;
      out_rd_lane_s1  <= {HB_CMT_LANE_W{1'b0}};
      out_rd_word_s1  <= {WORD_W{1'b0}};
      out_rd_valid_s2 <= 1'b0;
      out_rd_lane_s2  <= {HB_CMT_LANE_W{1'b0}};
      out_rd_word_s2  <= {WORD_W{1'b0}};
    end else begin
      out_rd_valid_s1 <= issue;
      out_rd_lane_s1  <= out_fill_lane;
      out_rd_word_s1  <= out_fill_word;
      out_rd_valid_s2 <= out_rd_valid_s1;
      out_rd_lane_s2  <= out_rd_lane_s1;
      out_rd_word_s2  <= out_rd_word_s1;
    end
  end

  wire [HB_WORD_W-1:0] rd_data_s2 = bank_rdata_q[out_rd_lane_s2*HB_WORD_W+:HB_WORD_W];

  // expansion write decode
  reg out_wr_valid_s3;
  reg out_wr_header_s3;
  reg out_wr_last_s3;
  reg [WORD_W-1:0] out_wr_b_s3;
  reg [QUAD_W-1:0] out_wr_right_s3;
  reg out_wr_data_real_s3;
  reg out_wr_meas_real_s3;
  reg [HB_WORD_W-1:0] out_wr_data_s3;

  wire [WORD_W-1:0] b_s2 = out_rd_word_s2 - 1'b1;
  wire [WORD_W-1:0] half_n_quads = out_fill_n[HB_QUBIT_W-1:3];
  wire [WORD_W-1:0] m_quads = out_fill_m[HB_CHECK_W-1:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_valid_s3     <= 1'b0;
      out_wr_header_s3    <= 1'b0;
      out_wr_last_s3      <= 1'b0;
      out_wr_b_s3         <= {WORD_W{1'b0}};
      out_wr_right_s3     <= {QUAD_W{1'b0}};
      out_wr_data_real_s3 <= 1'b0;
      out_wr_meas_real_s3 <= 1'b0;
    end else begin
      out_wr_valid_s3     <= out_rd_valid_s2;
      out_wr_header_s3    <= out_rd_valid_s2 && (out_rd_word_s2 == {WORD_W{1'b0}});
      out_wr_last_s3      <= out_rd_valid_s2 && (out_rd_word_s2 == LAST_WORD);
      out_wr_b_s3         <= b_s2;
      out_wr_right_s3     <= {1'b0, half_n_quads} + {1'b0, b_s2};
      out_wr_data_real_s3 <= (out_rd_word_s2 != {WORD_W{1'b0}}) && (b_s2 < half_n_quads);
      out_wr_meas_real_s3 <= (out_rd_word_s2 != {WORD_W{1'b0}}) && (b_s2 < m_quads);
    end
  end

  always @(posedge clk) begin
    if (out_rd_valid_s2) begin
      out_wr_data_s3 <= rd_data_s2;
    end
  end

  // sizes and header per buffer
  // The fill's n and m hold until its last word is written, because the next
  // pop waits for the fill to end.
  reg [HB_WORD_W-1:0] out_buf_header[0:BUFFERS-1];
  reg [HB_QUBIT_W-1:0] out_buf_n[0:BUFFERS-1];
  reg [HB_CHECK_W-1:0] out_buf_m[0:BUFFERS-1];

  always @(posedge clk) begin
    if (out_wr_header_s3) begin
      out_buf_header[out_fill_sel] <= out_wr_data_s3;
      out_buf_n[out_fill_sel]      <= out_fill_n;
      out_buf_m[out_fill_sel]      <= out_fill_m;
    end
  end

  // beat sequence
  reg out_sending;
  reg out_seq_header;
  reg [1:0] out_seq_round;
  reg out_seq_meas;
  reg [2:0] out_seq_word;

  wire [HB_QUBIT_W-1:0] send_n = out_buf_n[out_send_sel];
  wire [HB_CHECK_W-1:0] send_m = out_buf_m[out_send_sel];
  wire [BEATS_W-1:0] data_beats = send_n[8:6] + {2'd0, (send_n[5:0] != 6'd0)};
  wire [BEATS_W-1:0] meas_beats = {1'b0, send_m[7:6]} + {2'd0, (send_m[5:0] != 6'd0)};

  wire [OUT_ADDR_W:0] out_count;
  reg out_beat_valid_s1;
  wire [OUT_ADDR_W+1:0] out_committed = {1'b0, out_count} + {3'd0, out_beat_valid_s1};
  wire beat_issue = out_sending && (out_committed < OUT_DEPTH[OUT_ADDR_W+1:0]);
  wire word_end = out_seq_meas ? (out_seq_word + 1'b1 == meas_beats) :
      (out_seq_word + 1'b1 == data_beats);
  wire seq_last = !out_seq_header && out_seq_meas && word_end &&
      (out_seq_round == HB_COMMIT_ROUNDS[1:0] - 1'b1);
  wire fill_done = out_wr_last_s3;
  wire send_done = beat_issue && seq_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_buf_full   <= {BUFFERS{1'b0}};
      out_fill_sel   <= 1'b0;
      out_fill_busy  <= 1'b0;
      out_send_sel   <= 1'b0;
      out_sending    <= 1'b0;
      out_seq_header <= 1'b1;
      out_seq_round  <= 2'd0;
      out_seq_meas   <= 1'b0;
      out_seq_word   <= 3'd0;
    end else begin
      if (order_pop) begin
        out_fill_busy <= 1'b1;
      end else if (fill_done) begin
        out_fill_busy <= 1'b0;
        out_fill_sel  <= !out_fill_sel;
      end
      if (fill_done) begin
        out_buf_full[out_fill_sel] <= 1'b1;
      end
      if (send_done) begin
        out_buf_full[out_send_sel] <= 1'b0;
        out_send_sel <= !out_send_sel;
        out_sending <= 1'b0;
      end else if (!out_sending && out_buf_full[out_send_sel]) begin
        out_sending <= 1'b1;
      end
      if (beat_issue) begin
        if (out_seq_header) begin
          out_seq_header <= 1'b0;
        end else if (word_end) begin
          out_seq_word <= 3'd0;
          out_seq_meas <= !out_seq_meas;
          if (out_seq_meas) begin
            out_seq_round  <= out_seq_round + 1'b1;
            out_seq_header <= seq_last;
          end
        end else begin
          out_seq_word <= out_seq_word + 1'b1;
        end
      end
    end
  end

  // expansion buffers
  wire [HB_WORD_W-1:0] slice[0:BUFFERS-1];

  genvar k;
  generate
    for (k = 0; k < BUFFERS; k = k + 1) begin : g_buf
      hb_cmt_frame u_frame (
          .clk               (clk),
          .frame_wr_valid    (out_wr_valid_s3 && !out_wr_header_s3 && (out_fill_sel == k)),
          .frame_wr_b        (out_wr_b_s3),
          .frame_wr_right    (out_wr_right_s3),
          .frame_wr_data_real(out_wr_data_real_s3),
          .frame_wr_meas_real(out_wr_meas_real_s3),
          .frame_wr_word     (out_wr_data_s3[HB_PACKED_W-1:0]),
          .frame_sel_round   (out_seq_round),
          .frame_sel_meas    (out_seq_meas),
          .frame_sel_word    (out_seq_word),
          .frame_slice       (slice[k])
      );
    end
  endgenerate

  // zero at or above n or m
  wire [ HB_QUBIT_W:0] limit = out_seq_meas ? {2'b00, send_m} : {1'b0, send_n};
  wire [ HB_QUBIT_W:0] word_base = {1'b0, out_seq_word, 6'd0};
  wire [ HB_QUBIT_W:0] slice_bits = limit - word_base;
  reg  [HB_WORD_W-1:0] slice_mask;

  always @(*) begin
    if (limit <= word_base) begin
      slice_mask = {HB_WORD_W{1'b0}};
    end else if (slice_bits >= 10'd64) begin
      slice_mask = {HB_WORD_W{1'b1}};
    end else begin
      slice_mask = ~({HB_WORD_W{1'b1}} << slice_bits[5:0]);
    end
  end

  wire [HB_WORD_W-1:0] send_header = out_buf_header[out_send_sel];
  wire [HB_WORD_W-1:0] beat_data = out_seq_header ? send_header : slice[out_send_sel] & slice_mask;

  reg out_beat_last_s1;
  reg [HB_STREAM_W-1:0] out_beat_dest_s1;
  reg [HB_WORD_W-1:0] out_beat_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_valid_s1 <= 1'b0;
      out_beat_last_s1  <= 1'b0;
      out_beat_dest_s1  <= {HB_STREAM_W{1'b0}};
    end else begin
      out_beat_valid_s1 <= beat_issue;
      out_beat_last_s1  <= seq_last;
      out_beat_dest_s1  <= send_header[HB_FRM_STREAM_LSB+:HB_STREAM_W];
    end
  end

  always @(posedge clk) begin
    if (beat_issue) begin
      out_beat_data_s1 <= beat_data;
    end
  end

  // prefetch FIFO
  wire [OUT_W-1:0] out_head;

  assign out_push = out_beat_valid_s1;
  assign out_pop  = m_axis_tvalid && m_axis_tready;

  hb_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (out_push),
      .fifo_wdata({out_beat_last_s1, out_beat_dest_s1, out_beat_data_s1}),
      .fifo_pop  (out_pop),
      .fifo_rdata(out_head),
      .fifo_empty(out_empty),
      .fifo_full (out_full),
      .fifo_count(out_count)
  );

  assign m_axis_tvalid = !out_empty;
  assign m_axis_tdata  = out_head[HB_WORD_W-1:0];
  assign m_axis_tdest  = out_head[HB_WORD_W+:HB_STREAM_W];
  assign m_axis_tlast  = out_head[OUT_W-1];

endmodule
