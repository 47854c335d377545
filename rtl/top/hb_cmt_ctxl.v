// Commit lane of the context manager, for windows committed without an
// engine. A window is taken only while the bank has a free slot, because its
// 36 packed words follow without backpressure. The words go into the slot and
// the carry as they arrive, and the stream is checked in the commit cycle. A
// drop from the context manager turns the window into a discard that leaves
// no frame, up to and including its commit cycle.
module hb_cmt_ctxl (
    input wire clk,
    input wire rst_n,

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

    // class sizes
    input wire [31:0] cfg_class,
    input wire [31:0] ctab_active_m,
    input wire [35:0] ctab_active_n,

    // output-buffer bank
    output wire        lane_wr_valid,
    output wire [ 7:0] lane_wr_addr,
    output wire [47:0] lane_wr_data,
    input  wire        lane_frame_read,
    output wire        lane_slot_free,

    // commit request
    output wire         lane_req,
    output wire         lane_dropped,
    output wire         lane_carry_done,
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

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_TAKE = 2'd1;
  localparam [STATE_W-1:0] ST_REQ = 2'd2;

  reg [STATE_W-1:0] ctxl_state;
  reg ctxl_dropped_q;
  reg ctxl_carry_done_q;
  reg [HB_STREAM_W-1:0] ctxl_stream_q;
  reg [HB_EPOCH_W-1:0] ctxl_epoch_q;
  reg [HB_WSEQ_W-1:0] ctxl_wseq_q;
  reg [HB_ROUNDS-1:0] ctxl_erase_q;
  reg [HB_RESULT_W-1:0] ctxl_result_q;
  reg [HB_QUBIT_W-1:0] ctxl_n_q;
  reg [HB_CHECK_W-1:0] ctxl_m_q;

  // window hand-over
  wire take = ctxc_valid && ctxc_ready;
  wire [HB_CLASS_W-1:0] take_class = cfg_class[ctxc_stream*HB_CLASS_W+:HB_CLASS_W];
  wire arrive = ctxc_word_valid && (ctxl_state == ST_TAKE);
  wire holding = (ctxl_state != ST_IDLE);

  // frame slots and carry
  wire slot_free;
  wire captured_all;

  hb_cmt_slot u_slot (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_restart     (take),
      .slot_arrive      (arrive),
      .slot_data        (ctxc_word),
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
      ctxl_state        <= ST_IDLE;
      ctxl_dropped_q    <= 1'b0;
      ctxl_carry_done_q <= 1'b0;
      ctxl_stream_q     <= {HB_STREAM_W{1'b0}};
      ctxl_epoch_q      <= {HB_EPOCH_W{1'b0}};
      ctxl_wseq_q       <= {HB_WSEQ_W{1'b0}};
      ctxl_erase_q      <= {HB_ROUNDS{1'b0}};
      ctxl_result_q     <= {HB_RESULT_W{1'b0}};
      ctxl_n_q          <= {HB_QUBIT_W{1'b0}};
      ctxl_m_q          <= {HB_CHECK_W{1'b0}};
    end else begin
      case (ctxl_state)
        ST_IDLE: begin
          if (take) begin
            ctxl_dropped_q    <= 1'b0;
            ctxl_carry_done_q <= ctxc_carry_done;
            ctxl_stream_q     <= ctxc_stream;
            ctxl_epoch_q      <= ctxc_epoch;
            ctxl_wseq_q       <= ctxc_wseq;
            ctxl_erase_q      <= ctxc_erase;
            ctxl_result_q     <= ctxc_result;
            ctxl_n_q          <= ctab_active_n[take_class*HB_QUBIT_W+:HB_QUBIT_W];
            ctxl_m_q          <= ctab_active_m[take_class*HB_CHECK_W+:HB_CHECK_W];
            ctxl_state        <= ST_TAKE;
          end
        end

        // A dropped window asks for its commit cycle at once, and the words
        // still on their way are not written.
        ST_TAKE: begin
          if (ctxc_drop) begin
            ctxl_dropped_q <= 1'b1;
          end
          if (captured_all || ctxc_drop) begin
            ctxl_state <= ST_REQ;
          end
        end

        ST_REQ: begin
          if (ctxc_drop) begin
            ctxl_dropped_q <= 1'b1;
          end
          if (lane_done) begin
            ctxl_state <= ST_IDLE;
          end
        end

        default: ctxl_state <= ST_IDLE;
      endcase
    end
  end

  assign ctxc_ready      = (ctxl_state == ST_IDLE) && slot_free;
  assign lane_slot_free  = slot_free;

  // A drop in the commit cycle itself still counts, so it is passed on as it comes.
  assign lane_req        = (ctxl_state == ST_REQ);
  assign lane_dropped    = holding && (ctxl_dropped_q || ctxc_drop);
  assign lane_carry_done = ctxl_carry_done_q;
  assign lane_stream     = ctxl_stream_q;
  assign lane_epoch      = ctxl_epoch_q;
  assign lane_wseq       = ctxl_wseq_q;
  assign lane_erase      = ctxl_erase_q;
  assign lane_result     = ctxl_result_q;
  assign lane_n          = ctxl_n_q;
  assign lane_m          = ctxl_m_q;

endmodule
