// Preemption pick and the stop cost of the longest leg. While more windows of
// the first two classes wait than engines will take them, we ask one more
// running engine to stop, at most one per cycle. A window that would miss its
// deadline is stopped only when no other candidate exists, and a covered one
// only for an urgent window. The stop that lands first wins, then the smallest
// balance per unit of weight, then the lower engine.
module hb_sched_stop (
    input wire clk,
    input wire rst_n,

    // dispatch candidates and the selection
    input wire [15:0] cand,
    input wire [31:0] cand_class,
    input wire        pick_valid,
    input wire [ 1:0] pick_class,

    // streams
    input wire [ 15:0] stream_running,
    input wire [ 15:0] stream_retire,
    input wire [191:0] stream_deficit,
    input wire [191:0] stream_balance,
    input wire [ 63:0] stream_weight,
    input wire [ 15:0] stream_covered,
    input wire [ 15:0] stream_miss,

    // engines
    input wire [27:0] eng_leglen,
    input wire [15:0] eng_owner,
    input wire [ 3:0] eng_free,
    input wire [ 3:0] eng_takeable,
    input wire [ 3:0] eng_running,
    input wire [ 3:0] eng_truncating,
    input wire [ 3:0] eng_stop_pending,
    input wire [ 3:0] eng_stop_closed,
    input wire [27:0] eng_leg_left,

    output wire [14:0] stop_extra,
    output wire [ 3:0] stop_issue
);
  `include "hb_defs.vh"

  localparam integer ClassW = 2;
  localparam [ClassW-1:0] ClassOther = 2'd0;
  localparam [ClassW-1:0] ClassUrgent = 2'd2;

  reg [14:0] stop_extra_q;
  reg [HB_NUM_ENGINES-1:0] stop_pick_q;

  // A stopped window may wait for the longest leg that any engine runs, so the
  // stop cost of every stream takes that leg: STOP_COST + 70 L.
  localparam integer StopCostW = 15;
  localparam [StopCostW-1:0] StopCost = HB_SCHED_STOP_COST[StopCostW-1:0];
  localparam [StopCostW-1:0] IterCost = HB_ITER_COST[StopCostW-1:0];

  reg [HB_LEGLEN_W-1:0] leg_longest;
  integer longest;

  always @(*) begin
    leg_longest = HB_LEGLEN_MIN[HB_LEGLEN_W-1:0];
    for (longest = 0; longest < HB_NUM_ENGINES; longest = longest + 1) begin
      if (eng_running[longest] &&
          (eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W] > leg_longest)) begin
        leg_longest = eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_extra_q <= {StopCostW{1'b0}};
    end else begin
      stop_extra_q <= StopCost + {{(StopCostW - HB_LEGLEN_W) {1'b0}}, leg_longest} * IterCost;
    end
  end

  // engines asked for against windows waiting
  localparam integer WaitCountW = 5;
  localparam integer ProductW = HB_DEFICIT_W + HB_WEIGHT_CFG_W + 1;

  reg [WaitCountW-1:0] high_waiting;
  reg [WaitCountW-1:0] engines_serving;
  integer high;

  always @(*) begin
    high_waiting = {WaitCountW{1'b0}};
    for (high = 0; high < HB_NUM_STREAMS; high = high + 1) begin
      high_waiting = high_waiting + {{(WaitCountW - 1) {1'b0}},
          cand[high] && (cand_class[high*ClassW+:ClassW] != ClassOther)};
    end
    engines_serving = {WaitCountW{1'b0}};
    for (high = 0; high < HB_NUM_ENGINES; high = high + 1) begin
      engines_serving = engines_serving + {{(WaitCountW - 1) {1'b0}},
          eng_free[high] || eng_stop_pending[high] || eng_takeable[high]};
    end
  end

  wire stop_wanted = pick_valid && (pick_class != ClassOther) && (high_waiting > engines_serving);

  // D no more than the iterations left, so the stream is over its share by the
  // leg boundary
  function automatic runs_out;
    input [HB_DEFICIT_W-1:0] deficit;
    input [HB_LEGLEN_W-1:0] left;
    begin
      runs_out = deficit[HB_DEFICIT_W-1] ||
          ({{(HB_DEFICIT_W - HB_LEGLEN_W) {1'b0}}, left} >= deficit);
    end
  endfunction

  // engine a before engine b: its stop lands first, or in the same iteration
  // with a smaller balance per unit of weight (B_a w_b < B_b w_a)
  function automatic ahead;
    input [HB_LEGLEN_W-1:0] left_a;
    input [HB_DEFICIT_W-1:0] balance_a;
    input [HB_WEIGHT_CFG_W-1:0] weight_a;
    input [HB_LEGLEN_W-1:0] left_b;
    input [HB_DEFICIT_W-1:0] balance_b;
    input [HB_WEIGHT_CFG_W-1:0] weight_b;
    reg signed [ProductW-1:0] scaled_a;
    reg signed [ProductW-1:0] scaled_b;
    begin
      scaled_a = $signed(balance_a) * $signed({1'b0, weight_b});
      scaled_b = $signed(balance_b) * $signed({1'b0, weight_a});
      ahead = (left_a < left_b) || ((left_a == left_b) && (scaled_a < scaled_b));
    end
  endfunction

  localparam integer GroupW = 2;
  localparam [GroupW-1:0] GroupPlain = 2'd0;
  localparam [GroupW-1:0] GroupMiss = 2'd1;
  localparam [GroupW-1:0] GroupCovered = 2'd2;
  localparam integer Groups = 3;

  reg [HB_NUM_ENGINES-1:0] stop_cand;
  reg [HB_NUM_ENGINES*GroupW-1:0] stop_group;
  reg [HB_NUM_ENGINES-1:0] stop_pick;
  reg [Groups*HB_ENGINE_W-1:0] group_best;
  reg [Groups-1:0] group_found;
  reg [HB_STREAM_W-1:0] victim_stream;
  reg [HB_ENGINE_W-1:0] best;
  reg [HB_LEGLEN_W-1:0] victim_left[0:HB_NUM_ENGINES-1];
  reg [HB_DEFICIT_W-1:0] victim_balance[0:HB_NUM_ENGINES-1];
  reg [HB_WEIGHT_CFG_W-1:0] victim_weight[0:HB_NUM_ENGINES-1];
  reg [HB_NUM_ENGINES-1:0] victim_ahead[0:HB_NUM_ENGINES-1];
  integer victim;
  integer other;
  integer group;

  always @(*) begin
    for (victim = 0; victim < HB_NUM_ENGINES; victim = victim + 1) begin
      victim_stream = eng_owner[victim*HB_STREAM_W+:HB_STREAM_W];
      victim_left[victim] = eng_leg_left[victim*HB_LEGLEN_W+:HB_LEGLEN_W];
      victim_balance[victim] = stream_balance[victim_stream*HB_DEFICIT_W+:HB_DEFICIT_W];
      victim_weight[victim] = stream_weight[victim_stream*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
      stop_cand[victim] = eng_running[victim] && !eng_truncating[victim] &&
          !eng_stop_pending[victim] && stream_running[victim_stream] &&
          !stream_retire[victim_stream] && !eng_stop_closed[victim] &&
          runs_out(stream_deficit[victim_stream*HB_DEFICIT_W+:HB_DEFICIT_W], victim_left[victim]);
      stop_group[victim*GroupW+:GroupW] = stream_covered[victim_stream] ? GroupCovered :
          stream_miss[victim_stream] ? GroupMiss : GroupPlain;
    end

    // The scan below reads only a later engine against an earlier best, so
    // just those six ordered pairs are compared, in parallel, and the scan
    // chains only these bits and not the products behind them.
    for (victim = 0; victim < HB_NUM_ENGINES; victim = victim + 1) begin
      victim_ahead[victim] = {HB_NUM_ENGINES{1'b0}};
      for (other = 0; other < victim; other = other + 1) begin
        victim_ahead[victim][other] = ahead(
          victim_left[victim],
          victim_balance[victim],
          victim_weight[victim],
          victim_left[other],
          victim_balance[other],
          victim_weight[other]
        );
      end
    end

    // best per group
    group_best  = {(Groups * HB_ENGINE_W) {1'b0}};
    group_found = {Groups{1'b0}};
    for (group = 0; group < Groups; group = group + 1) begin
      for (victim = 0; victim < HB_NUM_ENGINES; victim = victim + 1) begin
        best = group_best[group*HB_ENGINE_W+:HB_ENGINE_W];
        if (stop_cand[victim] && (stop_group[victim*GroupW+:GroupW] == group[GroupW-1:0]) &&
            (!group_found[group] || victim_ahead[victim][best])) begin
          group_best[group*HB_ENGINE_W+:HB_ENGINE_W] = victim[HB_ENGINE_W-1:0];
          group_found[group] = 1'b1;
        end
      end
    end

    stop_pick = {HB_NUM_ENGINES{1'b0}};
    if (group_found[GroupPlain]) begin
      stop_pick[group_best[GroupPlain*HB_ENGINE_W+:HB_ENGINE_W]] = 1'b1;
    end else if (group_found[GroupMiss]) begin
      stop_pick[group_best[GroupMiss*HB_ENGINE_W+:HB_ENGINE_W]] = 1'b1;
    end else if (group_found[GroupCovered] && (pick_class == ClassUrgent)) begin
      stop_pick[group_best[GroupCovered*HB_ENGINE_W+:HB_ENGINE_W]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_pick_q <= {HB_NUM_ENGINES{1'b0}};
    end else if (stop_wanted) begin
      stop_pick_q <= stop_pick;
    end else begin
      stop_pick_q <= {HB_NUM_ENGINES{1'b0}};
    end
  end

  assign stop_extra = stop_extra_q;
  assign stop_issue = stop_pick_q;

endmodule
