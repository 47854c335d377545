// Two-port RAM wrapper, one write and one read port: IHP SG13G2 macros for
// synthesis, model for simulation
module hb_ram_2p #(
    parameter integer WORDS  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 8
) (
    input wire clk,

    // write port
    input wire              ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr,
    input wire [ WIDTH-1:0] ram_wr_data,
    input wire [ WIDTH-1:0] ram_wr_bmask,

    // read port
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

`ifdef HB_SRAM_MACROS

  localparam integer MACRO_W = 32;
  localparam integer MACROS = WIDTH / MACRO_W;

  genvar k;
  generate
    if (WORDS == 256 && ADDR_W == 8 && WIDTH == MACROS * MACRO_W) begin : g_256x32
      // The macro does not order its two ports, so a read of the address
      // being written returns undefined data. Callers must never do that.
      for (k = 0; k < MACROS; k = k + 1) begin : g_macro
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (ram_wr_en),
            .A_WEN      (ram_wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (ram_wr_addr),
            .A_DIN      (ram_wr_data[k*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       (ram_wr_bmask[k*MACRO_W+:MACRO_W]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}}),
            .B_CLK      (clk),
            .B_MEN      (ram_rd_en),
            .B_WEN      (1'b0),
            .B_REN      (ram_rd_en),
            .B_ADDR     (ram_rd_addr),
            .B_DIN      ({MACRO_W{1'b0}}),
            .B_DLY      (1'b1),
            .B_DOUT     (ram_rd_data[k*MACRO_W+:MACRO_W]),
            .B_BM       ({MACRO_W{1'b0}}),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR({ADDR_W{1'b0}}),
            .B_BIST_DIN ({MACRO_W{1'b0}}),
            .B_BIST_BM  ({MACRO_W{1'b0}})
        );
      end
    end else begin : g_no_macro
      // A size with no macro in the PDK is built from flops. The flow refuses
      // that above 4,096 bits, which is what we want.
      reg [WIDTH-1:0] flop_mem[0:WORDS-1];
      reg [WIDTH-1:0] flop_rdata;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          flop_mem[ram_wr_addr] <= (flop_mem[ram_wr_addr] & ~ram_wr_bmask) |
              (ram_wr_data & ram_wr_bmask);
        end
        if (ram_rd_en) begin
          flop_rdata <= flop_mem[ram_rd_addr];
        end
      end

      assign ram_rd_data = flop_rdata;
    end
  endgenerate

`else

  // behavioral model
  reg [WIDTH-1:0] mem      [0:WORDS-1];
  reg [WIDTH-1:0] ram_dout;

  always @(posedge clk) begin
    if (ram_wr_en) begin
      mem[ram_wr_addr] <= (mem[ram_wr_addr] & ~ram_wr_bmask) | (ram_wr_data & ram_wr_bmask);
    end
    if (ram_rd_en) begin
      ram_dout <= mem[ram_rd_addr];
    end
  end

  assign ram_rd_data = ram_dout;

`endif

endmodule
