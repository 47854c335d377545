// Decision memory: four regions of 36 words in two 256x48 RAMs, with positions
// 0 to 5 in u_dec0 and 6 to 11 in u_dec1 and word b of region r at address
// 64r + b. Each region plays one role (scratch of even passes, scratch of odd
// passes, best solution, best unconverged), and a promotion swaps two roles
// without moving data. The packed commit read, which keeps rounds 0 to 3 only,
// and the wide context port take both RAMs in one access.
module hb_relay_dec (
    input wire clk,
    input wire rst_n,

    // pass decisions
    input wire        rly_pass_active,
    input wire        rly_pass_parity,
    input wire        vnu_out_valid,
    input wire [ 5:0] vnu_out_b,
    input wire [95:0] vnu_out_dec,

    // promotion of the scanned pass
    input wire rly_promote_sol,
    input wire rly_promote_unc,
    input wire rly_have_sol,

    // port gates
    input wire rly_acc_rd_open,
    input wire rly_acc_wr_open,

    // committed decision reads
    input  wire        acc_rd_valid,
    input  wire [10:0] acc_rd_addr,
    output wire [63:0] rly_dec_rdata,

    // wide context port
    input  wire        cx_rd_valid,
    input  wire        cx_wr_valid,
    input  wire        cx_unc,
    input  wire [ 5:0] cx_b,
    input  wire [95:0] cx_wdata,
    output wire [95:0] cx_rdata
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HalfW = HB_DEC_W / 2;
  localparam integer RamWords = 256;
  localparam integer RamAddrW = 8;
  localparam integer RegionW = 2;
  localparam integer WindowW = 7;
  localparam integer WindowWords = 2 * HB_VAR_CYCLES;

  // region of each role
  reg  [RegionW-1:0] rly_region_even;
  reg  [RegionW-1:0] rly_region_odd;
  reg  [RegionW-1:0] rly_region_sol;
  reg  [RegionW-1:0] rly_region_unc;

  wire [RegionW-1:0] rly_region_pass = rly_pass_parity ? rly_region_odd : rly_region_even;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_region_even <= 2'd0;
      rly_region_odd  <= 2'd1;
      rly_region_sol  <= 2'd2;
      rly_region_unc  <= 2'd3;
    end else if (rly_promote_sol) begin
      rly_region_sol <= rly_region_pass;
      if (rly_pass_parity) begin
        rly_region_odd <= rly_region_sol;
      end else begin
        rly_region_even <= rly_region_sol;
      end
    end else if (rly_promote_unc) begin
      rly_region_unc <= rly_region_pass;
      if (rly_pass_parity) begin
        rly_region_odd <= rly_region_unc;
      end else begin
        rly_region_even <= rly_region_unc;
      end
    end
  end

  // access decode
  wire [WindowW-1:0] rly_acc_offset = acc_rd_addr[WindowW-1:0];
  wire rly_acc_in_window = rly_acc_offset < WindowWords[WindowW-1:0];
  wire rly_acc_commit = acc_rd_addr[HB_EACC_ADDR_W-1:WindowW]
                        == HB_EA_COMMIT[HB_EACC_ADDR_W-1:WindowW];
  wire rly_acc_packed = (acc_rd_addr[HB_EACC_ADDR_W-1:HB_VCYC_W]
                         == HB_EA_PACKED[HB_EACC_ADDR_W-1:HB_VCYC_W])
                        & (acc_rd_addr[HB_VCYC_W-1:0] < HB_VAR_CYCLES[HB_VCYC_W-1:0]);
  wire [RegionW-1:0] rly_acc_region = rly_have_sol ? rly_region_sol : rly_region_unc;
  wire rly_acc_half = rly_acc_offset[0];
  wire [HB_VCYC_W-1:0] rly_acc_word = rly_acc_packed ? acc_rd_addr[HB_VCYC_W-1:0]
                                                     : rly_acc_offset[WindowW-1:1];

  wire rly_acc_rd_split = acc_rd_valid & rly_acc_rd_open & rly_acc_in_window & rly_acc_commit;
  wire rly_acc_rd_packed = acc_rd_valid & rly_acc_rd_open & rly_acc_packed;

  // wide rows of the kept regions
  wire rly_cx_rd = cx_rd_valid & rly_acc_rd_open;
  wire rly_cx_wr = cx_wr_valid & rly_acc_wr_open;
  wire rly_cx = rly_cx_rd | rly_cx_wr;
  wire [RegionW-1:0] rly_cx_region = cx_unc ? rly_region_unc : rly_region_sol;

  wire rly_acc_rd = rly_acc_rd_split | rly_acc_rd_packed;

  // RAM port, pass or context ports
  wire rly_pass_wr = vnu_out_valid & rly_pass_active;
  wire [RamAddrW-1:0] rly_ram_addr = rly_pass_wr ? {rly_region_pass, vnu_out_b} :
      rly_cx ? {rly_cx_region, cx_b} : {rly_acc_region, rly_acc_word};
  wire rly_ram_en0 = rly_pass_wr | rly_cx | rly_acc_rd_packed | (rly_acc_rd_split & ~rly_acc_half);
  wire rly_ram_en1 = rly_pass_wr | rly_cx | rly_acc_rd_packed | (rly_acc_rd_split & rly_acc_half);
  wire rly_ram_we = rly_pass_wr | rly_cx_wr;
  wire [HB_DEC_W-1:0] rly_ram_wdata = rly_pass_wr ? vnu_out_dec : cx_wdata;
  wire [HalfW-1:0] rly_ram_wdata0 = rly_ram_wdata[HalfW-1:0];
  wire [HalfW-1:0] rly_ram_wdata1 = rly_ram_wdata[HB_DEC_W-1:HalfW];
  wire [HalfW-1:0] rly_ram_rdata0;
  wire [HalfW-1:0] rly_ram_rdata1;

  hb_ram_1p #(
      .WORDS (RamWords),
      .WIDTH (HalfW),
      .ADDR_W(RamAddrW)
  ) u_dec0 (
      .clk      (clk),
      .ram_en   (rly_ram_en0),
      .ram_we   (rly_ram_we),
      .ram_addr (rly_ram_addr),
      .ram_wdata(rly_ram_wdata0),
      .ram_bmask({HalfW{1'b1}}),
      .ram_rdata(rly_ram_rdata0)
  );

  hb_ram_1p #(
      .WORDS (RamWords),
      .WIDTH (HalfW),
      .ADDR_W(RamAddrW)
  ) u_dec1 (
      .clk      (clk),
      .ram_en   (rly_ram_en1),
      .ram_we   (rly_ram_we),
      .ram_addr (rly_ram_addr),
      .ram_wdata(rly_ram_wdata1),
      .ram_bmask({HalfW{1'b1}}),
      .ram_rdata(rly_ram_rdata1)
  );

  // read pipeline: RAM, register, select
  reg                       rly_rd_valid_s1;
  reg                       rly_rd_half_s1;
  reg                       rly_rd_packed_s1;
  reg                       rly_rd_valid_s2;
  reg                       rly_rd_half_s2;
  reg                       rly_rd_packed_s2;
  reg     [      HalfW-1:0] rly_rd_data0_s2;
  reg     [      HalfW-1:0] rly_rd_data1_s2;
  reg     [  HB_WORD_W-1:0] rly_rd_data_s3;
  reg                       rly_cx_rd_s1;
  reg                       rly_cx_rd_s2;
  reg     [   HB_DEC_W-1:0] rly_cx_data_s3;

  // packed layout: position j round t in bit 4j + t, rounds 0 to 3 only
  wire    [   HB_DEC_W-1:0] rly_rd_both_s2 = {rly_rd_data1_s2, rly_rd_data0_s2};
  reg     [HB_PACKED_W-1:0] rly_rd_pack_s2;
  integer                   j;
  integer                   t;

  always @(*) begin
    for (j = 0; j < HB_POSITIONS; j = j + 1) begin
      for (t = 0; t < HB_COMMIT_ROUNDS; t = t + 1) begin
        rly_rd_pack_s2[HB_COMMIT_ROUNDS*j+t] = rly_rd_both_s2[HB_ROUNDS*j+t];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_rd_valid_s1  <= 1'b0;
      rly_rd_half_s1   <= 1'b0;
      rly_rd_packed_s1 <= 1'b0;
      rly_rd_valid_s2  <= 1'b0;
      rly_rd_half_s2   <= 1'b0;
      rly_rd_packed_s2 <= 1'b0;
      rly_rd_data_s3   <= {HB_WORD_W{1'b0}};
      rly_cx_rd_s1     <= 1'b0;
      rly_cx_rd_s2     <= 1'b0;
      rly_cx_data_s3   <= {HB_DEC_W{1'b0}};
    end else begin
      rly_rd_valid_s1  <= rly_acc_rd;
      rly_rd_half_s1   <= rly_acc_half;
      rly_rd_packed_s1 <= rly_acc_rd_packed;
      rly_rd_valid_s2  <= rly_rd_valid_s1;
      rly_rd_half_s2   <= rly_rd_half_s1;
      rly_rd_packed_s2 <= rly_rd_packed_s1;
      if (rly_rd_valid_s2 && rly_rd_packed_s2) begin
        rly_rd_data_s3 <= {{(HB_WORD_W - HB_PACKED_W) {1'b0}}, rly_rd_pack_s2};
      end else if (rly_rd_valid_s2) begin
        rly_rd_data_s3 <= {
          {(HB_WORD_W - HalfW) {1'b0}}, rly_rd_half_s2 ? rly_rd_data1_s2 : rly_rd_data0_s2
        };
      end else begin
        rly_rd_data_s3 <= {HB_WORD_W{1'b0}};
      end
      rly_cx_rd_s1   <= rly_cx_rd;
      rly_cx_rd_s2   <= rly_cx_rd_s1;
      rly_cx_data_s3 <= rly_cx_rd_s2 ? rly_rd_both_s2 : {HB_DEC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rly_rd_valid_s1 || rly_cx_rd_s1) begin
      rly_rd_data0_s2 <= rly_ram_rdata0;
      rly_rd_data1_s2 <= rly_ram_rdata1;
    end
  end

  assign rly_dec_rdata = rly_rd_data_s3;
  assign cx_rdata = rly_cx_data_s3;

endmodule
