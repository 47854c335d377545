// Window commit. The lowest finished engine is either retired without a frame
// (integrity error, disabled stream, old epoch) or, once an output buffer slot
// is free, read out into the frame buffer and written into the slot as a frame.
// The header is written last, in the cycle that commits the window together
// with its carry and ring rounds, and the stream is checked again there so that
// a disable during the readout still retires the window. A separate reader
// streams committed slots in order through a small prefetch FIFO onto m_axis,
// and has priority on the buffer SRAM so that a frame never stalls mid-way.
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

  localparam integer WIN_W = 64;
  localparam integer BEAT_W = 6;
  localparam integer SLOT_W = 2;
  localparam integer SLOTS = 4;
  localparam integer LEVEL_W = 3;
  localparam integer WORDS_W = 7;
  localparam [WORDS_W-1:0] DEC_WORDS = 7'd72;
  localparam integer OUT_W = HB_WORD_W + HB_STREAM_W + 1;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CHECK = 3'd1;
  localparam [STATE_W-1:0] ST_DISCARD = 3'd2;
  localparam [STATE_W-1:0] ST_READ = 3'd3;
  localparam [STATE_W-1:0] ST_WRITE = 3'd4;
  localparam [STATE_W-1:0] ST_FINISH = 3'd5;

  reg [STATE_W-1:0] cmt_state;
  reg [HB_ENGINE_W-1:0] cmt_eng;
  reg [HB_NUM_ENGINES-1:0] cmt_hold;
  reg [HB_STREAM_W-1:0] cmt_win_stream;
  reg [HB_EPOCH_W-1:0] cmt_win_epoch;
  reg [HB_WSEQ_W-1:0] cmt_win_wseq;
  reg [HB_ROUNDS-1:0] cmt_win_erase;
  reg [HB_RESULT_W-1:0] cmt_result;
  reg [HB_QUBIT_W-1:0] cmt_n;
  reg [HB_CHECK_W-1:0] cmt_m;
  reg [3:0] cmt_data_beats;
  reg [2:0] cmt_meas_beats;
  reg [BEAT_W-1:0] cmt_last_beat;
  reg cmt_disc_ref_clr;
  reg cmt_disc_err;
  reg [HB_ERR_CODE_W-1:0] cmt_disc_code;

  wire    [HB_NUM_STREAMS-1:0] win_stream_bit = {{(HB_NUM_STREAMS - 1) {1'b0}}, 1'b1} << cmt_win_stream;
  wire [HB_NUM_ENGINES-1:0] cmt_eng_bit = {{(HB_NUM_ENGINES - 1) {1'b0}}, 1'b1} << cmt_eng;

  // Lowest finished engine. The engine released in the previous cycle is
  // skipped once in case its state still reads DONE.
  reg pick_valid;
  reg [HB_ENGINE_W-1:0] pick_eng;
  integer e;

  always @(*) begin
    pick_valid = 1'b0;
    pick_eng   = {HB_ENGINE_W{1'b0}};
    for (e = HB_NUM_ENGINES - 1; e >= 0; e = e - 1) begin
      if ((eng_state[e*HB_ESTATE_W+:HB_ESTATE_W] == HB_ESTATE_DONE) && !cmt_hold[e]) begin
        pick_valid = 1'b1;
        pick_eng   = e[HB_ENGINE_W-1:0];
      end
    end
  end

  // retire or commit
  wire stream_enabled = cfg_enabled[cmt_win_stream];
  wire epoch_ok = (cfg_epoch[cmt_win_stream*HB_EPOCH_W+:HB_EPOCH_W] == cmt_win_epoch);
  wire integrity = cmt_result[HB_RES_INTEGRITY_BIT];
  wire stream_ok = stream_enabled && epoch_ok;
  wire discard = integrity || !stream_ok;
  wire late = stream_late[cmt_win_stream];
  wire [HB_CLASS_W-1:0] win_class = cfg_class[cmt_win_stream*HB_CLASS_W+:HB_CLASS_W];
  wire [HB_QUBIT_W-1:0] class_n = ctab_active_n[win_class*HB_QUBIT_W+:HB_QUBIT_W];
  wire [HB_CHECK_W-1:0] class_m = ctab_active_m[win_class*HB_CHECK_W+:HB_CHECK_W];
  wire [3:0] class_data_beats = {1'b0, class_n[8:6]} + {3'd0, (class_n[5:0] != 6'd0)};
  wire [2:0] class_meas_beats = {1'b0, class_m[7:6]} + {2'd0, (class_m[5:0] != 6'd0)};
  wire [3:0] class_round_beats = class_data_beats + {1'b0, class_meas_beats};

  // output buffer slots
  reg [LEVEL_W-1:0] cmt_slots_used;
  reg [LEVEL_W-1:0] cmt_slots_ready;
  reg [SLOT_W-1:0] cmt_wr_slot;
  reg [SLOT_W-1:0] cmt_rd_slot;
  wire slot_free = (cmt_slots_used != SLOTS[LEVEL_W-1:0]);

  // decision word reads and capture
  reg [WORDS_W-1:0] cmt_issue_count;
  reg [WORDS_W-1:0] cmt_arrive_count;
  reg cmt_cap_valid_s1;
  reg [WORDS_W-1:0] cmt_cap_index_s1;
  reg [HB_WORD_W-1:0] cmt_cap_data_s1;

  wire issue = (cmt_state == ST_READ) && (cmt_issue_count != DEC_WORDS);
  wire arrive = (cmt_state == ST_READ) && eng_rd_data_valid[cmt_eng];
  wire captured_all = cmt_cap_valid_s1 && (cmt_cap_index_s1 == DEC_WORDS - 1'b1);

  // frame beat sequencer, header last
  reg [BEAT_W-1:0] cmt_wbeat;
  reg [1:0] cmt_wround;
  reg cmt_wmeas;
  reg [2:0] cmt_wword;

  wire rd_issue;
  wire wr_beat = (cmt_state == ST_WRITE) && !rd_issue;
  wire finishing = (cmt_state == ST_FINISH);
  wire commit = finishing && stream_ok && !rd_issue;
  wire drop = finishing && !stream_ok;
  wire                   word_end = cmt_wmeas ? (cmt_wword + 1'b1 == cmt_meas_beats) :
      ({1'b0, cmt_wword} + 1'b1 == cmt_data_beats);
  wire beats_end = (cmt_wbeat == cmt_last_beat);

  // FSM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_state        <= ST_IDLE;
      cmt_eng          <= {HB_ENGINE_W{1'b0}};
      cmt_hold         <= {HB_NUM_ENGINES{1'b0}};
      cmt_win_stream   <= {HB_STREAM_W{1'b0}};
      cmt_win_epoch    <= {HB_EPOCH_W{1'b0}};
      cmt_win_wseq     <= {HB_WSEQ_W{1'b0}};
      cmt_win_erase    <= {HB_ROUNDS{1'b0}};
      cmt_result       <= {HB_RESULT_W{1'b0}};
      cmt_n            <= {HB_QUBIT_W{1'b0}};
      cmt_m            <= {HB_CHECK_W{1'b0}};
      cmt_data_beats   <= 4'd0;
      cmt_meas_beats   <= 3'd0;
      cmt_last_beat    <= {BEAT_W{1'b0}};
      cmt_disc_ref_clr <= 1'b0;
      cmt_disc_err     <= 1'b0;
      cmt_disc_code    <= {HB_ERR_CODE_W{1'b0}};
      cmt_issue_count  <= {WORDS_W{1'b0}};
      cmt_arrive_count <= {WORDS_W{1'b0}};
      cmt_wbeat        <= {BEAT_W{1'b0}};
      cmt_wround       <= 2'd0;
      cmt_wmeas        <= 1'b0;
      cmt_wword        <= 3'd0;
    end else begin
      cmt_hold <= {HB_NUM_ENGINES{1'b0}};
      case (cmt_state)
        ST_IDLE: begin
          if (pick_valid) begin
            cmt_eng    <= pick_eng;
            cmt_win_stream <= eng_win[pick_eng*WIN_W+HB_WIN0_STREAM_LSB+:HB_STREAM_W];
            cmt_win_epoch  <= eng_win[pick_eng*WIN_W+HB_WIN0_EPOCH_LSB+:HB_EPOCH_W];
            cmt_win_wseq   <= eng_win[pick_eng*WIN_W+HB_WIN0_WSEQ_LSB+:HB_WSEQ_W];
            cmt_win_erase  <= eng_win[pick_eng*WIN_W+HB_WIN0_ERASE_LSB+:HB_ROUNDS];
            cmt_result <= eng_result[pick_eng*HB_RESULT_W+:HB_RESULT_W];
            cmt_state  <= ST_CHECK;
          end
        end

        // waits here for a slot, and a disable while waiting retires it
        ST_CHECK: begin
          if (discard) begin
            cmt_disc_ref_clr <= epoch_ok;
            cmt_disc_err     <= stream_enabled;
            cmt_disc_code    <= epoch_ok ? HB_ERR_INTEGRITY : HB_ERR_TAG_MISMATCH;
            cmt_state        <= ST_DISCARD;
          end else if (slot_free) begin
            cmt_n            <= class_n;
            cmt_m            <= class_m;
            cmt_data_beats   <= class_data_beats;
            cmt_meas_beats   <= class_meas_beats;
            cmt_last_beat    <= {class_round_beats, 2'b00};
            cmt_issue_count  <= {WORDS_W{1'b0}};
            cmt_arrive_count <= {WORDS_W{1'b0}};
            cmt_state        <= ST_READ;
          end
        end

        ST_DISCARD: begin
          cmt_hold  <= cmt_eng_bit;
          cmt_state <= ST_IDLE;
        end

        ST_READ: begin
          if (issue) begin
            cmt_issue_count <= cmt_issue_count + 1'b1;
          end
          if (arrive) begin
            cmt_arrive_count <= cmt_arrive_count + 1'b1;
          end
          if (captured_all) begin
            cmt_wround <= 2'd0;
            cmt_wmeas  <= (cmt_data_beats == 4'd0);
            cmt_wword  <= 3'd0;
            if (cmt_last_beat == {BEAT_W{1'b0}}) begin
              cmt_wbeat <= {BEAT_W{1'b0}};
              cmt_state <= ST_FINISH;
            end else begin
              cmt_wbeat <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
              cmt_state <= ST_WRITE;
            end
          end
        end

        ST_WRITE: begin
          if (wr_beat) begin
            cmt_wbeat <= beats_end ? {BEAT_W{1'b0}} : cmt_wbeat + 1'b1;
            if (beats_end) begin
              cmt_state <= ST_FINISH;
            end
            if (word_end) begin
              cmt_wword <= 3'd0;
              if (cmt_wmeas || (cmt_meas_beats == 3'd0)) begin
                cmt_wround <= cmt_wround + 1'b1;
                cmt_wmeas  <= (cmt_data_beats == 4'd0);
              end else begin
                cmt_wmeas <= 1'b1;
              end
            end else begin
              cmt_wword <= cmt_wword + 1'b1;
            end
          end
        end

        // When the stream was disabled or enabled again since the check, the
        // slot is freed and the window leaves by the discard path.
        ST_FINISH: begin
          if (drop) begin
            cmt_disc_ref_clr <= epoch_ok;
            cmt_disc_err     <= stream_enabled;
            cmt_disc_code    <= HB_ERR_TAG_MISMATCH;
            cmt_state        <= ST_DISCARD;
          end else if (commit) begin
            cmt_hold  <= cmt_eng_bit;
            cmt_state <= ST_IDLE;
          end
        end

        default: cmt_state <= ST_IDLE;
      endcase
    end
  end

  // capture the returned words one cycle before the frame buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_cap_valid_s1 <= 1'b0;
      cmt_cap_index_s1 <= {WORDS_W{1'b0}};
    end else begin
      cmt_cap_valid_s1 <= arrive;
      cmt_cap_index_s1 <= cmt_arrive_count;
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      cmt_cap_data_s1 <= eng_rd_data[cmt_eng*HB_WORD_W+:HB_WORD_W];
    end
  end

  assign eng_rd_valid = issue ? cmt_eng_bit : {HB_NUM_ENGINES{1'b0}};
  assign eng_rd_addr  = HB_EA_COMMIT + {{(HB_EACC_ADDR_W - WORDS_W) {1'b0}}, cmt_issue_count};

  // frame buffer
  wire [HB_WORD_W-1:0] beat_data;
  wire [HB_MAX_CHECKS-1:0] carry;

  hb_cmt_frame u_frame (
      .clk             (clk),
      .cmt_cap_valid_s1(cmt_cap_valid_s1),
      .cmt_cap_index_s1(cmt_cap_index_s1),
      .cmt_cap_data_s1 (cmt_cap_data_s1),
      .cmt_frame_n     (cmt_n),
      .cmt_frame_m     (cmt_m),
      .cmt_sel_round   (cmt_wround),
      .cmt_sel_meas    (cmt_wmeas),
      .cmt_sel_word    (cmt_wword),
      .cmt_beat_data   (beat_data),
      .cmt_carry       (carry)
  );

  // header beat
  wire [HB_WORD_W-1:0] header;
  assign header[HB_FRM_STREAM_LSB+:HB_STREAM_W] = cmt_win_stream;
  assign header[HB_FRM_WSEQ_LSB-1:HB_STREAM_W] = {(HB_FRM_WSEQ_LSB - HB_STREAM_W) {1'b0}};
  assign header[HB_FRM_WSEQ_LSB+:HB_WSEQ_W] = cmt_win_wseq;
  assign header[HB_FRM_ITER_LSB+:HB_ITER_W] = cmt_result[HB_RES_ITER_LSB+:HB_ITER_W];
  assign header[HB_FRM_LEGS_LSB+:HB_LEG_W] = cmt_result[HB_RES_LEGS_LSB+:HB_LEG_W];
  assign header[HB_FRM_SOL_LSB+:HB_SOL_W] = cmt_result[HB_RES_SOL_LSB+:HB_SOL_W];
  assign header[HB_FRM_UNCONV_BIT] = cmt_result[HB_RES_UNCONV_BIT];
  assign header[HB_FRM_ERASE_BIT] = |cmt_win_erase;
  assign header[HB_FRM_LATE_BIT] = late;
  assign header[HB_FRM_ERASE_ROUNDS_LSB-1:HB_FRM_LATE_BIT+1] =
      {(HB_FRM_ERASE_ROUNDS_LSB - HB_FRM_LATE_BIT - 1) {1'b0}};
  assign header[HB_FRM_ERASE_ROUNDS_LSB+:HB_ROUNDS] = cmt_win_erase;

  // slot bookkeeping
  reg [BEAT_W-1:0] cmt_slot_last[0:SLOTS-1];
  reg [HB_STREAM_W-1:0] cmt_slot_stream[0:SLOTS-1];
  reg [BEAT_W-1:0] cmt_rbeat;

  wire [OUT_ADDR_W:0] out_count;
  reg cmt_out_valid_s1;
  reg cmt_out_last_s1;
  reg [HB_STREAM_W-1:0] cmt_out_dest_s1;
  reg cmt_out_valid_s2;
  reg cmt_out_last_s2;
  reg [HB_STREAM_W-1:0] cmt_out_dest_s2;
  reg [HB_WORD_W-1:0] cmt_out_data_s2;

  // a read is issued only when the FIFO can take it and everything in flight
  wire [LEVEL_W-1:0] out_committed = out_count + {2'd0, cmt_out_valid_s1} +
      {2'd0, cmt_out_valid_s2};
  wire rd_slot_last = (cmt_rbeat == cmt_slot_last[cmt_rd_slot]);
  wire out_room = (out_committed < OUT_DEPTH[LEVEL_W-1:0]);
  assign rd_issue = (cmt_slots_ready != {LEVEL_W{1'b0}}) && out_room;
  wire    rd_frame_done = rd_issue && rd_slot_last;
  wire    alloc = (cmt_state == ST_CHECK) && !discard && slot_free;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_slots_used  <= {LEVEL_W{1'b0}};
      cmt_slots_ready <= {LEVEL_W{1'b0}};
      cmt_wr_slot     <= {SLOT_W{1'b0}};
      cmt_rd_slot     <= {SLOT_W{1'b0}};
      cmt_rbeat       <= {BEAT_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        cmt_slot_last[k]   <= {BEAT_W{1'b0}};
        cmt_slot_stream[k] <= {HB_STREAM_W{1'b0}};
      end
    end else begin
      cmt_slots_used  <= cmt_slots_used + {2'd0, alloc} - {2'd0, rd_frame_done} - {2'd0, drop};
      cmt_slots_ready <= cmt_slots_ready + {2'd0, commit} - {2'd0, rd_frame_done};
      if (commit) begin
        cmt_slot_last[cmt_wr_slot]   <= cmt_last_beat;
        cmt_slot_stream[cmt_wr_slot] <= cmt_win_stream;
        cmt_wr_slot                  <= cmt_wr_slot + 1'b1;
      end
      if (rd_issue) begin
        cmt_rbeat <= rd_slot_last ? {BEAT_W{1'b0}} : cmt_rbeat + 1'b1;
        if (rd_slot_last) begin
          cmt_rd_slot <= cmt_rd_slot + 1'b1;
        end
      end
    end
  end

  // buffer SRAM port, reader first
  assign obuf_en    = rd_issue || wr_beat || commit;
  assign obuf_we    = wr_beat || commit;
  assign obuf_addr  = rd_issue ? {cmt_rd_slot, cmt_rbeat} : {cmt_wr_slot, cmt_wbeat};
  assign obuf_wdata = finishing ? header : beat_data;

  // read pipeline into the FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_out_valid_s1 <= 1'b0;
      cmt_out_last_s1  <= 1'b0;
      cmt_out_dest_s1  <= {HB_STREAM_W{1'b0}};
      cmt_out_valid_s2 <= 1'b0;
      cmt_out_last_s2  <= 1'b0;
      cmt_out_dest_s2  <= {HB_STREAM_W{1'b0}};
    end else begin
      cmt_out_valid_s1 <= rd_issue;
      cmt_out_last_s1  <= rd_slot_last;
      cmt_out_dest_s1  <= cmt_slot_stream[cmt_rd_slot];
      cmt_out_valid_s2 <= cmt_out_valid_s1;
      cmt_out_last_s2  <= cmt_out_last_s1;
      cmt_out_dest_s2  <= cmt_out_dest_s1;
    end
  end

  always @(posedge clk) begin
    if (cmt_out_valid_s1) begin
      cmt_out_data_s2 <= obuf_rdata;
    end
  end

  wire             out_push = cmt_out_valid_s2;
  wire             out_pop = m_axis_tvalid && m_axis_tready;
  wire             out_empty;
  // out_full is only looked at by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_head;

  hb_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (out_push),
      .fifo_wdata({cmt_out_last_s2, cmt_out_dest_s2, cmt_out_data_s2}),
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

  // effects of the DISCARD and FINISH states
  wire discarding = (cmt_state == ST_DISCARD);
  wire disc_logged = discarding && cmt_disc_err;

  assign eng_release = (discarding || commit) ? cmt_eng_bit : {HB_NUM_ENGINES{1'b0}};
  assign cmt_done_valid = discarding || commit;
  assign cmt_done_stream = cmt_win_stream;
  assign cmt_ref_clr       = (commit || (discarding && cmt_disc_ref_clr)) ? win_stream_bit :
      {HB_NUM_STREAMS{1'b0}};
  assign cmt_halt_set = disc_logged ? win_stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cmt_irq_integrity = disc_logged;

  assign release_valid = commit;
  assign release_stream = cmt_win_stream;
  assign release_epoch = cmt_win_epoch;
  assign carry_wr_valid = commit;
  assign carry_wr_stream = cmt_win_stream;
  assign carry_wr_epoch = cmt_win_epoch;
  assign carry_wr_data = carry;

  assign cnt_window_inc = commit ? win_stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cnt_unconv_inc    = (commit && cmt_result[HB_RES_UNCONV_BIT]) ? win_stream_bit :
      {HB_NUM_STREAMS{1'b0}};
  assign cnt_miss_inc = (commit && late) ? win_stream_bit : {HB_NUM_STREAMS{1'b0}};

  assign cmt_err_valid = disc_logged || (commit && late);
  assign cmt_err_code = discarding ? cmt_disc_code : HB_ERR_DEADLINE;
  assign cmt_err_stream = cmt_win_stream;
  assign cmt_err_detail = cmt_win_wseq;

endmodule
