// Soft prior tables of the eight copies, sixteen converted priors each. The
// host path writes one entry after its conversion and reads entries back,
// and the load read path takes every copy's table from these flops.
module hb_ctab_soft (
    input wire clk,
    input wire rst_n,

    // one converted entry
    input wire       soft_wr_valid,
    input wire [2:0] soft_wr_copy,
    input wire [3:0] soft_wr_entry,
    input wire [8:0] soft_wr_prior,

    // host read-back
    input  wire [2:0] soft_rd_copy,
    input  wire [3:0] soft_rd_entry,
    output wire [8:0] soft_rd_prior,

    // entry k of copy c in bits [9(16c+k)+8 : 9(16c+k)]
    output wire [1151:0] copy_soft
);
  `include "hb_defs.vh"

  localparam integer ENTRIES = HB_SOFT_ENTRIES;
  localparam integer TABLE_W = ENTRIES * HB_PRIOR_W;

  reg [HB_NUM_COPIES*TABLE_W-1:0] soft_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_q <= {(HB_NUM_COPIES * TABLE_W) {1'b0}};
    end else if (soft_wr_valid) begin
      soft_q[TABLE_W*soft_wr_copy+HB_PRIOR_W*soft_wr_entry+:HB_PRIOR_W] <= soft_wr_prior;
    end
  end

  assign soft_rd_prior = soft_q[TABLE_W*soft_rd_copy+HB_PRIOR_W*soft_rd_entry+:HB_PRIOR_W];
  assign copy_soft     = soft_q;

endmodule
