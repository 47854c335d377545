// Commits of windows truncated without an engine. A preempted window is
// committed from its context: the record is read and checked, the window is
// handed to the commit unit, and the kept decision follows in the packed
// commit format, six rows per bank access. A never-dispatched window has its
// rounds 0 to 3 folded into the carry and passes an all-zero decision. Our
// bids go ahead of every save, restore and load on the banks and the ring, so
// a commit waits only for the ingest's share of the ring.
module hb_ctx_trunc (
    input wire clk,
    input wire rst_n,

    // commit requests from the scheduler
    input  wire        trunc_valid,
    output wire        trunc_ready,
    input  wire [ 3:0] trunc_stream,
    input  wire [15:0] trunc_wseq,
    input  wire [ 7:0] trunc_erase,
    input  wire        trunc_saved,

    // stream configuration
    input wire [ 15:0] cfg_disable_pulse,
    input wire [127:0] cfg_epoch,

    // context banks
    output wire         tr_bid_valid,
    output wire [ 11:0] tr_bid_mask,
    output wire [  3:0] tr_bid_stream,
    output wire [  7:0] tr_bid_epoch,
    input  wire         tr_grant,
    input  wire         tr_grant_ok,
    output wire         tr_exe_valid,
    output wire [ 11:0] tr_exe_mask,
    output wire [  5:0] tr_exe_offset,
    output wire [  3:0] tr_exe_stream,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [767:0] mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // ring reads
    output wire        tr_rd_valid,
    output wire [ 3:0] tr_rd_slot,
    output wire [ 1:0] tr_rd_word,
    input  wire        tr_rd_ready,
    input  wire        tr_rsp_valid,
    input  wire [63:0] tr_rsp_data,
    input  wire        tr_rsp_tag_err,

    // carry
    input  wire [143:0] tr_carry,
    output wire         tr_fold_valid,
    output wire [143:0] tr_fold_data,

    // owner record release
    output wire tr_own_clr,

    // commit unit
    output wire        ctxc_valid,
    input  wire        ctxc_ready,
    output wire [ 3:0] ctxc_stream,
    output wire [ 7:0] ctxc_epoch,
    output wire [15:0] ctxc_wseq,
    output wire [ 7:0] ctxc_erase,
    output wire [23:0] ctxc_result,
    output wire        ctxc_carry_done,
    output wire        ctxc_word_valid,
    output wire [47:0] ctxc_word,
    output wire        ctxc_drop,

    // outcome before the hand-over
    output wire        tr_rep_valid,
    output wire        tr_rep_drop,
    output wire        tr_rep_err,
    output wire [ 3:0] tr_rep_stream,
    output wire [15:0] tr_rep_detail,
    input  wire        tr_rep_ack,

    // state, for the checker
    output wire tr_busy,
    output wire tr_quiet
);
  `include "hb_defs.vh"

  localparam integer ExePipe = HB_ECX_RD_LAT + 1;
  localparam integer DataPipe = ExePipe + 3;
  localparam integer HalfBits = HB_DEC_W - HB_WORD_W;
  localparam integer GroupW = 3;
  localparam integer GapW = 3;
  localparam integer CountW = 6;
  localparam integer ReadW = 4;
  localparam integer LastWordBits = HB_MAX_CHECKS - 2 * HB_WORD_W;
  localparam integer RingReads = HB_COMMIT_ROUNDS * HB_SYN_WORDS;
  localparam [ReadW-1:0] ReadsTotal = RingReads[ReadW-1:0];
  localparam integer GapCycles = HB_CTX_GROUP_ROWS - 1;
  localparam [GroupW-1:0] GroupLast = GapCycles[GroupW-1:0];
  localparam [GroupW-1:0] GroupRows = HB_CTX_GROUP_ROWS[GroupW-1:0];
  localparam [GroupW-1:0] GroupsTotal = HB_CTX_DEC_GROUPS[GroupW-1:0];
  localparam [GapW-1:0] GroupGap = GapCycles[GapW-1:0];
  localparam [CountW-1:0] WordsTotal = HB_VAR_CYCLES[CountW-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetDec = HB_CTX_DEC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetRec = HB_CTX_REC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_BANKS-1:0] MaskAll = {HB_CTX_BANKS{1'b1}};
  localparam [HB_CTX_BANKS-1:0] MaskRecord = {
    {(HB_CTX_BANKS - HB_CTX_REC_BANKS) {1'b0}}, {HB_CTX_REC_BANKS{1'b1}}
  };
  localparam integer RoundW = 2;

  // commit states
  localparam integer StateW = 3;
  localparam [StateW-1:0] TrIdle = 3'd0;
  localparam [StateW-1:0] TrRecord = 3'd1;
  localparam [StateW-1:0] TrRing = 3'd2;
  localparam [StateW-1:0] TrOffer = 3'd3;
  localparam [StateW-1:0] TrWords = 3'd4;
  localparam [StateW-1:0] TrDrain = 3'd5;
  localparam [StateW-1:0] TrReport = 3'd6;

  // row to packed format
  function automatic [HB_PACKED_W-1:0] pack_row;
    input [HB_DEC_W-1:0] row;
    integer j;
    integer r;
    begin
      pack_row = {HB_PACKED_W{1'b0}};
      for (j = 0; j < HB_POSITIONS; j = j + 1) begin
        for (r = 0; r < HB_COMMIT_ROUNDS; r = r + 1) begin
          pack_row[HB_COMMIT_ROUNDS*j+r] = row[HB_ROUNDS*j+r];
        end
      end
    end
  endfunction

  reg  [                       StateW-1:0] tr_state;
  reg                                      tr_saved;
  reg  [                  HB_STREAM_W-1:0] tr_stream;
  reg  [                   HB_EPOCH_W-1:0] tr_epoch;
  reg  [                    HB_WSEQ_W-1:0] tr_wseq;
  reg  [                    HB_ROUNDS-1:0] tr_erase;
  reg  [                  HB_RESULT_W-1:0] tr_result;
  reg                                      tr_error;
  reg                                      tr_quiet_q;
  reg                                      tr_handed;
  wire                                     take;

  // bank accesses
  reg                                      rec_granted;
  reg  [                       GroupW-1:0] groups_granted;
  reg  [                       GroupW-1:0] exe_group;
  reg                                      bid_stop;
  reg  [                         GapW-1:0] group_gap;
  reg  [                       DataPipe:1] pipe_valid;
  reg  [                       DataPipe:1] pipe_err;
  reg  [                       DataPipe:1] pipe_record;
  wire                                     bid;
  wire                                     bid_record;
  wire                                     granted;
  wire                                     pipe_empty;
  wire                                     rec_arrive;
  wire                                     group_arrive;
  wire                                     tag_bad;

  // commit words
  reg  [HB_CTX_GROUP_ROWS*HB_PACKED_W-1:0] words_q;
  reg  [                       GroupW-1:0] words_left;
  reg  [                       CountW-1:0] words_sent;
  reg                                      word_valid_q;
  reg  [                  HB_PACKED_W-1:0] word_q;
  reg                                      drop_q;
  wire [HB_CTX_GROUP_ROWS*HB_PACKED_W-1:0] group_packed;
  wire                                     words_done;
  wire [                       GroupW-1:0] word_index = GroupRows - words_left;

  // ring reads
  reg                                      ring_valid_q;
  reg  [                        ReadW-1:0] ring_issued;
  reg  [                        ReadW-1:0] ring_received;
  reg  [                       RoundW-1:0] ring_round;
  reg  [                              1:0] ring_word;
  reg  [                              1:0] rsp_word;
  reg  [                HB_MAX_CHECKS-1:0] fold_acc;
  wire                                     ring_fire;
  wire                                     ring_done;
  wire                                     ring_drained;

  reg                                      own_clr_q;
  reg                                      fold_q;

  assign take = trunc_valid && (tr_state == TrIdle);

  // window latched at accept
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_saved  <= 1'b0;
      tr_stream <= {HB_STREAM_W{1'b0}};
      tr_epoch  <= {HB_EPOCH_W{1'b0}};
      tr_wseq   <= {HB_WSEQ_W{1'b0}};
      tr_erase  <= {HB_ROUNDS{1'b0}};
      tr_result <= {HB_RESULT_W{1'b0}};
    end else if (take) begin
      tr_saved  <= trunc_saved;
      tr_stream <= trunc_stream;
      tr_epoch  <= cfg_epoch[trunc_stream*HB_EPOCH_W+:HB_EPOCH_W];
      tr_wseq   <= trunc_wseq;
      tr_erase  <= trunc_erase;
      tr_result <= {HB_RESULT_W{1'b0}};
    end else if (rec_arrive) begin
      tr_result <= mem_rdata[HB_CTX_REC_RESULT*HB_WORD_W+:HB_RESULT_W];
    end
  end

  // bank bids
  assign bid_record = (tr_state == TrRecord) && !rec_granted && !tr_error && !tr_quiet_q;
  assign bid = bid_record || ((tr_state == TrWords) && tr_saved && !tr_error && !bid_stop &&
      (groups_granted != GroupsTotal) && (group_gap == {GapW{1'b0}}));
  assign granted = bid && tr_grant;
  assign pipe_empty = pipe_valid == {DataPipe{1'b0}};
  assign rec_arrive = pipe_valid[DataPipe] && pipe_record[DataPipe] && !pipe_err[DataPipe];
  assign group_arrive = pipe_valid[DataPipe] && !pipe_record[DataPipe];
  assign tag_bad = (mem_rdata[HB_CTX_REC_TAG*HB_WORD_W+HB_WIN0_STREAM_LSB+:HB_STREAM_W] != tr_stream) ||
      (mem_rdata[HB_CTX_REC_TAG*HB_WORD_W+HB_CTX_TAG_EPOCH_LSB+:HB_EPOCH_W] != tr_epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_granted    <= 1'b0;
      groups_granted <= {GroupW{1'b0}};
      group_gap      <= {GapW{1'b0}};
      exe_group      <= {GroupW{1'b0}};
      bid_stop       <= 1'b0;
      pipe_valid     <= {DataPipe{1'b0}};
      pipe_err       <= {DataPipe{1'b0}};
      pipe_record    <= {DataPipe{1'b0}};
    end else begin
      pipe_valid  <= {pipe_valid[DataPipe-1:1], granted};
      pipe_err    <= {pipe_err[DataPipe-1:1], !tr_grant_ok};
      pipe_record <= {pipe_record[DataPipe-1:1], bid_record};
      if (take) begin
        exe_group <= {GroupW{1'b0}};
      end else if (tr_exe_valid && !pipe_record[ExePipe]) begin
        exe_group <= exe_group + 1'b1;
      end
      if (take) begin
        bid_stop <= 1'b0;
      end else if (granted && !tr_grant_ok) begin
        bid_stop <= 1'b1;
      end
      if (take) begin
        rec_granted    <= 1'b0;
        groups_granted <= {GroupW{1'b0}};
        group_gap      <= {GapW{1'b0}};
      end else if (granted) begin
        if (bid_record) begin
          rec_granted <= 1'b1;
        end else begin
          groups_granted <= groups_granted + 1'b1;
          group_gap      <= GroupGap;
        end
      end else if (group_gap != {GapW{1'b0}}) begin
        group_gap <= group_gap - 1'b1;
      end
    end
  end

  generate
    genvar row;
    for (row = 0; row < HB_CTX_GROUP_ROWS; row = row + 1) begin : g_pack
      wire [HB_DEC_W-1:0] group_row = {
        mem_rdata[(2*row+1)*HB_WORD_W+:HalfBits], mem_rdata[2*row*HB_WORD_W+:HB_WORD_W]
      };
      assign group_packed[row*HB_PACKED_W+:HB_PACKED_W] = pack_row(group_row);
    end
  endgenerate

  // ring reads folded into the carry
  assign ring_fire = ring_valid_q && tr_rd_ready;
  assign ring_done = (tr_state == TrRing) && (ring_received == ReadsTotal) && !tr_error;
  assign ring_drained = !ring_valid_q && (ring_received == ring_issued);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q  <= 1'b0;
      ring_issued   <= {ReadW{1'b0}};
      ring_received <= {ReadW{1'b0}};
      ring_round    <= {RoundW{1'b0}};
      ring_word     <= 2'd0;
      rsp_word      <= 2'd0;
    end else if (take) begin
      ring_valid_q  <= !trunc_saved;
      ring_issued   <= {ReadW{1'b0}};
      ring_received <= {ReadW{1'b0}};
      ring_round    <= {RoundW{1'b0}};
      ring_word     <= 2'd0;
      rsp_word      <= 2'd0;
    end else begin
      // A request already offered stays valid until it is taken.
      if (ring_fire) begin
        ring_issued  <= ring_issued + 1'b1;
        ring_valid_q <= ((ring_issued + 1'b1) != ReadsTotal) && !tr_error && !tr_rsp_tag_err;
        if (ring_word == 2'd2) begin
          ring_word  <= 2'd0;
          ring_round <= ring_round + 1'b1;
        end else begin
          ring_word <= ring_word + 1'b1;
        end
      end
      if (tr_rsp_valid) begin
        ring_received <= ring_received + 1'b1;
        rsp_word      <= (rsp_word == 2'd2) ? 2'd0 : rsp_word + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      fold_acc <= tr_carry;
    end else if (tr_rsp_valid) begin
      case (rsp_word)
        2'd0: fold_acc[0+:HB_WORD_W] <= fold_acc[0+:HB_WORD_W] ^ tr_rsp_data;
        2'd1: fold_acc[HB_WORD_W+:HB_WORD_W] <= fold_acc[HB_WORD_W+:HB_WORD_W] ^ tr_rsp_data;
        default: begin
          fold_acc[2*HB_WORD_W+:LastWordBits] <= fold_acc[2*HB_WORD_W+:LastWordBits] ^
              tr_rsp_data[0+:LastWordBits];
        end
      endcase
    end
  end

  // commit sequence
  assign words_done = (words_sent == WordsTotal);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_state   <= TrIdle;
      tr_error   <= 1'b0;
      tr_quiet_q <= 1'b0;
      tr_handed  <= 1'b0;
    end else begin
      // A disable clears the owner record, so later context reads fail their
      // check. They raise no error, and a window not yet handed over leaves
      // with a drop.
      if (take) begin
        tr_quiet_q <= cfg_disable_pulse[trunc_stream];
      end else if ((tr_state != TrIdle) && cfg_disable_pulse[tr_stream]) begin
        tr_quiet_q <= 1'b1;
      end
      case (tr_state)
        TrIdle: begin
          tr_error  <= 1'b0;
          tr_handed <= 1'b0;
          if (take) begin
            tr_state <= trunc_saved ? TrRecord : TrRing;
          end
        end
        TrRecord: begin
          if (pipe_valid[DataPipe] && pipe_record[DataPipe] && (pipe_err[DataPipe] || tag_bad)) begin
            tr_error <= 1'b1;
            tr_state <= TrDrain;
          end else if (tr_quiet_q) begin
            tr_state <= TrDrain;
          end else if (rec_arrive) begin
            tr_state <= TrOffer;
          end
        end
        TrRing: begin
          if (tr_rsp_valid && tr_rsp_tag_err) begin
            tr_error <= 1'b1;
            tr_state <= TrDrain;
          end else if (ring_done) begin
            tr_state <= TrOffer;
          end
        end
        TrOffer: begin
          if (ctxc_ready) begin
            tr_state  <= TrWords;
            tr_handed <= 1'b1;
          end
        end
        TrWords: begin
          if (group_arrive && pipe_err[DataPipe]) begin
            tr_error <= 1'b1;
            tr_state <= TrDrain;
          end else if (words_done) begin
            tr_state <= TrIdle;
          end
        end
        TrDrain: begin
          if (pipe_empty && ring_drained && !drop_q) begin
            tr_state <= (tr_handed && !(tr_error && !tr_quiet_q)) ? TrIdle : TrReport;
          end
        end
        default: begin
          if (tr_rep_ack) begin
            tr_state <= TrIdle;
          end
        end
      endcase
    end
  end

  // commit words and drops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left   <= {GroupW{1'b0}};
      words_sent   <= {CountW{1'b0}};
      word_valid_q <= 1'b0;
      word_q       <= {HB_PACKED_W{1'b0}};
      drop_q       <= 1'b0;
    end else begin
      drop_q <= (tr_state == TrWords) && group_arrive && pipe_err[DataPipe];
      if (take) begin
        words_sent <= {CountW{1'b0}};
      end else if (word_valid_q) begin
        words_sent <= words_sent + 1'b1;
      end
      if ((tr_state == TrWords) && !tr_saved) begin
        word_valid_q <= (words_sent + {{(CountW - 1) {1'b0}}, word_valid_q}) != WordsTotal;
        word_q       <= {HB_PACKED_W{1'b0}};
      end else if ((tr_state == TrWords) && group_arrive && !pipe_err[DataPipe]) begin
        word_valid_q <= 1'b1;
        word_q       <= group_packed[0+:HB_PACKED_W];
        words_left   <= GroupLast;
      end else if (words_left != {GroupW{1'b0}}) begin
        word_valid_q <= 1'b1;
        word_q       <= words_q[word_index*HB_PACKED_W+:HB_PACKED_W];
        words_left   <= words_left - 1'b1;
      end else begin
        word_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (group_arrive) begin
      words_q <= group_packed;
    end
  end

  // owner record release and fold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_clr_q <= 1'b0;
      fold_q    <= 1'b0;
    end else begin
      own_clr_q <= tr_saved && (((tr_state == TrWords) && words_done) ||
          ((tr_state == TrDrain) && pipe_empty && ring_drained && !drop_q));
      fold_q <= ring_done;
    end
  end

  // outputs
  assign trunc_ready = tr_state == TrIdle;

  assign tr_bid_valid = bid;
  assign tr_bid_mask = bid_record ? MaskRecord : MaskAll;
  assign tr_bid_stream = tr_stream;
  assign tr_bid_epoch = tr_epoch;
  assign tr_exe_valid = pipe_valid[ExePipe] && !pipe_err[ExePipe];
  assign tr_exe_mask = pipe_record[ExePipe] ? MaskRecord : MaskAll;
  assign tr_exe_offset = pipe_record[ExePipe] ? OffsetRec :
      (OffsetDec + {{(HB_CTX_OFFSET_W - GroupW) {1'b0}}, exe_group});
  assign tr_exe_stream = tr_stream;

  assign tr_rd_valid = ring_valid_q;
  assign tr_rd_slot = {tr_wseq[1:0], 2'b00} + {{(HB_RING_W - RoundW) {1'b0}}, ring_round};
  assign tr_rd_word = ring_word;

  assign tr_fold_valid = fold_q;
  assign tr_fold_data = fold_acc;
  assign tr_own_clr = own_clr_q;

  assign ctxc_valid = tr_state == TrOffer;
  assign ctxc_stream = tr_stream;
  assign ctxc_epoch = tr_epoch;
  assign ctxc_wseq = tr_wseq;
  assign ctxc_erase = tr_erase;
  assign ctxc_result = (tr_saved ? tr_result : {HB_RESULT_W{1'b0}}) |
      ({{(HB_RESULT_W - 1) {1'b0}}, 1'b1} << HB_RES_TRUNC_BIT) |
      ({{(HB_RESULT_W - 1) {1'b0}}, !tr_saved} << HB_RES_UNCONV_BIT);
  assign ctxc_carry_done = !tr_saved;
  assign ctxc_word_valid = word_valid_q;
  assign ctxc_word = word_q;
  assign ctxc_drop = drop_q;

  assign tr_rep_valid = tr_state == TrReport;
  assign tr_rep_drop = !tr_handed;
  assign tr_rep_err = tr_error && !tr_quiet_q;
  assign tr_rep_stream = tr_stream;
  assign tr_rep_detail = tr_wseq;
  assign tr_busy = tr_state != TrIdle;
  assign tr_quiet = tr_quiet_q;

endmodule
