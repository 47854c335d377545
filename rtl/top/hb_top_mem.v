// Shared SRAMs of the top level
module hb_top_mem (
    input wire clk,

    // syndrome SRAM
    input  wire        synram_en,
    input  wire        synram_we,
    input  wire [ 9:0] synram_addr,
    input  wire [63:0] synram_wdata,
    output wire [63:0] synram_rdata,

    // code ring banks
    input  wire         coderam_en,
    input  wire         coderam_we,
    input  wire [  7:0] coderam_addr,
    input  wire [575:0] coderam_wdata,
    output wire [575:0] coderam_rdata,

    // code table SRAM
    input  wire        tabram_en,
    input  wire        tabram_we,
    input  wire [10:0] tabram_addr,
    input  wire [63:0] tabram_wdata,
    input  wire [63:0] tabram_bmask,
    output wire [63:0] tabram_rdata
);
  `include "hb_defs.vh"

  localparam integer SynRamWords = 1024;
  localparam integer TabRamWords = 2048;

  // syndrome SRAM
  hb_ram_1p #(
      .WORDS (SynRamWords),
      .WIDTH (HB_WORD_W),
      .ADDR_W(HB_SYN_ADDR_W)
  ) u_synram (
      .clk      (clk),
      .ram_en   (synram_en),
      .ram_we   (synram_we),
      .ram_addr (synram_addr),
      .ram_wdata(synram_wdata),
      .ram_bmask({HB_WORD_W{1'b1}}),
      .ram_rdata(synram_rdata)
  );

  // code ring banks
  genvar bank;
  generate
    for (bank = 0; bank < HB_CODE_BANKS; bank = bank + 1) begin : g_coderam
      hb_ram_1p #(
          .WORDS (HB_CODE_BANK_WORDS),
          .WIDTH (HB_WORD_W),
          .ADDR_W(HB_CODE_ADDR_W)
      ) u_coderam (
          .clk      (clk),
          .ram_en   (coderam_en),
          .ram_we   (coderam_we),
          .ram_addr (coderam_addr),
          .ram_wdata(coderam_wdata[bank*HB_WORD_W+:HB_WORD_W]),
          .ram_bmask({HB_WORD_W{1'b1}}),
          .ram_rdata(coderam_rdata[bank*HB_WORD_W+:HB_WORD_W])
      );
    end
  endgenerate

  // code table SRAM
  hb_ram_1p #(
      .WORDS (TabRamWords),
      .WIDTH (HB_WORD_W),
      .ADDR_W(HB_CTAB_ADDR_W)
  ) u_tabram (
      .clk      (clk),
      .ram_en   (tabram_en),
      .ram_we   (tabram_we),
      .ram_addr (tabram_addr),
      .ram_wdata(tabram_wdata),
      .ram_bmask(tabram_bmask),
      .ram_rdata(tabram_rdata)
  );

endmodule
