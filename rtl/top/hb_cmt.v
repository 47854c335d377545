// Window commit. Each engine has its own lane and the context manager a fifth,
// and every lane writes its windows into four frame slots of its own buffer
// bank, so engines are read out in parallel. The context lane commits back to
// back, so its bank is two-port and the reader never waits for its writes.
// The commit effects of a window happen in one commit cycle picked round
// robin between the lanes, and an output reader sends the frames in commit
// order.
module hb_cmt (
    input wire clk,
    input wire rst_n,

    // engines
    input  wire [  7:0] eng_state,
    input  wire [255:0] eng_win,
    input  wire [ 95:0] eng_result,
    output wire [  3:0] cmt_rd_valid,
    output wire [ 43:0] cmt_rd_addr,
    input  wire [  3:0] eng_rd_data_valid,
    input  wire [255:0] eng_rd_data,
    output wire [  3:0] cmt_eng_release,

    // commits from the context manager
    input  wire        ctxc_valid,
    output wire        ctxc_ready,
    input  wire [ 3:0] ctxc_stream,
    input  wire [ 7:0] ctxc_epoch,
    input  wire [15:0] ctxc_wseq,
    input  wire [ 7:0] ctxc_erase,
    input  wire [23:0] ctxc_result,
    input  wire        ctxc_carry_done,
    input  wire        ctxc_word_valid,
    input  wire [47:0] ctxc_word,
    input  wire        ctxc_drop,

    // stream state
    input wire [ 15:0] cfg_enabled,
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [ 31:0] ctab_active_m,
    input wire [ 35:0] ctab_active_n,
    input wire [ 15:0] stream_late,

    // effects of a commit
    output wire         release_valid,
    output wire [  3:0] release_stream,
    output wire [  7:0] release_epoch,
    output wire         carry_wr_valid,
    output wire [  3:0] carry_wr_stream,
    output wire [  7:0] carry_wr_epoch,
    output wire [143:0] carry_wr_data,
    output wire [ 15:0] cmt_ref_clr,
    output wire [ 15:0] cmt_halt_set,
    output wire         cmt_done_valid,
    output wire [  3:0] cmt_done_stream,

    // counters and interrupt causes
    output wire [15:0] cnt_window_inc,
    output wire [15:0] cnt_miss_inc,
    output wire [15:0] cnt_unconv_inc,
    output wire        cmt_irq_integrity,

    // correction output
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,
    output wire [ 3:0] m_axis_tdest,

    output wire        cmt_err_valid,
    output wire [ 4:0] cmt_err_code,
    output wire [ 3:0] cmt_err_stream,
    output wire [15:0] cmt_err_detail
);
  `include "hb_defs.vh"

  localparam integer SLOT_W = 2;
  localparam integer BANK_WORDS = 256;
  localparam integer BANK_ADDR_W = 8;
  localparam integer CTX_LANE = HB_NUM_ENGINES;

  // lane buses
  wire [HB_CMT_LANES-1:0] lane_req;
  wire [HB_CMT_LANES-1:0] lane_discard;
  wire [HB_CMT_LANES-1:0] lane_dropped;
  wire [HB_CMT_LANES-1:0] lane_carry_done;
  wire [HB_CMT_LANES*HB_STREAM_W-1:0] lane_stream;
  wire [HB_CMT_LANES*HB_EPOCH_W-1:0] lane_epoch;
  wire [HB_CMT_LANES*HB_WSEQ_W-1:0] lane_wseq;
  wire [HB_CMT_LANES*HB_ROUNDS-1:0] lane_erase;
  wire [HB_CMT_LANES*HB_RESULT_W-1:0] lane_result;
  wire [HB_CMT_LANES*HB_MAX_CHECKS-1:0] lane_carry;
  wire [HB_CMT_LANES*HB_QUBIT_W-1:0] lane_n;
  wire [HB_CMT_LANES*HB_CHECK_W-1:0] lane_m;
  wire [HB_CMT_LANES*SLOT_W-1:0] lane_slot;
  wire [HB_CMT_LANES-1:0] lane_done;
  wire [HB_CMT_LANES-1:0] lane_framed;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_CMT_LANES-1:0] lane_slot_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HB_CMT_LANES-1:0] lane_frame_read;
  wire [HB_CMT_LANES-1:0] lane_wr_valid;
  wire [HB_CMT_LANES*BANK_ADDR_W-1:0] lane_wr_addr;
  wire [HB_CMT_LANES*HB_PACKED_W-1:0] lane_wr_data;

  // engine lanes
  genvar e;
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_lane
      hb_cmt_lane u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .eng_state        (eng_state[e*HB_ESTATE_W+:HB_ESTATE_W]),
          .eng_win          (eng_win[e*HB_WORD_W+:HB_WORD_W]),
          .eng_result       (eng_result[e*HB_RESULT_W+:HB_RESULT_W]),
          .lane_rd_valid    (cmt_rd_valid[e]),
          .lane_rd_addr     (cmt_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W]),
          .eng_rd_data_valid(eng_rd_data_valid[e]),
          .eng_rd_data      (eng_rd_data[e*HB_WORD_W+:HB_WORD_W]),
          .cfg_enabled      (cfg_enabled),
          .cfg_epoch        (cfg_epoch),
          .cfg_class        (cfg_class),
          .ctab_active_m    (ctab_active_m),
          .ctab_active_n    (ctab_active_n),
          .lane_wr_valid    (lane_wr_valid[e]),
          .lane_wr_addr     (lane_wr_addr[e*BANK_ADDR_W+:BANK_ADDR_W]),
          .lane_wr_data     (lane_wr_data[e*HB_PACKED_W+:HB_PACKED_W]),
          .lane_frame_read  (lane_frame_read[e]),
          .lane_slot_free   (lane_slot_free[e]),
          .lane_req         (lane_req[e]),
          .lane_discard     (lane_discard[e]),
          .lane_stream      (lane_stream[e*HB_STREAM_W+:HB_STREAM_W]),
          .lane_epoch       (lane_epoch[e*HB_EPOCH_W+:HB_EPOCH_W]),
          .lane_wseq        (lane_wseq[e*HB_WSEQ_W+:HB_WSEQ_W]),
          .lane_erase       (lane_erase[e*HB_ROUNDS+:HB_ROUNDS]),
          .lane_result      (lane_result[e*HB_RESULT_W+:HB_RESULT_W]),
          .lane_carry       (lane_carry[e*HB_MAX_CHECKS+:HB_MAX_CHECKS]),
          .lane_n           (lane_n[e*HB_QUBIT_W+:HB_QUBIT_W]),
          .lane_m           (lane_m[e*HB_CHECK_W+:HB_CHECK_W]),
          .lane_slot        (lane_slot[e*SLOT_W+:SLOT_W]),
          .lane_done        (lane_done[e]),
          .lane_framed      (lane_framed[e])
      );

      assign lane_dropped[e] = 1'b0;
      assign lane_carry_done[e] = 1'b0;
      assign cmt_eng_release[e] = lane_done[e];
    end
  endgenerate

  // context manager lane
  hb_cmt_ctxl u_ctxl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctxc_valid     (ctxc_valid),
      .ctxc_ready     (ctxc_ready),
      .ctxc_stream    (ctxc_stream),
      .ctxc_epoch     (ctxc_epoch),
      .ctxc_wseq      (ctxc_wseq),
      .ctxc_erase     (ctxc_erase),
      .ctxc_result    (ctxc_result),
      .ctxc_carry_done(ctxc_carry_done),
      .ctxc_word_valid(ctxc_word_valid),
      .ctxc_word      (ctxc_word),
      .ctxc_drop      (ctxc_drop),
      .cfg_class      (cfg_class),
      .ctab_active_m  (ctab_active_m),
      .ctab_active_n  (ctab_active_n),
      .lane_wr_valid  (lane_wr_valid[CTX_LANE]),
      .lane_wr_addr   (lane_wr_addr[CTX_LANE*BANK_ADDR_W+:BANK_ADDR_W]),
      .lane_wr_data   (lane_wr_data[CTX_LANE*HB_PACKED_W+:HB_PACKED_W]),
      .lane_frame_read(lane_frame_read[CTX_LANE]),
      .lane_slot_free (lane_slot_free[CTX_LANE]),
      .lane_req       (lane_req[CTX_LANE]),
      .lane_dropped   (lane_dropped[CTX_LANE]),
      .lane_carry_done(lane_carry_done[CTX_LANE]),
      .lane_stream    (lane_stream[CTX_LANE*HB_STREAM_W+:HB_STREAM_W]),
      .lane_epoch     (lane_epoch[CTX_LANE*HB_EPOCH_W+:HB_EPOCH_W]),
      .lane_wseq      (lane_wseq[CTX_LANE*HB_WSEQ_W+:HB_WSEQ_W]),
      .lane_erase     (lane_erase[CTX_LANE*HB_ROUNDS+:HB_ROUNDS]),
      .lane_result    (lane_result[CTX_LANE*HB_RESULT_W+:HB_RESULT_W]),
      .lane_carry     (lane_carry[CTX_LANE*HB_MAX_CHECKS+:HB_MAX_CHECKS]),
      .lane_n         (lane_n[CTX_LANE*HB_QUBIT_W+:HB_QUBIT_W]),
      .lane_m         (lane_m[CTX_LANE*HB_CHECK_W+:HB_CHECK_W]),
      .lane_slot      (lane_slot[CTX_LANE*SLOT_W+:SLOT_W]),
      .lane_done      (lane_done[CTX_LANE]),
      .lane_framed    (lane_framed[CTX_LANE])
  );

  assign lane_discard[CTX_LANE] = 1'b0;

  // commit arbiter
  wire hdr_wr_valid;
  wire [HB_CMT_LANE_W-1:0] hdr_wr_lane;
  wire [BANK_ADDR_W-1:0] hdr_wr_addr;
  wire [HB_WORD_W-1:0] hdr_wr_data;
  wire order_push;
  wire [HB_CMT_LANE_W-1:0] order_lane;
  wire [HB_QUBIT_W-1:0] order_n;
  wire [HB_CHECK_W-1:0] order_m;

  hb_cmt_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_req         (lane_req),
      .lane_discard     (lane_discard),
      .lane_dropped     (lane_dropped),
      .lane_carry_done  (lane_carry_done),
      .lane_stream      (lane_stream),
      .lane_epoch       (lane_epoch),
      .lane_wseq        (lane_wseq),
      .lane_erase       (lane_erase),
      .lane_result      (lane_result),
      .lane_carry       (lane_carry),
      .lane_n           (lane_n),
      .lane_m           (lane_m),
      .lane_slot        (lane_slot),
      .lane_done        (lane_done),
      .lane_framed      (lane_framed),
      .cfg_enabled      (cfg_enabled),
      .cfg_epoch        (cfg_epoch),
      .stream_late      (stream_late),
      .hdr_wr_valid     (hdr_wr_valid),
      .hdr_wr_lane      (hdr_wr_lane),
      .hdr_wr_addr      (hdr_wr_addr),
      .hdr_wr_data      (hdr_wr_data),
      .order_push       (order_push),
      .order_lane       (order_lane),
      .order_n          (order_n),
      .order_m          (order_m),
      .release_valid    (release_valid),
      .release_stream   (release_stream),
      .release_epoch    (release_epoch),
      .carry_wr_valid   (carry_wr_valid),
      .carry_wr_stream  (carry_wr_stream),
      .carry_wr_epoch   (carry_wr_epoch),
      .carry_wr_data    (carry_wr_data),
      .cmt_ref_clr      (cmt_ref_clr),
      .cmt_halt_set     (cmt_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .cnt_window_inc   (cnt_window_inc),
      .cnt_miss_inc     (cnt_miss_inc),
      .cnt_unconv_inc   (cnt_unconv_inc),
      .cmt_irq_integrity(cmt_irq_integrity),
      .cmt_err_valid    (cmt_err_valid),
      .cmt_err_code     (cmt_err_code),
      .cmt_err_stream   (cmt_err_stream),
      .cmt_err_detail   (cmt_err_detail)
  );

  // output-buffer banks
  wire [HB_CMT_LANES-1:0] bank_busy;
  wire rd_valid;
  wire [HB_CMT_LANE_W-1:0] rd_lane;
  wire [BANK_ADDR_W-1:0] rd_addr;
  wire [HB_CMT_LANES*HB_WORD_W-1:0] bank_rdata_q;

  genvar l;
  generate
    for (l = 0; l < HB_CMT_LANES; l = l + 1) begin : g_bank
      wire lane_wr = lane_wr_valid[l];
      wire hdr_wr = hdr_wr_valid && (hdr_wr_lane == l);
      wire rd = rd_valid && (rd_lane == l);
      wire [BANK_ADDR_W-1:0] lane_addr = lane_wr_addr[l*BANK_ADDR_W+:BANK_ADDR_W];
      wire [HB_WORD_W-1:0] lane_data = {
        {(HB_WORD_W - HB_PACKED_W) {1'b0}}, lane_wr_data[l*HB_PACKED_W+:HB_PACKED_W]
      };
      wire bank_we = lane_wr || hdr_wr;
      wire [BANK_ADDR_W-1:0] bank_wr_addr = lane_wr ? lane_addr : hdr_wr_addr;
      wire [HB_WORD_W-1:0] bank_wdata = lane_wr ? lane_data : hdr_wr_data;
      wire [HB_WORD_W-1:0] bank_rdata;
      reg bank_rd_s1;
      reg [HB_WORD_W-1:0] bank_rdata_s2;

      if (l == CTX_LANE) begin : g_two_port
        // The macro does not order a read and a write of one address. The
        // lane writes only a slot that holds no unread frame, so the reader
        // never reads where it writes.
        assign bank_busy[l] = 1'b0;

        hb_ram_2p #(
            .WORDS (BANK_WORDS),
            .WIDTH (HB_WORD_W),
            .ADDR_W(BANK_ADDR_W)
        ) u_obuf (
            .clk         (clk),
            .ram_wr_en   (bank_we),
            .ram_wr_addr (bank_wr_addr),
            .ram_wr_data (bank_wdata),
            .ram_wr_bmask({HB_WORD_W{1'b1}}),
            .ram_rd_en   (rd),
            .ram_rd_addr (rd_addr),
            .ram_rd_data (bank_rdata)
        );
      end else begin : g_one_port
        wire bank_en = bank_we || rd;
        wire [BANK_ADDR_W-1:0] bank_addr = bank_we ? bank_wr_addr : rd_addr;

        assign bank_busy[l] = bank_we;

        hb_ram_1p #(
            .WORDS (BANK_WORDS),
            .WIDTH (HB_WORD_W),
            .ADDR_W(BANK_ADDR_W)
        ) u_obuf (
            .clk      (clk),
            .ram_en   (bank_en),
            .ram_we   (bank_we),
            .ram_addr (bank_addr),
            .ram_wdata(bank_wdata),
            .ram_bmask({HB_WORD_W{1'b1}}),
            .ram_rdata(bank_rdata)
        );
      end

      // registered macro output
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_rd_s1 <= 1'b0;
        end else begin
          bank_rd_s1 <= rd;
        end
      end

      always @(posedge clk) begin
        if (bank_rd_s1) begin
          bank_rdata_s2 <= bank_rdata;
        end
      end

      assign bank_rdata_q[l*HB_WORD_W+:HB_WORD_W] = bank_rdata_s2;
    end
  endgenerate

  // output reader
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_full;
  wire out_push;
  wire out_pop;
  wire out_full;
  wire out_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  hb_cmt_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_push     (order_push),
      .order_lane     (order_lane),
      .order_n        (order_n),
      .order_m        (order_m),
      .bank_busy      (bank_busy),
      .rd_valid       (rd_valid),
      .rd_lane        (rd_lane),
      .rd_addr        (rd_addr),
      .bank_rdata_q   (bank_rdata_q),
      .lane_frame_read(lane_frame_read),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .order_full     (order_full),
      .out_push       (out_push),
      .out_pop        (out_pop),
      .out_full       (out_full),
      .out_empty      (out_empty)
  );

endmodule
