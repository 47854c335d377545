module hb_ram_1p #(
    parameter integer WORDS = 64,
    parameter integer WIDTH = 64,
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

endmodule
