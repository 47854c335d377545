// Context reads of a restore. The sequencer's restore bids for the record,
// then the decision words and the marginal rows. Marginal rows go straight
// from the registered bank outputs into the engine's wide port, and each
// decision word lands in a six-row buffer that is written in the cycles
// between them. A decision word is read only when the buffer will have
// drained by the time it arrives.
module hb_ctx_restore (
    input wire clk,
    input wire rst_n,

    // window of the sequencer
    input wire       rs_start,
    input wire       rs_active,
    input wire [3:0] rs_stream,
    input wire [7:0] rs_epoch,

    // context banks
    output wire         rs_bid_valid,
    output wire [ 11:0] rs_bid_mask,
    input  wire         rs_grant,
    input  wire         rs_grant_ok,
    output wire         rs_exe_valid,
    output wire [ 11:0] rs_exe_mask,
    output wire [  5:0] rs_exe_offset,
    input  wire [767:0] mem_rdata,

    // engine wide port
    output wire         rs_cx_wr_valid,
    output wire [  7:0] rs_cx_wr_row,
    output wire [767:0] rs_cx_wr_data,

    // record and progress
    output wire         rs_rec_load,
    output wire         rs_rec_in,
    output wire [255:0] rs_rec_state,
    output wire         rs_reads_done,
    output wire         rs_rows_done,
    output wire         rs_pipe_empty,
    output wire         rs_bad,
    output wire [  2:0] rs_dec_count,
    output wire         rs_dec_arrive
);
  `include "hb_defs.vh"

  localparam integer ExePipe = HB_ECX_RD_LAT + 1;
  localparam integer DataPipe = ExePipe + 3;
  localparam integer BankDataW = HB_CTX_BANKS * HB_WORD_W;
  localparam integer HalfBits = HB_DEC_W - HB_WORD_W;
  localparam integer RowW = 6;
  localparam integer GroupW = 3;
  localparam integer HorizonW = 4;
  localparam [RowW:0] RowsTotal = HB_VAR_CYCLES[RowW:0];
  localparam [GroupW-1:0] GroupsTotal = HB_CTX_DEC_GROUPS[GroupW-1:0];
  localparam [GroupW-1:0] GroupFull = HB_CTX_GROUP_ROWS[GroupW-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetDec = HB_CTX_DEC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_OFFSET_W-1:0] OffsetRec = HB_CTX_REC[HB_CTX_OFFSET_W-1:0];
  localparam [HB_CTX_BANKS-1:0] MaskAll = {HB_CTX_BANKS{1'b1}};
  localparam [HB_CTX_BANKS-1:0] MaskRecord = {
    {(HB_CTX_BANKS - HB_CTX_REC_BANKS) {1'b0}}, {HB_CTX_REC_BANKS{1'b1}}
  };
  localparam integer CaptureCycles = DataPipe + 1;
  localparam integer GroupCycles = CaptureCycles + HB_CTX_GROUP_ROWS - 1;
  localparam [HorizonW-1:0] HorizonCapture = CaptureCycles[HorizonW-1:0];
  localparam [HorizonW-1:0] HorizonGroup = GroupCycles[HorizonW-1:0];
  localparam [HorizonW-1:0] HorizonMarg = DataPipe[HorizonW-1:0];

  reg [HB_RESULT_W-1:0] rec_result;
  reg [HB_WORD_W-1:0] rec_state[0:HB_EA_STATE_WORDS-1];
  wire [HB_ECX_ROW_W-1:0] dec_base = rec_result[HB_RES_UNCONV_BIT] ? HB_ECX_DEC_UNC : HB_ECX_DEC_SOL;

  // bank bids
  reg rec_granted;
  reg rec_in;
  reg [GroupW-1:0] groups_granted;
  reg [RowW:0] rows_granted;
  reg [RowW:0] marg_written;
  reg [RowW:0] dec_written;
  reg [GroupW-1:0] dec_count;
  reg [HB_CTX_GROUP_ROWS*HB_DEC_W-1:0] dec_rows;
  reg [DataPipe:1] pipe_valid;
  reg [DataPipe:1] pipe_err;
  reg [HB_CTX_KIND_W-1:0] pipe_kind[1:DataPipe];
  reg [RowW-1:0] pipe_index[1:DataPipe];
  integer stage;
  integer word;
  integer row;

  wire bank_reads_done = rec_granted && (groups_granted == GroupsTotal) &&
      (rows_granted == RowsTotal);
  wire pipe_empty = pipe_valid == {DataPipe{1'b0}};
  // Drain horizon: cycles until every decision row granted so far is written,
  // with the marginal rows in between. A group granted now may go once the
  // horizon ends by its capture, so groups follow each other every six cycles.
  reg [HorizonW-1:0] dec_horizon;
  wire dgrp_room = dec_horizon <= HorizonCapture;

  wire [HB_CTX_KIND_W-1:0] bid_kind = !rec_granted ? HB_CTX_KIND_REC :
      ((groups_granted != GroupsTotal) && dgrp_room) ? HB_CTX_KIND_DGRP : HB_CTX_KIND_MARG;
  wire bid = rs_active && !bank_reads_done &&
      ((bid_kind != HB_CTX_KIND_MARG) || (rows_granted != RowsTotal));
  wire granted = bid && rs_grant;
  wire [RowW-1:0] bid_index = (bid_kind == HB_CTX_KIND_DGRP) ?
      {{(RowW - GroupW) {1'b0}}, groups_granted} : rows_granted[RowW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_granted    <= 1'b0;
      groups_granted <= {GroupW{1'b0}};
      rows_granted   <= {(RowW + 1) {1'b0}};
      dec_horizon    <= {HorizonW{1'b0}};
      pipe_valid     <= {DataPipe{1'b0}};
      pipe_err       <= {DataPipe{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[DataPipe-1:1], granted};
      pipe_err   <= {pipe_err[DataPipe-1:1], !rs_grant_ok};
      if (rs_start) begin
        dec_horizon <= {HorizonW{1'b0}};
      end else if (granted && (bid_kind == HB_CTX_KIND_DGRP)) begin
        dec_horizon <= HorizonGroup;
      end else if (!(granted && (bid_kind == HB_CTX_KIND_MARG) && (dec_horizon > HorizonMarg)) &&
                   (dec_horizon != {HorizonW{1'b0}})) begin
        dec_horizon <= dec_horizon - 1'b1;
      end
      if (rs_start) begin
        rec_granted    <= 1'b0;
        groups_granted <= {GroupW{1'b0}};
        rows_granted   <= {(RowW + 1) {1'b0}};
      end else if (granted) begin
        case (bid_kind)
          HB_CTX_KIND_REC:  rec_granted <= 1'b1;
          HB_CTX_KIND_DGRP: groups_granted <= groups_granted + 1'b1;
          default:          rows_granted <= rows_granted + 1'b1;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    pipe_kind[1]  <= bid_kind;
    pipe_index[1] <= bid_index;
    for (stage = 2; stage <= DataPipe; stage = stage + 1) begin
      pipe_kind[stage]  <= pipe_kind[stage-1];
      pipe_index[stage] <= pipe_index[stage-1];
    end
  end

  // context data
  wire arrive = pipe_valid[DataPipe] && !pipe_err[DataPipe];
  wire arrive_rec = arrive && (pipe_kind[DataPipe] == HB_CTX_KIND_REC);
  wire arrive_marg = arrive && (pipe_kind[DataPipe] == HB_CTX_KIND_MARG);
  wire arrive_dgrp = arrive && (pipe_kind[DataPipe] == HB_CTX_KIND_DGRP);
  wire tag_bad = (mem_rdata[HB_CTX_REC_TAG*HB_WORD_W+HB_WIN0_STREAM_LSB+:HB_STREAM_W] != rs_stream) ||
      (mem_rdata[HB_CTX_REC_TAG*HB_WORD_W+HB_CTX_TAG_EPOCH_LSB+:HB_EPOCH_W] != rs_epoch);
  wire ctx_bad = (pipe_valid[DataPipe] && pipe_err[DataPipe]) || (arrive_rec && tag_bad);
  wire dec_write = !arrive_marg && (dec_count != {GroupW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_in       <= 1'b0;
      rec_result   <= {HB_RESULT_W{1'b0}};
      marg_written <= {(RowW + 1) {1'b0}};
      dec_written  <= {(RowW + 1) {1'b0}};
      dec_count    <= {GroupW{1'b0}};
    end else if (rs_start) begin
      rec_in       <= 1'b0;
      marg_written <= {(RowW + 1) {1'b0}};
      dec_written  <= {(RowW + 1) {1'b0}};
      dec_count    <= {GroupW{1'b0}};
    end else begin
      if (arrive_rec && !tag_bad) begin
        rec_in     <= 1'b1;
        rec_result <= mem_rdata[HB_CTX_REC_RESULT*HB_WORD_W+:HB_RESULT_W];
      end
      if (arrive_marg) begin
        marg_written <= marg_written + 1'b1;
      end
      if (dec_write) begin
        dec_written <= dec_written + 1'b1;
      end
      if (arrive_dgrp) begin
        dec_count <= GroupFull;
      end else if (dec_write) begin
        dec_count <= dec_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (arrive_rec) begin
      for (word = 0; word < HB_EA_STATE_WORDS; word = word + 1) begin
        rec_state[word] <= mem_rdata[word*HB_WORD_W+:HB_WORD_W];
      end
    end
    if (arrive_dgrp) begin
      for (row = 0; row < HB_CTX_GROUP_ROWS; row = row + 1) begin
        dec_rows[row*HB_DEC_W+:HB_DEC_W] <= {
          mem_rdata[(2*row+1)*HB_WORD_W+:HalfBits], mem_rdata[2*row*HB_WORD_W+:HB_WORD_W]
        };
      end
    end else if (dec_write) begin
      dec_rows <= dec_rows >> HB_DEC_W;
    end
  end

  // outputs
  assign rs_bid_valid = bid;
  assign rs_bid_mask = (bid_kind == HB_CTX_KIND_REC) ? MaskRecord : MaskAll;
  assign rs_exe_valid = pipe_valid[ExePipe] && !pipe_err[ExePipe];
  assign rs_exe_mask = (pipe_kind[ExePipe] == HB_CTX_KIND_REC) ? MaskRecord : MaskAll;
  assign rs_exe_offset = (pipe_kind[ExePipe] == HB_CTX_KIND_REC) ? OffsetRec :
      (pipe_kind[ExePipe] == HB_CTX_KIND_DGRP) ?
      (OffsetDec + pipe_index[ExePipe]) : pipe_index[ExePipe];

  // Marginal rows go to the engine straight from the registered bank outputs,
  // and decision rows from the row buffer in the cycles between them.
  assign rs_cx_wr_valid = arrive_marg || dec_write;
  assign rs_cx_wr_row = arrive_marg ?
      (HB_ECX_MARG + {{(HB_ECX_ROW_W - RowW) {1'b0}}, pipe_index[DataPipe]}) :
      (dec_base + {{(HB_ECX_ROW_W - RowW - 1) {1'b0}}, dec_written});
  assign rs_cx_wr_data = arrive_marg ? mem_rdata :
      {{(BankDataW - HB_DEC_W) {1'b0}}, dec_rows[0+:HB_DEC_W]};

  assign rs_rec_load = arrive_rec && !tag_bad;
  assign rs_rec_in = rec_in;
  assign rs_rec_state = {rec_state[3], rec_state[2], rec_state[1], rec_state[0]};
  assign rs_reads_done = bank_reads_done;
  assign rs_rows_done = rec_in && (marg_written == RowsTotal) && (dec_written == RowsTotal);
  assign rs_pipe_empty = pipe_empty;
  assign rs_bad = ctx_bad;
  assign rs_dec_count = dec_count;
  assign rs_dec_arrive = arrive_dgrp;

endmodule
