// Per-stream event counters, 32 bits and wrapping
module hb_csr_counters (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] cnt_window_inc,
    input  wire [15:0] cnt_iter_inc,
    input  wire [15:0] cnt_preempt_inc,
    input  wire [15:0] cnt_miss_inc,
    input  wire [15:0] cnt_unconv_inc,
    input  wire [15:0] cnt_clear,
    input  wire [ 3:0] cnt_rd_stream,
    input  wire [ 2:0] cnt_rd_index,
    output wire [31:0] cnt_rd_data
);
  `include "hb_defs.vh"

  localparam integer KINDS = 5;
  localparam integer COUNT_W = 32;
  localparam integer KIND_W = 3;

  wire [KINDS*HB_NUM_STREAMS-1:0] increment = {
    cnt_unconv_inc, cnt_miss_inc, cnt_preempt_inc, cnt_iter_inc, cnt_window_inc
  };

  wire [COUNT_W-1:0] count[0:KINDS*HB_NUM_STREAMS-1];

  genvar g_counter;
  generate
    for (
        g_counter = 0; g_counter < KINDS * HB_NUM_STREAMS; g_counter = g_counter + 1
    ) begin : g_count
      reg [COUNT_W-1:0] count_q;

      // A clear in the same cycle as an increment leaves that increment counted.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= {COUNT_W{1'b0}};
        else if (cnt_clear[g_counter%HB_NUM_STREAMS])
          count_q <= {{(COUNT_W - 1) {1'b0}}, increment[g_counter]};
        else if (increment[g_counter]) count_q <= count_q + 1'b1;
      end

      assign count[g_counter] = count_q;
    end
  endgenerate

  // unused indices read zero
  wire [KIND_W-1:0] last_kind = KINDS[KIND_W-1:0] - 1'b1;
  assign cnt_rd_data = (cnt_rd_index > last_kind) ? {COUNT_W{1'b0}} :
      count[{cnt_rd_index, cnt_rd_stream}];

endmodule
