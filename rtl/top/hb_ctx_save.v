// Save of one engine. Once the engine reports STOPPED, we read its four relay
// state words through the 64-bit port and bid for the context banks row by
// row: the 36 marginal rows, the 36 rows of the kept decision that can still be
// committed, then the record. Each granted row is read through the wide port
// and lands in the banks exactly when the read data comes back, so nothing is
// buffered. The engine is released when the outcome is reported.
module hb_ctx_save (
    input wire clk,
    input wire rst_n,

    // stream configuration
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [127:0] cfg_epoch,

    // engine and its window
    input  wire        sv_stopped,
    input  wire [63:0] sv_rec_win0,
    input  wire [31:0] sv_rec_seed,
    input  wire [23:0] sv_eng_result,
    output wire        sv_port_open,

    // relay state words
    output wire        sv_rd_valid,
    output wire [10:0] sv_rd_addr,
    input  wire        sv_rd_data_valid,
    input  wire [63:0] sv_rd_data,

    // rows through the wide port
    output wire         sv_cx_rd_valid,
    output wire [  7:0] sv_cx_rd_row,
    input  wire         sv_cx_rd_data_valid,
    input  wire [767:0] sv_cx_rd_data,

    // context banks
    output wire         sv_bid_valid,
    output wire [ 11:0] sv_bid_mask,
    output wire [  3:0] sv_bid_stream,
    input  wire         sv_grant,
    input  wire         sv_grant_ok,
    output wire         sv_exe_valid,
    output wire [ 11:0] sv_exe_mask,
    output wire [  5:0] sv_exe_offset,
    output wire [  3:0] sv_exe_stream,
    output wire [767:0] sv_exe_wdata,

    // outcome
    output wire        sv_rep_valid,
    output wire        sv_rep_done,
    output wire        sv_rep_drop,
    output wire        sv_rep_err,
    output wire [ 3:0] sv_rep_stream,
    output wire [ 7:0] sv_rep_epoch,
    output wire [15:0] sv_rep_detail,
    input  wire        sv_rep_ack,

    // progress, for the checker
    output wire sv_busy
);
  `include "hb_defs.vh"

  localparam integer ExePipe = HB_ECX_RD_LAT + 1;
  localparam integer ItemW = 7;
  localparam integer RowW = 6;
  localparam integer GroupW = 3;
  localparam integer StateCountW = 3;
  localparam integer BankDataW = HB_CTX_BANKS * HB_WORD_W;
  localparam integer RecordIndex = 2 * HB_VAR_CYCLES;
  localparam integer ItemCount = RecordIndex + 1;
  localparam integer RowLastIndex = HB_VAR_CYCLES - 1;
  localparam integer PosLastIndex = HB_CTX_GROUP_ROWS - 1;
  localparam [ItemW-1:0] ItemDecFirst = HB_VAR_CYCLES[ItemW-1:0];
  localparam [ItemW-1:0] ItemRecord = RecordIndex[ItemW-1:0];
  localparam [ItemW-1:0] ItemsTotal = ItemCount[ItemW-1:0];
  localparam [RowW-1:0] RowLast = RowLastIndex[RowW-1:0];
  localparam [GroupW-1:0] PosLast = PosLastIndex[GroupW-1:0];
  localparam [StateCountW-1:0] StateWords = HB_EA_STATE_WORDS[StateCountW-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetDec = HB_CTX_DEC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetRec = HB_CTX_REC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_BANKS-1:0] MaskAll = {HB_CTX_BANKS{1'b1}};
  localparam [HB_CTX_BANKS-1:0] MaskPair = 12'b0000_0000_0011;
  localparam [HB_CTX_BANKS-1:0] MaskRecord = {
    {(HB_CTX_BANKS - HB_CTX_REC_BANKS) {1'b0}}, {HB_CTX_REC_BANKS{1'b1}}
  };
  localparam integer HalfBits = HB_DEC_W - HB_WORD_W;

  // save states
  localparam integer StateW = 2;
  localparam [StateW-1:0] SvIdle = 2'd0;
  localparam [StateW-1:0] SvCopy = 2'd1;
  localparam [StateW-1:0] SvReport = 2'd2;
  localparam [StateW-1:0] SvSettle = 2'd3;

  reg [StateW-1:0] sv_state;

  // window being saved
  reg [HB_WORD_W-1:0] sv_win0;
  reg [HB_SEED_W-1:0] sv_seed;
  reg [HB_RESULT_W-1:0] sv_result;
  reg sv_discard;
  reg sv_tag_err;
  wire [HB_STREAM_W-1:0] sv_stream = sv_win0[HB_WIN0_STREAM_LSB+:HB_STREAM_W];
  wire [HB_EPOCH_W-1:0] sv_epoch = sv_win0[HB_WIN0_EPOCH_LSB+:HB_EPOCH_W];
  wire [HB_WSEQ_W-1:0] sv_wseq = sv_win0[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W];
  wire [HB_ECX_ROW_W-1:0] sv_dec_base = sv_result[HB_RES_UNCONV_BIT] ? HB_ECX_DEC_UNC : HB_ECX_DEC_SOL;
  wire sv_gone;
  wire sv_stop;

  // relay state words
  reg [StateCountW-1:0] st_issued;
  reg [StateCountW-1:0] st_received;
  reg [HB_WORD_W-1:0] st_word[0:HB_EA_STATE_WORDS-1];
  reg st_rd_valid;
  reg [HB_EACC_ADDR_W-1:0] st_rd_addr;
  wire st_issue;

  // row bids
  reg [ItemW-1:0] item;
  reg [RowW-1:0] item_row;
  reg [GroupW-1:0] item_group;
  reg [GroupW-1:0] item_pos;
  wire bid;
  wire granted;
  wire [HB_CTX_KIND_W-1:0] item_kind;

  // grant pipeline
  reg [ExePipe:1] pipe_valid;
  reg [HB_CTX_KIND_W-1:0] pipe_kind[1:ExePipe];
  reg [RowW-1:0] pipe_row[1:ExePipe];
  reg [GroupW-1:0] pipe_group[1:ExePipe];
  reg [GroupW-1:0] pipe_pos[1:ExePipe];
  integer stage;
  integer word;

  // A save whose stream was disabled or re-enabled reads and writes nothing
  // more and only drains what is in flight.
  assign sv_gone = !cfg_enabled[sv_stream] || cfg_disable_pulse[sv_stream] ||
      (cfg_epoch[sv_stream*HB_EPOCH_W+:HB_EPOCH_W] != sv_epoch);
  assign sv_stop = sv_discard || sv_tag_err || sv_gone;

  // save sequence
  wire copy_over = (sv_state == SvCopy) && ((item == ItemsTotal) || sv_stop) &&
      (pipe_valid == {ExePipe{1'b0}}) && (st_received == st_issued) && !st_rd_valid &&
      ((st_issued == StateWords) || sv_stop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_state   <= SvIdle;
      sv_win0    <= {HB_WORD_W{1'b0}};
      sv_seed    <= {HB_SEED_W{1'b0}};
      sv_result  <= {HB_RESULT_W{1'b0}};
      sv_discard <= 1'b0;
      sv_tag_err <= 1'b0;
    end else begin
      case (sv_state)
        SvIdle: begin
          sv_discard <= 1'b0;
          sv_tag_err <= 1'b0;
          if (sv_stopped) begin
            sv_state  <= SvCopy;
            sv_win0   <= sv_rec_win0;
            sv_seed   <= sv_rec_seed;
            sv_result <= sv_eng_result;
          end
        end
        SvCopy: begin
          if (sv_gone) begin
            sv_discard <= 1'b1;
          end
          if (granted && !sv_grant_ok) begin
            sv_tag_err <= 1'b1;
          end
          if (copy_over) begin
            sv_state <= SvReport;
          end
        end
        SvReport: begin
          if (sv_rep_ack) begin
            sv_state <= SvSettle;
          end
        end
        default: begin
          if (!sv_stopped) begin
            sv_state <= SvIdle;
          end
        end
      endcase
    end
  end

  // relay state words
  // They are read first so that an overlapped load can have the port after.
  assign st_issue = (sv_state == SvCopy) && !sv_stop && (st_issued != StateWords);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_issued   <= {StateCountW{1'b0}};
      st_received <= {StateCountW{1'b0}};
      st_rd_valid <= 1'b0;
      st_rd_addr  <= HB_EA_STATE;
    end else begin
      st_rd_valid <= st_issue;
      st_rd_addr  <= HB_EA_STATE + {{(HB_EACC_ADDR_W - StateCountW) {1'b0}}, st_issued};
      if (sv_state == SvIdle) begin
        st_issued   <= {StateCountW{1'b0}};
        st_received <= {StateCountW{1'b0}};
      end else begin
        if (st_issue) begin
          st_issued <= st_issued + 1'b1;
        end
        if (sv_rd_data_valid && (st_received != st_issued)) begin
          st_received <= st_received + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (word = 0; word < HB_EA_STATE_WORDS; word = word + 1) begin
      if (sv_rd_data_valid && (st_received == word[StateCountW-1:0])) begin
        st_word[word] <= sv_rd_data;
      end
    end
  end

  // row bids, record after the state words
  assign item_kind = (item < ItemDecFirst) ? HB_CTX_KIND_MARG :
      (item < ItemRecord) ? HB_CTX_KIND_DROW : HB_CTX_KIND_REC;
  assign bid = (sv_state == SvCopy) && !sv_stop && (item != ItemsTotal) &&
      ((item != ItemRecord) || (st_received == StateWords));
  assign granted = bid && sv_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item       <= {ItemW{1'b0}};
      item_row   <= {RowW{1'b0}};
      item_group <= {GroupW{1'b0}};
      item_pos   <= {GroupW{1'b0}};
    end else if (sv_state == SvIdle) begin
      item       <= {ItemW{1'b0}};
      item_row   <= {RowW{1'b0}};
      item_group <= {GroupW{1'b0}};
      item_pos   <= {GroupW{1'b0}};
    end else if (granted && sv_grant_ok) begin
      item     <= item + 1'b1;
      item_row <= (item_row == RowLast) ? {RowW{1'b0}} : item_row + 1'b1;
      if (item_kind == HB_CTX_KIND_DROW) begin
        item_pos   <= (item_pos == PosLast) ? {GroupW{1'b0}} : item_pos + 1'b1;
        item_group <= (item_pos == PosLast) ? item_group + 1'b1 : item_group;
      end
    end
  end

  // grant pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {ExePipe{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[ExePipe-1:1], granted && sv_grant_ok};
    end
  end

  always @(posedge clk) begin
    pipe_kind[1]  <= item_kind;
    pipe_row[1]   <= item_row;
    pipe_group[1] <= item_group;
    pipe_pos[1]   <= item_pos;
    for (stage = 2; stage <= ExePipe; stage = stage + 1) begin
      pipe_kind[stage]  <= pipe_kind[stage-1];
      pipe_row[stage]   <= pipe_row[stage-1];
      pipe_group[stage] <= pipe_group[stage-1];
      pipe_pos[stage]   <= pipe_pos[stage-1];
    end
  end

  // bank writes on read data
  reg [BankDataW-1:0] exe_wdata;
  reg [HB_CTX_BANKS-1:0] exe_mask;
  reg [HB_CTX_OFFSET_W-1:0] exe_offset;
  reg [HB_WORD_W-1:0] tag_word;

  always @(*) begin
    tag_word = {HB_WORD_W{1'b0}};
    tag_word[HB_WIN0_STREAM_LSB+:HB_STREAM_W] = sv_stream;
    tag_word[HB_CTX_TAG_EPOCH_LSB+:HB_EPOCH_W] = sv_epoch;
  end

  always @(*) begin
    exe_wdata  = {BankDataW{1'b0}};
    exe_mask   = MaskAll;
    exe_offset = pipe_row[ExePipe];
    case (pipe_kind[ExePipe])
      HB_CTX_KIND_DROW: begin
        exe_mask = MaskPair << {pipe_pos[ExePipe], 1'b0};
        exe_offset = OffsetDec + {{(HB_CTX_OFFSET_W - GroupW) {1'b0}}, pipe_group[ExePipe]};
        exe_wdata[pipe_pos[ExePipe]*2*HB_WORD_W+:2*HB_WORD_W] = {
          {(2 * HB_WORD_W - HB_DEC_W) {1'b0}},
          sv_cx_rd_data[HB_WORD_W+:HalfBits],
          sv_cx_rd_data[0+:HB_WORD_W]
        };
      end
      HB_CTX_KIND_REC: begin
        exe_mask = MaskRecord;
        exe_offset = OffsetRec;
        exe_wdata[0*HB_WORD_W+:HB_WORD_W] = st_word[0];
        exe_wdata[1*HB_WORD_W+:HB_WORD_W] = st_word[1];
        exe_wdata[2*HB_WORD_W+:HB_WORD_W] = st_word[2];
        exe_wdata[3*HB_WORD_W+:HB_WORD_W] = st_word[3];
        exe_wdata[HB_CTX_REC_WIN0*HB_WORD_W+:HB_WORD_W] = sv_win0;
        exe_wdata[HB_CTX_REC_WIN1*HB_WORD_W+:HB_WORD_W] = {
          {(HB_WORD_W - HB_SEED_W) {1'b0}}, sv_seed
        };
        exe_wdata[HB_CTX_REC_RESULT*HB_WORD_W+:HB_WORD_W] = {
          {(HB_WORD_W - HB_RESULT_W) {1'b0}}, sv_result
        };
        exe_wdata[HB_CTX_REC_TAG*HB_WORD_W+:HB_WORD_W] = tag_word;
      end
      default: begin
        exe_wdata = sv_cx_rd_data;
      end
    endcase
  end

  // outputs
  assign sv_port_open = (sv_state == SvCopy) && ((st_issued == StateWords) || sv_stop);
  assign sv_rd_valid = st_rd_valid;
  assign sv_rd_addr = st_rd_addr;
  assign sv_cx_rd_valid = pipe_valid[1] && (pipe_kind[1] != HB_CTX_KIND_REC);
  assign sv_cx_rd_row = (pipe_kind[1] == HB_CTX_KIND_MARG) ?
      (HB_ECX_MARG + {{(HB_ECX_ROW_W - RowW) {1'b0}}, pipe_row[1]}) :
      (sv_dec_base + {{(HB_ECX_ROW_W - RowW) {1'b0}}, pipe_row[1]});

  assign sv_bid_valid = bid;
  assign sv_bid_mask = (item_kind == HB_CTX_KIND_MARG) ? MaskAll :
      (item_kind == HB_CTX_KIND_DROW) ? (MaskPair << {item_pos, 1'b0}) : MaskRecord;
  assign sv_bid_stream = sv_stream;
  assign sv_exe_valid = pipe_valid[ExePipe] &&
      (sv_cx_rd_data_valid || (pipe_kind[ExePipe] == HB_CTX_KIND_REC));
  assign sv_exe_mask = exe_mask;
  assign sv_exe_offset = exe_offset;
  assign sv_exe_stream = sv_stream;
  assign sv_exe_wdata = exe_wdata;

  assign sv_rep_valid = sv_state == SvReport;
  assign sv_rep_done = !sv_tag_err && !sv_discard && !sv_gone;
  assign sv_rep_drop = sv_tag_err || sv_discard || sv_gone;
  assign sv_rep_err = sv_tag_err;
  assign sv_rep_stream = sv_stream;
  assign sv_rep_epoch = sv_epoch;
  assign sv_rep_detail = sv_wseq;
  assign sv_busy = sv_state != SvIdle;

endmodule
