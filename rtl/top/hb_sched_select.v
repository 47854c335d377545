// Dispatch selection over the sixteen stream heads, as a two-stage tournament.
// A candidate of a higher class wins, then the smaller debt (zero outside the
// lowest class), then the smaller slack to the deadline, then the lower
// stream. Stage 1 picks one of each group of four streams and stage 2 one of
// the four group winners, so the pick is two cycles old.
module hb_sched_select (
    input wire clk,
    input wire rst_n,

    input wire [ 15:0] cand,
    input wire [ 31:0] cand_class,
    input wire [415:0] cand_slack,
    input wire [191:0] cand_debt,

    output wire       pick_valid,
    output wire [3:0] pick_stream,
    output wire [1:0] pick_class
);
  `include "hb_defs.vh"

  localparam integer Groups = 4;
  localparam integer GroupSize = HB_NUM_STREAMS / Groups;
  localparam integer ClassW = 2;
  localparam integer SlackW = HB_SCHED_SLACK_W;
  localparam integer DebtW = HB_DEFICIT_W;
  localparam integer OrderW = DebtW + SlackW;

  // pick record
  localparam integer PickW = 1 + ClassW + HB_STREAM_W + OrderW;
  localparam integer PickStreamLsb = OrderW;
  localparam integer PickClassLsb = OrderW + HB_STREAM_W;
  localparam integer PickValidBit = OrderW + HB_STREAM_W + ClassW;

  // Pick a is always the lower stream, so it wins a full tie.
  function automatic [PickW-1:0] pick_first;
    input [PickW-1:0] pick_a;
    input [PickW-1:0] pick_b;
    reg [ClassW-1:0] class_a;
    reg [ClassW-1:0] class_b;
    reg a_wins;
    begin
      class_a = pick_a[PickClassLsb+:ClassW];
      class_b = pick_b[PickClassLsb+:ClassW];
      a_wins = pick_a[PickValidBit] && (!pick_b[PickValidBit] || (class_a > class_b) ||
          ((class_a == class_b) && (pick_a[OrderW-1:0] <= pick_b[OrderW-1:0])));
      pick_first = a_wins ? pick_a : pick_b;
    end
  endfunction

  // stage 1: groups of four. The tournament of pick_first over a group is
  // its greatest leaf in one total order (valid leaves by class, order and
  // stream, then the others by the higher stream), so each leaf is compared
  // with the other three in parallel and the winner is the one that beats
  // all of them. The order compares do not wait for the candidate and class
  // bits, which only gate them.
  reg [HB_NUM_STREAMS*PickW-1:0] leaf;
  reg [Groups*PickW-1:0] group_pick;
  reg [GroupSize-1:0] first_of[0:GroupSize-1];
  reg [GroupSize-1:0] group_win;
  reg [PickW-1:0] leaf_a;
  reg [PickW-1:0] leaf_b;
  reg [PickW-1:0] picked;
  reg [ClassW-1:0] class_a;
  reg [ClassW-1:0] class_b;
  integer s;
  integer g;
  integer a;
  integer b;

  always @(*) begin
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin
      leaf[s*PickW+:PickW] = {
        cand[s],
        cand_class[s*ClassW+:ClassW],
        s[HB_STREAM_W-1:0],
        cand_debt[s*DebtW+:DebtW],
        cand_slack[s*SlackW+:SlackW]
      };
    end
    for (g = 0; g < Groups; g = g + 1) begin
      // first_of[a][b]: leaf a is picked over leaf b, for the lower a as
      // pick_first takes it, and the reverse of that for the higher
      for (a = 0; a < GroupSize; a = a + 1) begin
        first_of[a] = {GroupSize{1'b0}};
        for (b = 0; b < GroupSize; b = b + 1) begin
          if (a < b) begin
            leaf_a = leaf[(GroupSize*g+a)*PickW+:PickW];
            leaf_b = leaf[(GroupSize*g+b)*PickW+:PickW];
            class_a = leaf_a[PickClassLsb+:ClassW];
            class_b = leaf_b[PickClassLsb+:ClassW];
            first_of[a][b] = leaf_a[PickValidBit] && (!leaf_b[PickValidBit] ||
                (class_a > class_b) ||
                ((class_a == class_b) && (leaf_a[OrderW-1:0] <= leaf_b[OrderW-1:0])));
          end
        end
      end
      for (a = 0; a < GroupSize; a = a + 1) begin
        for (b = 0; b < a; b = b + 1) begin
          first_of[a][b] = !first_of[b][a];
        end
        first_of[a][a] = 1'b1;
        group_win[a] = &first_of[a];
      end
      picked = {PickW{1'b0}};
      for (a = 0; a < GroupSize; a = a + 1) begin
        picked = picked | ({PickW{group_win[a]}} & leaf[(GroupSize*g+a)*PickW+:PickW]);
      end
      group_pick[g*PickW+:PickW] = picked;
    end
  end

  reg [Groups*PickW-1:0] group_pick_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pick_s1 <= {(Groups * PickW) {1'b0}};
    end else begin
      group_pick_s1 <= group_pick;
    end
  end

  // stage 2: group winners
  wire [PickW-1:0] top_lo = pick_first(group_pick_s1[0+:PickW], group_pick_s1[PickW+:PickW]);
  wire [PickW-1:0] top_hi = pick_first(
      group_pick_s1[2*PickW+:PickW], group_pick_s1[3*PickW+:PickW]
  );
  wire [PickW-1:0] final_pick = pick_first(top_lo, top_hi);

  reg pick_valid_s2;
  reg [HB_STREAM_W-1:0] pick_stream_s2;
  reg [ClassW-1:0] pick_class_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s2  <= 1'b0;
      pick_stream_s2 <= {HB_STREAM_W{1'b0}};
      pick_class_s2  <= {ClassW{1'b0}};
    end else begin
      pick_valid_s2  <= final_pick[PickValidBit];
      pick_stream_s2 <= final_pick[PickStreamLsb+:HB_STREAM_W];
      pick_class_s2  <= final_pick[PickClassLsb+:ClassW];
    end
  end

  assign pick_valid  = pick_valid_s2;
  assign pick_stream = pick_stream_s2;
  assign pick_class  = pick_class_s2;

endmodule
