// Deadline order of the heads on the commit lane. Every pair of head
// deadlines is compared in one registered stage, and the rank of each head is
// counted in the next: the other streams whose head comes first and may still
// be committed without an engine, and those of them that hold a second ready
// window, whatever their head does. The order bits also serve the lane's pick.
module hb_sched_rank #(
    parameter integer STREAMS = 16,
    parameter integer TIME_W  = 32,
    parameter integer RANK_W  = 5
) (
    input wire clk,
    input wire rst_n,

    input wire [STREAMS*TIME_W-1:0] head_deadline,
    input wire [       STREAMS-1:0] head_bound,
    input wire [       STREAMS-1:0] second_valid,

    output wire [STREAMS*STREAMS-1:0] head_before,
    output wire [ STREAMS*RANK_W-1:0] rank
);
  `include "hb_defs.vh"

  localparam integer Pairs = HB_NUM_STREAMS * HB_NUM_STREAMS;

  // Deadlines are compared as a modular difference, as the slack is, so the
  // order holds across a wrap of the cycle counter.
  function automatic earlier;
    input [HB_TIME_W-1:0] deadline_a;
    input [HB_TIME_W-1:0] deadline_b;
    reg [HB_TIME_W-1:0] lead;
    begin
      lead = deadline_a - deadline_b;
      earlier = lead[HB_TIME_W-1];
    end
  endfunction

  // pairwise order, lower stream first on equal deadlines
  reg [Pairs-1:0] head_order;
  reg head_first;
  integer s;
  integer t;

  always @(*) begin
    head_order = {Pairs{1'b0}};
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin
      for (t = 0; t < s; t = t + 1) begin
        head_first =
            !earlier(head_deadline[s*HB_TIME_W+:HB_TIME_W], head_deadline[t*HB_TIME_W+:HB_TIME_W]);
        head_order[s*HB_NUM_STREAMS+t] = head_first;
        head_order[t*HB_NUM_STREAMS+s] = !head_first;
      end
    end
  end

  reg [Pairs-1:0] head_order_q;
  reg [HB_NUM_STREAMS-1:0] head_bound_q;
  reg [HB_NUM_STREAMS-1:0] second_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_order_q   <= {Pairs{1'b0}};
      head_bound_q   <= {HB_NUM_STREAMS{1'b0}};
      second_valid_q <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      head_order_q   <= head_order;
      head_bound_q   <= head_bound;
      second_valid_q <= second_valid;
    end
  end

  // Count of the bits of one 16-bit vector, as an adder tree.
  function automatic [HB_SCHED_RANK_W-1:0] count16;
    input [HB_NUM_STREAMS-1:0] bits;
    reg [1:0] sum2[0:7];
    reg [2:0] sum4[0:3];
    reg [3:0] sum8[0:1];
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        sum2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        sum4[i] = {1'b0, sum2[2*i]} + {1'b0, sum2[2*i+1]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        sum8[i] = {1'b0, sum4[2*i]} + {1'b0, sum4[2*i+1]};
      end
      count16 = {1'b0, sum8[0]} + {1'b0, sum8[1]};
    end
  endfunction

  // rank per head, at most 30
  reg [HB_NUM_STREAMS*HB_SCHED_RANK_W-1:0] rank_next;
  reg [HB_NUM_STREAMS*HB_SCHED_RANK_W-1:0] rank_q;
  reg [HB_NUM_STREAMS-1:0] ahead;
  integer r;

  always @(*) begin
    for (r = 0; r < HB_NUM_STREAMS; r = r + 1) begin
      ahead = head_order_q[r*HB_NUM_STREAMS+:HB_NUM_STREAMS];
      rank_next[r*HB_SCHED_RANK_W+:HB_SCHED_RANK_W] = count16(ahead & head_bound_q) +
          count16(ahead & second_valid_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= {(HB_NUM_STREAMS * HB_SCHED_RANK_W) {1'b0}};
    end else begin
      rank_q <= rank_next;
    end
  end

  assign head_before = head_order_q;
  assign rank = rank_q;

endmodule
