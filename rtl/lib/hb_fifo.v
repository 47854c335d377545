// Small synchronous FIFO in flops
module hb_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_push,
    input  wire [WIDTH-1:0] fifo_wdata,
    input  wire             fifo_pop,
    output wire [WIDTH-1:0] fifo_rdata,
    output wire             fifo_empty,
    output wire             fifo_full,
    output wire [ ADDR_W:0] fifo_count
);

  localparam [ADDR_W-1:0] LAST_ENTRY = DEPTH[ADDR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [ADDR_W-1:0] fifo_wr_ptr;
  reg [ADDR_W-1:0] fifo_rd_ptr;
  reg [ADDR_W:0] fifo_level;

  wire fifo_do_pop = fifo_pop && !fifo_empty;
  // push while full only with a pop
  wire fifo_do_push = fifo_push && (!fifo_full || fifo_do_pop);

  // pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {ADDR_W{1'b0}};
      fifo_rd_ptr <= {ADDR_W{1'b0}};
      fifo_level  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_ENTRY) ? {ADDR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_do_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_ENTRY) ? {ADDR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_do_push && !fifo_do_pop) begin
        fifo_level <= fifo_level + 1'b1;
      end else if (fifo_do_pop && !fifo_do_push) begin
        fifo_level <= fifo_level - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_do_push) begin
      fifo_mem[fifo_wr_ptr] <= fifo_wdata;
    end
  end

  assign fifo_rdata = fifo_mem[fifo_rd_ptr];
  assign fifo_empty = (fifo_level == {(ADDR_W + 1) {1'b0}});
  assign fifo_full  = (fifo_level == DEPTH[ADDR_W:0]);
  assign fifo_count = fifo_level;

endmodule
