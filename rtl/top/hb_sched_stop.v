// Preemption pick and the stop cost of the longest leg. While more windows of
// the first two classes wait than engines will take them, we ask one more
// running engine to stop, at most one per cycle. A window that would miss its
// deadline is stopped only when no other candidate exists, and a covered one,
// or one within its share of the engines until its deadline while no waiting
// stream of a greater weight holds a leg of credit, only for an urgent window.
// The stop that lands first wins, then the smallest balance per unit of
// weight, then the lower engine. The stream weights and the backlog arrive
// here from the configuration registers and are taken a cycle late.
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
    input wire [ 15:0] stream_backlog,
    input wire [127:0] stream_left,
    input wire [415:0] stream_slack,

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

  reg [HB_SCHED_COST_W-1:0] stop_extra_q;
  reg [ HB_NUM_ENGINES-1:0] stop_pick_q;

  // A stopped window may wait for the longest leg that any engine runs, so the
  // stop cost of every stream takes that leg: STOP_COST + 70 L.
  localparam integer StopCostW = 15;
  localparam [StopCostW-1:0] StopCost = HB_SCHED_STOP_COST[StopCostW-1:0];
  localparam [StopCostW-1:0] IterCost = HB_ITER_COST[StopCostW-1:0];

  // The longest running leg is found without a compare chain behind the
  // engine state, which arrives late: every pair of leg lengths is compared
  // beforehand, an engine is the longest when it runs a leg longer than the
  // shortest and no other such engine has a longer leg (or the same one at
  // a lower number), and its stop cost is taken as prepared.
  localparam [StopCostW-1:0] StopCostMin = StopCost +
      HB_LEGLEN_MIN[StopCostW-1:0] * IterCost;

  reg [StopCostW-1:0] leg_stop_cost[0:HB_NUM_ENGINES-1];
  reg [HB_NUM_ENGINES-1:0] leg_longer[0:HB_NUM_ENGINES-1];
  reg [HB_NUM_ENGINES-1:0] leg_long;
  reg [HB_NUM_ENGINES-1:0] run_long;
  reg [HB_NUM_ENGINES-1:0] leg_longest;
  reg [StopCostW-1:0] stop_extra_next;
  integer longest;
  integer beside;

  always @(*) begin
    for (longest = 0; longest < HB_NUM_ENGINES; longest = longest + 1) begin
      leg_stop_cost[longest] = StopCost + {{(StopCostW - HB_LEGLEN_W) {1'b0}},
          eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W]} * IterCost;
      leg_long[longest] = eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W] >
          HB_LEGLEN_MIN[HB_LEGLEN_W-1:0];
      for (beside = 0; beside < HB_NUM_ENGINES; beside = beside + 1) begin
        if (beside < longest) begin
          leg_longer[longest][beside] =
              eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W] >
              eng_leglen[beside*HB_LEGLEN_W+:HB_LEGLEN_W];
        end else begin
          leg_longer[longest][beside] =
              eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W] >=
              eng_leglen[beside*HB_LEGLEN_W+:HB_LEGLEN_W];
        end
      end
    end
    run_long = eng_running & leg_long;
    stop_extra_next = (run_long == {HB_NUM_ENGINES{1'b0}}) ? StopCostMin : {StopCostW{1'b0}};
    for (longest = 0; longest < HB_NUM_ENGINES; longest = longest + 1) begin
      leg_longest[longest] = run_long[longest] &&
          ((leg_longer[longest] | ~run_long) == {HB_NUM_ENGINES{1'b1}});
      stop_extra_next = stop_extra_next |
          ({StopCostW{leg_longest[longest]}} & leg_stop_cost[longest]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_extra_q <= {StopCostW{1'b0}};
    end else begin
      stop_extra_q <= stop_extra_next;
    end
  end

  // The weights and the backlog, a cycle late. The configuration port feeds
  // them, and every product and sum of this unit starts from these flops.
  reg [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] weight_q;
  reg [HB_NUM_STREAMS-1:0] backlog_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q  <= {(HB_NUM_STREAMS * HB_WEIGHT_CFG_W) {1'b0}};
      backlog_q <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      weight_q  <= stream_weight;
      backlog_q <= stream_backlog;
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

  // Waiting windows of the first two classes whose streams are owed at least
  // the shortest leg, which is what a stop hands over, and the greatest
  // weight among those streams (0 when there is none). Two registered stages:
  // the owed flags, then the weight, so the pick sees the credit of 3 cycles
  // before its request.
  localparam [HB_DEFICIT_W-1:0] StopCredit = HB_LEGLEN_MIN[HB_DEFICIT_W-1:0];

  reg [HB_NUM_STREAMS-1:0] owed_q;
  reg [HB_WEIGHT_CFG_W-1:0] owed_weight;
  reg [HB_WEIGHT_CFG_W-1:0] owed_weight_q;
  integer owing;
  integer owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      for (owing = 0; owing < HB_NUM_STREAMS; owing = owing + 1) begin
        owed_q[owing] <= cand[owing] && (cand_class[owing*ClassW+:ClassW] != ClassOther) &&
            !stream_deficit[owing*HB_DEFICIT_W+HB_DEFICIT_W-1] &&
            (stream_deficit[owing*HB_DEFICIT_W+:HB_DEFICIT_W] >= StopCredit);
      end
    end
  end

  // The greatest weight is taken by a tree of pairwise maxima, four levels
  // deep, rather than by a chain of sixteen compares.
  reg [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] owed_tree;
  reg [HB_WEIGHT_CFG_W-1:0] owed_left;
  reg [HB_WEIGHT_CFG_W-1:0] owed_right;
  integer owed_width;
  integer owed_pair;

  always @(*) begin
    for (owed = 0; owed < HB_NUM_STREAMS; owed = owed + 1) begin
      owed_tree[owed*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] =
          {HB_WEIGHT_CFG_W{owed_q[owed]}} & weight_q[owed*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
    end
    for (owed_width = HB_NUM_STREAMS / 2; owed_width >= 1; owed_width = owed_width / 2) begin
      for (owed_pair = 0; owed_pair < owed_width; owed_pair = owed_pair + 1) begin
        owed_left = owed_tree[(2*owed_pair)*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
        owed_right = owed_tree[(2*owed_pair+1)*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
        owed_tree[owed_pair*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] =
            (owed_left > owed_right) ? owed_left : owed_right;
      end
    end
    owed_weight = owed_tree[0+:HB_WEIGHT_CFG_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_weight_q <= {HB_WEIGHT_CFG_W{1'b0}};
    end else begin
      owed_weight_q <= owed_weight;
    end
  end

  // Share of the engines until the deadline. A running window is within it
  // when work(cap - done) W <= 4 w (deadline - now), with W the sum of the
  // backlogged streams' weights. Three registered stages select each engine's
  // window figures, form both products and compare them, so the flag takes the
  // iterations done 4 cycles before, the slack of 3 cycles before and the
  // weights of 4 cycles before, and no product sits on the pick's compare
  // chain.
  localparam integer WeightSumW = 8;
  localparam integer CostW = HB_SCHED_COST_W;
  localparam integer NeedW = CostW + WeightSumW;
  localparam integer RoomW = CostW + HB_WEIGHT_CFG_W + HB_ENGINE_W;
  localparam [RoomW-1:0] EngineCount = HB_NUM_ENGINES[RoomW-1:0];
  localparam integer SlackW = HB_SCHED_SLACK_W;
  localparam [CostW-1:0] CostSaturated = {CostW{1'b1}};
  localparam [CostW-1:0] LegCost = HB_LEG_COST[CostW-1:0];
  localparam [CostW-1:0] PassRound = 15'd7;

  reg [WeightSumW-1:0] weight_sum;
  reg [WeightSumW-1:0] weight_sum_q;
  integer summed;

  always @(*) begin
    weight_sum = {WeightSumW{1'b0}};
    for (summed = 0; summed < HB_NUM_STREAMS; summed = summed + 1) begin
      if (backlog_q[summed]) begin
        weight_sum = weight_sum + {{(WeightSumW - HB_WEIGHT_CFG_W) {1'b0}},
            weight_q[summed*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_sum_q <= {WeightSumW{1'b0}};
    end else begin
      weight_sum_q <= weight_sum;
    end
  end

  // cycles of n iterations with their initial passes
  function automatic [CostW-1:0] work_cost;
    input [HB_ITER_W-1:0] iterations;
    reg [CostW-1:0] passes;
    begin
      passes = ({{(CostW - HB_ITER_W) {1'b0}}, iterations} + PassRound) >> 3;
      work_cost = {{(CostW - HB_ITER_W) {1'b0}}, iterations} * IterCost + passes * LegCost;
    end
  endfunction

  reg [HB_NUM_ENGINES*CostW-1:0] share_cost_q;
  reg [HB_NUM_ENGINES*CostW-1:0] share_slack_q;
  reg [HB_NUM_ENGINES*HB_WEIGHT_CFG_W-1:0] share_weight_q;
  reg [HB_NUM_ENGINES*NeedW-1:0] share_need_q;
  reg [HB_NUM_ENGINES*RoomW-1:0] share_room_q;
  reg [HB_NUM_ENGINES-1:0] share_in_q;
  reg [HB_NUM_ENGINES*CostW-1:0] share_cost;
  reg [HB_NUM_ENGINES*CostW-1:0] share_slack;
  reg [HB_NUM_ENGINES*HB_WEIGHT_CFG_W-1:0] share_weight;
  reg [HB_STREAM_W-1:0] share_stream;
  reg [SlackW-1:0] slack_full;
  integer shared;
  integer staged;

  always @(*) begin
    for (shared = 0; shared < HB_NUM_ENGINES; shared = shared + 1) begin
      share_stream = eng_owner[shared*HB_STREAM_W+:HB_STREAM_W];
      slack_full = stream_slack[share_stream*SlackW+:SlackW];
      share_cost[shared*CostW+:CostW] = work_cost(stream_left[share_stream*HB_ITER_W+:HB_ITER_W]);
      share_slack[shared*CostW+:CostW] = (slack_full[SlackW-1:CostW] != {(SlackW - CostW) {1'b0}}) ?
          CostSaturated : slack_full[CostW-1:0];
      share_weight[shared*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] =
          weight_q[share_stream*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_cost_q   <= {(HB_NUM_ENGINES * CostW) {1'b0}};
      share_slack_q  <= {(HB_NUM_ENGINES * CostW) {1'b0}};
      share_weight_q <= {(HB_NUM_ENGINES * HB_WEIGHT_CFG_W) {1'b0}};
      share_need_q   <= {(HB_NUM_ENGINES * NeedW) {1'b0}};
      share_room_q   <= {(HB_NUM_ENGINES * RoomW) {1'b0}};
      share_in_q     <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      share_cost_q   <= share_cost;
      share_slack_q  <= share_slack;
      share_weight_q <= share_weight;
      for (staged = 0; staged < HB_NUM_ENGINES; staged = staged + 1) begin
        share_need_q[staged*NeedW+:NeedW] <=
            {{(NeedW - CostW) {1'b0}}, share_cost_q[staged*CostW+:CostW]} *
            {{(NeedW - WeightSumW) {1'b0}}, weight_sum_q};
        share_room_q[staged*RoomW+:RoomW] <=
            {{(RoomW - CostW) {1'b0}}, share_slack_q[staged*CostW+:CostW]} *
            {{(RoomW - HB_WEIGHT_CFG_W) {1'b0}},
             share_weight_q[staged*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W]} * EngineCount;
        share_in_q[staged] <= share_need_q[staged*NeedW+:NeedW] <=
            {{(NeedW - RoomW) {1'b0}}, share_room_q[staged*RoomW+:RoomW]};
      end
    end
  end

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
  // with a smaller balance per unit of weight (B_a w_b < B_b w_a, with the
  // weights of the cycle before)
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
      victim_weight[victim] = weight_q[victim_stream*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
      stop_cand[victim] = eng_running[victim] && !eng_truncating[victim] &&
          !eng_stop_pending[victim] && stream_running[victim_stream] &&
          !stream_retire[victim_stream] && !eng_stop_closed[victim] &&
          runs_out(stream_deficit[victim_stream*HB_DEFICIT_W+:HB_DEFICIT_W], victim_left[victim]);
      // A window within its share yields only to a stream owed a leg whose
      // weight is greater than its own.
      stop_group[victim*GroupW+:GroupW] =
          (stream_covered[victim_stream] ||
           (share_in_q[victim] && !(owed_weight_q > victim_weight[victim]))) ?
          GroupCovered : stream_miss[victim_stream] ? GroupMiss : GroupPlain;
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
