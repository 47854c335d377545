// Commit arbiter. Lanes with a finished window are picked round robin, one per
// cycle, into a register stage, and the cycle after that is the window's
// commit cycle. There the stream is checked again, the late flag is sampled,
// the header is written into the lane's slot and every commit effect is
// driven, so a disable before the commit cycle still retires the window. A
// lane's drop is looked at live in the commit cycle, so a drop up to that
// cycle retires the window quietly, without a frame, a log entry or a halt.
module hb_cmt_arb (
    input wire clk,
    input wire rst_n,

    // lane requests
    input  wire [  4:0] lane_req,
    input  wire [  4:0] lane_discard,
    input  wire [  4:0] lane_dropped,
    input  wire [  4:0] lane_carry_done,
    input  wire [ 19:0] lane_stream,
    input  wire [ 39:0] lane_epoch,
    input  wire [ 79:0] lane_wseq,
    input  wire [ 39:0] lane_erase,
    input  wire [119:0] lane_result,
    input  wire [719:0] lane_carry,
    input  wire [ 44:0] lane_n,
    input  wire [ 39:0] lane_m,
    input  wire [  9:0] lane_slot,
    output wire [  4:0] lane_done,
    output wire [  4:0] lane_framed,

    // stream state
    input wire [ 15:0] cfg_enabled,
    input wire [127:0] cfg_epoch,
    input wire [ 15:0] stream_late,

    // header write and frame order
    output wire        hdr_wr_valid,
    output wire [ 2:0] hdr_wr_lane,
    output wire [ 7:0] hdr_wr_addr,
    output wire [63:0] hdr_wr_data,
    output wire        order_push,
    output wire [ 2:0] order_lane,
    output wire [ 8:0] order_n,
    output wire [ 7:0] order_m,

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

    output wire        cmt_err_valid,
    output wire [ 4:0] cmt_err_code,
    output wire [ 3:0] cmt_err_stream,
    output wire [15:0] cmt_err_detail
);
  `include "hb_defs.vh"

  localparam integer SLOT_W = 2;
  localparam integer WORD_W = 6;

  // pick stage
  reg arb_valid_s2;
  reg [HB_CMT_LANE_W-1:0] arb_lane_s2;
  reg [HB_CMT_LANE_W-1:0] arb_last;

  wire [HB_CMT_LANES-1:0] lane_s2_bit = arb_valid_s2 ?
      ({{(HB_CMT_LANES - 1) {1'b0}}, 1'b1} << arb_lane_s2) : {HB_CMT_LANES{1'b0}};
  wire [HB_CMT_LANES-1:0] pick_req = lane_req & ~lane_s2_bit;

  reg pick_valid;
  reg [HB_CMT_LANE_W-1:0] pick_lane;
  integer l;

  // The lowest lane above the last pick wins, else the lowest lane.
  always @(*) begin
    pick_valid = 1'b0;
    pick_lane  = {HB_CMT_LANE_W{1'b0}};
    for (l = HB_CMT_LANES - 1; l >= 0; l = l - 1) begin
      if (pick_req[l]) begin
        pick_valid = 1'b1;
        pick_lane  = l[HB_CMT_LANE_W-1:0];
      end
    end
    for (l = HB_CMT_LANES - 1; l >= 0; l = l - 1) begin
      if (pick_req[l] && (l[HB_CMT_LANE_W-1:0] > arb_last)) begin
        pick_lane = l[HB_CMT_LANE_W-1:0];
      end
    end
  end

  // window of the picked lane
  reg arb_discard_s2;
  reg arb_carry_done_s2;
  reg [HB_STREAM_W-1:0] arb_stream_s2;
  reg [HB_EPOCH_W-1:0] arb_epoch_s2;
  reg [HB_WSEQ_W-1:0] arb_wseq_s2;
  reg [HB_ROUNDS-1:0] arb_erase_s2;
  reg [HB_RESULT_W-1:0] arb_result_s2;
  reg [HB_MAX_CHECKS-1:0] arb_carry_s2;
  reg [HB_QUBIT_W-1:0] arb_n_s2;
  reg [HB_CHECK_W-1:0] arb_m_s2;
  reg [SLOT_W-1:0] arb_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid_s2      <= 1'b0;
      arb_lane_s2       <= {HB_CMT_LANE_W{1'b0}};
      arb_last          <= {HB_CMT_LANE_W{1'b0}};
      arb_discard_s2    <= 1'b0;
      arb_carry_done_s2 <= 1'b0;
      arb_stream_s2     <= {HB_STREAM_W{1'b0}};
      arb_epoch_s2      <= {HB_EPOCH_W{1'b0}};
      arb_wseq_s2       <= {HB_WSEQ_W{1'b0}};
      arb_erase_s2      <= {HB_ROUNDS{1'b0}};
      arb_result_s2     <= {HB_RESULT_W{1'b0}};
      arb_n_s2          <= {HB_QUBIT_W{1'b0}};
      arb_m_s2          <= {HB_CHECK_W{1'b0}};
      arb_slot_s2       <= {SLOT_W{1'b0}};
    end else begin
      arb_valid_s2 <= pick_valid;
      if (pick_valid) begin
        arb_lane_s2       <= pick_lane;
        arb_last          <= pick_lane;
        arb_discard_s2    <= lane_discard[pick_lane];
        arb_carry_done_s2 <= lane_carry_done[pick_lane];
        arb_stream_s2     <= lane_stream[pick_lane*HB_STREAM_W+:HB_STREAM_W];
        arb_epoch_s2      <= lane_epoch[pick_lane*HB_EPOCH_W+:HB_EPOCH_W];
        arb_wseq_s2       <= lane_wseq[pick_lane*HB_WSEQ_W+:HB_WSEQ_W];
        arb_erase_s2      <= lane_erase[pick_lane*HB_ROUNDS+:HB_ROUNDS];
        arb_result_s2     <= lane_result[pick_lane*HB_RESULT_W+:HB_RESULT_W];
        arb_n_s2          <= lane_n[pick_lane*HB_QUBIT_W+:HB_QUBIT_W];
        arb_m_s2          <= lane_m[pick_lane*HB_CHECK_W+:HB_CHECK_W];
        arb_slot_s2       <= lane_slot[pick_lane*SLOT_W+:SLOT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      arb_carry_s2 <= lane_carry[pick_lane*HB_MAX_CHECKS+:HB_MAX_CHECKS];
    end
  end

  // commit cycle: retire or commit
  wire stream_enabled = cfg_enabled[arb_stream_s2];
  wire epoch_ok = (cfg_epoch[arb_stream_s2*HB_EPOCH_W+:HB_EPOCH_W] == arb_epoch_s2);
  wire integrity = arb_result_s2[HB_RES_INTEGRITY_BIT];
  wire dropped = lane_dropped[arb_lane_s2];
  wire drop = arb_discard_s2 || dropped || integrity || !stream_enabled || !epoch_ok;
  wire commit = arb_valid_s2 && !drop;
  wire discarding = arb_valid_s2 && drop;
  wire disc_logged = discarding && !dropped && stream_enabled && (integrity || !epoch_ok);
  wire [HB_ERR_CODE_W-1:0] disc_code = epoch_ok ? HB_ERR_INTEGRITY : HB_ERR_TAG_MISMATCH;
  wire late = stream_late[arb_stream_s2];
  wire truncated = arb_result_s2[HB_RES_TRUNC_BIT];

  // A truncated window counts as a miss even when it is committed by its
  // deadline, and the late flag says only whether the commit cycle is past it.
  wire miss = late || truncated;

  wire [HB_NUM_STREAMS-1:0] stream_bit = {{(HB_NUM_STREAMS - 1) {1'b0}}, 1'b1} << arb_stream_s2;
  wire [HB_CMT_LANES-1:0] lane_bit = {{(HB_CMT_LANES - 1) {1'b0}}, 1'b1} << arb_lane_s2;

  // header beat
  wire [HB_WORD_W-1:0] header;
  assign header[HB_FRM_STREAM_LSB+:HB_STREAM_W] = arb_stream_s2;
  assign header[HB_FRM_WSEQ_LSB-1:HB_STREAM_W] = {(HB_FRM_WSEQ_LSB - HB_STREAM_W) {1'b0}};
  assign header[HB_FRM_WSEQ_LSB+:HB_WSEQ_W] = arb_wseq_s2;
  assign header[HB_FRM_ITER_LSB+:HB_ITER_W] = arb_result_s2[HB_RES_ITER_LSB+:HB_ITER_W];
  assign header[HB_FRM_LEGS_LSB+:HB_LEG_W] = arb_result_s2[HB_RES_LEGS_LSB+:HB_LEG_W];
  assign header[HB_FRM_SOL_LSB+:HB_SOL_W] = arb_result_s2[HB_RES_SOL_LSB+:HB_SOL_W];
  assign header[HB_FRM_UNCONV_BIT] = arb_result_s2[HB_RES_UNCONV_BIT];
  assign header[HB_FRM_ERASE_BIT] = |arb_erase_s2;
  assign header[HB_FRM_LATE_BIT] = late;
  assign header[HB_FRM_TRUNC_BIT] = truncated;
  assign header[HB_FRM_ERASE_ROUNDS_LSB-1:HB_FRM_TRUNC_BIT+1] =
      {(HB_FRM_ERASE_ROUNDS_LSB - HB_FRM_TRUNC_BIT - 1) {1'b0}};
  assign header[HB_FRM_ERASE_ROUNDS_LSB+:HB_ROUNDS] = arb_erase_s2;

  // carry below m
  wire [HB_MAX_CHECKS-1:0] carry_mask;

  genvar g;
  generate
    for (g = 0; g < HB_MAX_CHECKS; g = g + 1) begin : g_carry
      assign carry_mask[g] = (g < arb_m_s2);
    end
  endgenerate

  assign lane_done = arb_valid_s2 ? lane_bit : {HB_CMT_LANES{1'b0}};
  assign lane_framed = commit ? lane_bit : {HB_CMT_LANES{1'b0}};

  assign hdr_wr_valid = commit;
  assign hdr_wr_lane = arb_lane_s2;
  assign hdr_wr_addr = {arb_slot_s2, {WORD_W{1'b0}}};
  assign hdr_wr_data = header;
  assign order_push = commit;
  assign order_lane = arb_lane_s2;
  assign order_n = arb_n_s2;
  assign order_m = arb_m_s2;

  assign release_valid = commit;
  assign release_stream = arb_stream_s2;
  assign release_epoch = arb_epoch_s2;
  assign carry_wr_valid = commit && !arb_carry_done_s2;
  assign carry_wr_stream = arb_stream_s2;
  assign carry_wr_epoch = arb_epoch_s2;
  assign carry_wr_data = arb_carry_s2 & carry_mask;
  assign cmt_ref_clr = (commit || (discarding && epoch_ok)) ? stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cmt_halt_set = disc_logged ? stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cmt_done_valid = arb_valid_s2;
  assign cmt_done_stream = arb_stream_s2;

  assign cnt_window_inc = commit ? stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cnt_miss_inc = (commit && miss) ? stream_bit : {HB_NUM_STREAMS{1'b0}};
  assign cnt_unconv_inc    = (commit && arb_result_s2[HB_RES_UNCONV_BIT]) ? stream_bit :
      {HB_NUM_STREAMS{1'b0}};
  assign cmt_irq_integrity = disc_logged;

  assign cmt_err_valid = disc_logged || (commit && miss);
  assign cmt_err_code = discarding ? disc_code : HB_ERR_DEADLINE;
  assign cmt_err_stream = arb_stream_s2;
  assign cmt_err_detail = arb_wseq_s2;

endmodule
