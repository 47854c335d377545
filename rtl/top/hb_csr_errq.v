// Error queue in flops, per source and for the log
module hb_csr_errq #(
    parameter integer WIDTH   = 25,
    parameter integer DEPTH   = 4,
    parameter integer LEVEL_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               errq_push,
    input  wire [  WIDTH-1:0] errq_push_entry,
    input  wire               errq_pop,
    output wire               errq_valid,
    output wire [  WIDTH-1:0] errq_entry,
    output wire [LEVEL_W-1:0] errq_level,
    output wire               errq_overflow
);

  localparam integer PTR_W = LEVEL_W - 1;

  reg     [  WIDTH-1:0] entry_q                                           [0:DEPTH-1];
  reg     [  PTR_W-1:0] head_q;
  reg     [  PTR_W-1:0] tail_q;
  reg     [LEVEL_W-1:0] level_q;

  wire                  full = (level_q == DEPTH[LEVEL_W-1:0]);
  wire                  do_pop = errq_pop && (level_q != {LEVEL_W{1'b0}});
  // push while full only with a pop
  wire                  do_push = errq_push && (!full || do_pop);

  integer               slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      level_q <= {LEVEL_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) entry_q[slot] <= {WIDTH{1'b0}};
    end else begin
      if (do_push) begin
        entry_q[tail_q] <= errq_push_entry;
        tail_q          <= tail_q + 1'b1;
      end
      if (do_pop) head_q <= head_q + 1'b1;
      if (do_push && !do_pop) level_q <= level_q + 1'b1;
      else if (do_pop && !do_push) level_q <= level_q - 1'b1;
    end
  end

  assign errq_valid    = (level_q != {LEVEL_W{1'b0}});
  assign errq_entry    = entry_q[head_q];
  assign errq_level    = level_q;
  assign errq_overflow = errq_push && !do_push;

endmodule
