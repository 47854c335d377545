// Schedule broadcast of one class copy to the engines' schedule caches. We read
// the copy's 144 schedule words in table order, one per granted cycle, and
// each word leaves on the broadcast outputs from a register one cycle after it
// reaches the shared read register. Done pulses with the last word.
module hb_ctab_bcast (
    input wire clk,
    input wire rst_n,

    input  wire       bcast_start,
    input  wire [2:0] bcast_copy,
    output wire       bcast_done,

    // table SRAM reads
    output wire        bcast_rd_valid,
    input  wire        bcast_rd_grant,
    output wire [10:0] bcast_rd_addr,
    input  wire [63:0] bcast_rd_data_s2,

    // broadcast to the engines
    output wire        sc_wr_valid,
    output wire [ 2:0] sc_wr_copy,
    output wire [ 5:0] sc_wr_row,
    output wire [ 1:0] sc_wr_word,
    output wire [63:0] sc_wr_data
);
  `include "hb_defs.vh"

  localparam integer WORD_INDEX_W = 8;
  localparam integer SCHED_WORDS = HB_VAR_CYCLES * HB_SCHED_WORDS;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = SCHED_WORDS[WORD_INDEX_W-1:0] - 1'b1;

  // issue
  reg                     bcast_busy_q;
  reg  [   HB_COPY_W-1:0] bcast_copy_q;
  reg  [WORD_INDEX_W-1:0] issue_word_q;

  wire                    issue_fire = bcast_busy_q && bcast_rd_grant;
  wire                    issue_last = issue_fire && (issue_word_q == LAST_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_busy_q <= 1'b0;
      bcast_copy_q <= {HB_COPY_W{1'b0}};
      issue_word_q <= {WORD_INDEX_W{1'b0}};
    end else if (bcast_start) begin
      bcast_busy_q <= 1'b1;
      bcast_copy_q <= bcast_copy;
      issue_word_q <= {WORD_INDEX_W{1'b0}};
    end else if (issue_fire) begin
      issue_word_q <= issue_word_q + 1'b1;
      if (issue_last) bcast_busy_q <= 1'b0;
    end
  end

  // read tags
  reg                    tag_valid_s1;
  reg [WORD_INDEX_W-1:0] tag_word_s1;
  reg                    tag_valid_s2;
  reg [WORD_INDEX_W-1:0] tag_word_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s1 <= 1'b0;
      tag_word_s1  <= {WORD_INDEX_W{1'b0}};
      tag_valid_s2 <= 1'b0;
      tag_word_s2  <= {WORD_INDEX_W{1'b0}};
    end else begin
      tag_valid_s1 <= issue_fire;
      tag_word_s1  <= issue_word_q;
      tag_valid_s2 <= tag_valid_s1;
      tag_word_s2  <= tag_word_s1;
    end
  end

  // The outputs run to all four engines, so they leave from flops.
  reg                    out_valid_s3;
  reg [WORD_INDEX_W-1:0] out_word_s3;
  reg [   HB_WORD_W-1:0] out_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s3 <= 1'b0;
      out_word_s3  <= {WORD_INDEX_W{1'b0}};
    end else begin
      out_valid_s3 <= tag_valid_s2;
      out_word_s3  <= tag_word_s2;
    end
  end

  always @(posedge clk) begin
    if (tag_valid_s2) out_data_s3 <= bcast_rd_data_s2;
  end

  assign bcast_rd_valid = bcast_busy_q;
  assign bcast_rd_addr  = {bcast_copy_q, issue_word_q};
  assign bcast_done     = out_valid_s3 && (out_word_s3 == LAST_WORD);

  assign sc_wr_valid    = out_valid_s3;
  assign sc_wr_copy     = bcast_copy_q;
  assign sc_wr_row      = out_word_s3[WORD_INDEX_W-1:HB_SC_WORD_W];
  assign sc_wr_word     = out_word_s3[HB_SC_WORD_W-1:0];
  assign sc_wr_data     = out_data_s3;

endmodule
