// Single-port RAM wrapper: IHP SG13G2 macro for synthesis, model for simulation
module hb_ram_1p #(
    parameter integer WORDS  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_bmask,
    output wire [ WIDTH-1:0] ram_rdata
);

`ifdef HB_SRAM_MACROS

  // macro hookup
  wire macro_ren = ram_en & ~ram_we;

  generate
    if (WORDS == 64 && WIDTH == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_we),
          .A_REN      (macro_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       (ram_bmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (WORDS == 256 && WIDTH == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_we),
          .A_REN      (macro_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       (ram_bmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (WORDS == 256 && WIDTH == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_we),
          .A_REN      (macro_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       (ram_bmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (WORDS == 1024 && WIDTH == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_we),
          .A_REN      (macro_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       (ram_bmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (WORDS == 2048 && WIDTH == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_we),
          .A_REN      (macro_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       (ram_bmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else begin : g_no_macro
      // A size with no macro in the PDK is built from flops. The flow refuses
      // that above 4,096 bits, which is what we want.
      reg [WIDTH-1:0] flop_mem[0:WORDS-1];
      reg [WIDTH-1:0] flop_rdata;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            flop_mem[ram_addr] <= (flop_mem[ram_addr] & ~ram_bmask) | (ram_wdata & ram_bmask);
          end else begin
            flop_rdata <= flop_mem[ram_addr];
          end
        end
      end

      assign ram_rdata = flop_rdata;
    end
  endgenerate

`else

  // behavioral model
  reg [WIDTH-1:0] mem      [0:WORDS-1];
  reg [WIDTH-1:0] ram_dout;

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= (mem[ram_addr] & ~ram_bmask) | (ram_wdata & ram_bmask);
      end else begin
        ram_dout <= mem[ram_addr];
      end
    end
  end

  assign ram_rdata = ram_dout;

`endif

endmodule
