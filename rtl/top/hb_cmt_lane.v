// Commit lane of one engine. When the engine reports done, the lane either
// asks for a discard (integrity error, disabled stream, old epoch) or, once its
// bank has a free slot, reads the 36 packed decision words and writes them into
// the slot while it collects the carry. It then waits for its commit cycle,
// which releases the engine, and holds the engine while the bank is full.
module hb_cmt_lane (
    input wire clk,
    input wire rst_n,

    // engine, of whose WIN0 word the lane keeps only the frame fields, and
    // whose packed read leaves bits 63:48 zero
    input  wire [ 1:0] eng_state,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] eng_win,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [23:0] eng_result,
    output wire        lane_rd_valid,
    output wire [10:0] lane_rd_addr,
    input  wire        eng_rd_data_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] eng_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // stream state
    input wire [ 15:0] cfg_enabled,
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [ 31:0] ctab_active_m,
    input wire [ 35:0] ctab_active_n,

    // output-buffer bank
    output wire        lane_wr_valid,
    output wire [ 7:0] lane_wr_addr,
    output wire [47:0] lane_wr_data,
    input  wire        lane_frame_read,
    output wire        lane_slot_free,

    // commit request
    output wire         lane_req,
    output wire         lane_discard,
    output wire [  3:0] lane_stream,
    output wire [  7:0] lane_epoch,
    output wire [ 15:0] lane_wseq,
    output wire [  7:0] lane_erase,
    output wire [ 23:0] lane_result,
    output wire [143:0] lane_carry,
    output wire [  8:0] lane_n,
    output wire [  7:0] lane_m,
    output wire [  1:0] lane_slot,
    input  wire         lane_done,
    input  wire         lane_framed
);
  `include "hb_defs.vh"

  localparam integer WORD_W = 6;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_CHECK = 2'd1;
  localparam [STATE_W-1:0] ST_READ = 2'd2;
  localparam [STATE_W-1:0] ST_REQ = 2'd3;

  reg [STATE_W-1:0] lane_state;
  reg lane_hold;
  reg lane_discard_q;
  reg [HB_STREAM_W-1:0] lane_stream_q;
  reg [HB_EPOCH_W-1:0] lane_epoch_q;
  reg [HB_WSEQ_W-1:0] lane_wseq_q;
  reg [HB_ROUNDS-1:0] lane_erase_q;
  reg [HB_RESULT_W-1:0] lane_result_q;
  reg [HB_QUBIT_W-1:0] lane_n_q;
  reg [HB_CHECK_W-1:0] lane_m_q;

  // stream check
  wire stream_ok = cfg_enabled[lane_stream_q] &&
      (cfg_epoch[lane_stream_q*HB_EPOCH_W+:HB_EPOCH_W] == lane_epoch_q);
  wire discard = lane_result_q[HB_RES_INTEGRITY_BIT] || !stream_ok;
  wire [HB_CLASS_W-1:0] win_class = cfg_class[lane_stream_q*HB_CLASS_W+:HB_CLASS_W];
  wire eng_done = (eng_state == HB_ESTATE_DONE);

  // read issue and latency
  reg [WORD_W-1:0] lane_issue_b;
  reg [HB_EACC_RD_LAT-1:0] lane_rd_pipe;
  wire issue = (lane_state == ST_READ) && (lane_issue_b != HB_VAR_CYCLES[WORD_W-1:0]);
  // The read-data valid is shared with the context manager's reads of stopped
  // engines, so it counts only when this lane has a read due.
  wire arrive = lane_rd_pipe[HB_EACC_RD_LAT-1] && eng_rd_data_valid;

  // frame slots and carry
  wire slot_free;
  wire captured_all;

  hb_cmt_slot u_slot (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_restart     (lane_state == ST_CHECK),
      .slot_arrive      (arrive),
      .slot_data        (eng_rd_data[HB_PACKED_W-1:0]),
      .slot_wr_valid    (lane_wr_valid),
      .slot_wr_addr     (lane_wr_addr),
      .slot_wr_data     (lane_wr_data),
      .slot_captured_all(captured_all),
      .lane_framed      (lane_framed),
      .lane_frame_read  (lane_frame_read),
      .slot_free        (slot_free),
      .slot_index       (lane_slot),
      .slot_carry       (lane_carry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state     <= ST_IDLE;
      lane_hold      <= 1'b0;
      lane_discard_q <= 1'b0;
      lane_stream_q  <= {HB_STREAM_W{1'b0}};
      lane_epoch_q   <= {HB_EPOCH_W{1'b0}};
      lane_wseq_q    <= {HB_WSEQ_W{1'b0}};
      lane_erase_q   <= {HB_ROUNDS{1'b0}};
      lane_result_q  <= {HB_RESULT_W{1'b0}};
      lane_n_q       <= {HB_QUBIT_W{1'b0}};
      lane_m_q       <= {HB_CHECK_W{1'b0}};
      lane_issue_b   <= {WORD_W{1'b0}};
    end else begin
      lane_hold <= lane_done;
      case (lane_state)
        ST_IDLE: begin
          if (eng_done && !lane_hold) begin
            lane_stream_q <= eng_win[HB_WIN0_STREAM_LSB+:HB_STREAM_W];
            lane_epoch_q  <= eng_win[HB_WIN0_EPOCH_LSB+:HB_EPOCH_W];
            lane_wseq_q   <= eng_win[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W];
            lane_erase_q  <= eng_win[HB_WIN0_ERASE_LSB+:HB_ROUNDS];
            lane_result_q <= eng_result;
            lane_state    <= ST_CHECK;
          end
        end

        // wait for a slot, retire on disable
        ST_CHECK: begin
          if (discard) begin
            lane_discard_q <= 1'b1;
            lane_state     <= ST_REQ;
          end else if (slot_free) begin
            lane_discard_q <= 1'b0;
            lane_n_q       <= ctab_active_n[win_class*HB_QUBIT_W+:HB_QUBIT_W];
            lane_m_q       <= ctab_active_m[win_class*HB_CHECK_W+:HB_CHECK_W];
            lane_issue_b   <= {WORD_W{1'b0}};
            lane_state     <= ST_READ;
          end
        end

        ST_READ: begin
          if (issue) begin
            lane_issue_b <= lane_issue_b + 1'b1;
          end
          if (captured_all) begin
            lane_state <= ST_REQ;
          end
        end

        ST_REQ: begin
          if (lane_done) begin
            lane_state <= ST_IDLE;
          end
        end

        default: lane_state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_rd_pipe <= {HB_EACC_RD_LAT{1'b0}};
    end else begin
      lane_rd_pipe <= {lane_rd_pipe[HB_EACC_RD_LAT-2:0], issue};
    end
  end

  assign lane_rd_valid  = issue;
  assign lane_rd_addr   = HB_EA_PACKED + {{(HB_EACC_ADDR_W - WORD_W) {1'b0}}, lane_issue_b};
  assign lane_slot_free = slot_free;

  assign lane_req       = (lane_state == ST_REQ);
  assign lane_discard   = lane_discard_q;
  assign lane_stream    = lane_stream_q;
  assign lane_epoch     = lane_epoch_q;
  assign lane_wseq      = lane_wseq_q;
  assign lane_erase     = lane_erase_q;
  assign lane_result    = lane_result_q;
  assign lane_n         = lane_n_q;
  assign lane_m         = lane_m_q;

endmodule
