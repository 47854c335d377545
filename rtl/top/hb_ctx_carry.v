// Carry of every stream: the measurement flips of the last committed round,
// folded into round 0 of the stream's next window
module hb_ctx_carry (
    input wire clk,

    // stream lifetime
    input wire [ 15:0] cfg_enable_pulse,
    input wire [127:0] cfg_epoch,

    // writes from the commit unit
    input wire         carry_wr_valid,
    input wire [  3:0] carry_wr_stream,
    input wire [  7:0] carry_wr_epoch,
    input wire [143:0] carry_wr_data,

    // folds of never-dispatched windows
    input wire         carry_fold_valid,
    input wire [  3:0] carry_fold_stream,
    input wire [  7:0] carry_fold_epoch,
    input wire [143:0] carry_fold_data,

    // carry reads
    input  wire [ 19:0] carry_rd_stream,
    output wire [719:0] carry_rd_data
);
  `include "hb_defs.vh"

  localparam integer Readers = 5;

  reg     [HB_NUM_STREAMS*HB_MAX_CHECKS-1:0] carry_store;
  integer                                    s;
  genvar r;

  // Enable clears the carry and a write of an older epoch is dropped. There
  // is no reset, because every stream starts with an enable. A fold never
  // meets a commit-unit write of the same stream.
  always @(posedge clk) begin
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin
      if (cfg_enable_pulse[s]) begin
        carry_store[s*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= {HB_MAX_CHECKS{1'b0}};
      end else if (carry_wr_valid && (carry_wr_stream == s[HB_STREAM_W-1:0]) &&
                   (carry_wr_epoch == cfg_epoch[s*HB_EPOCH_W+:HB_EPOCH_W])) begin
        carry_store[s*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= carry_wr_data;
      end else if (carry_fold_valid && (carry_fold_stream == s[HB_STREAM_W-1:0]) &&
                   (carry_fold_epoch == cfg_epoch[s*HB_EPOCH_W+:HB_EPOCH_W])) begin
        carry_store[s*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= carry_fold_data;
      end
    end
  end

  generate
    for (r = 0; r < Readers; r = r + 1) begin : g_read
      wire [HB_STREAM_W-1:0] read_stream = carry_rd_stream[r*HB_STREAM_W+:HB_STREAM_W];
      assign carry_rd_data[r*HB_MAX_CHECKS+:HB_MAX_CHECKS] =
          carry_store[read_stream*HB_MAX_CHECKS+:HB_MAX_CHECKS];
    end
  endgenerate

endmodule
