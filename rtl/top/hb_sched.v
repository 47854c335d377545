// Window scheduler. Each stream queues up to three ready windows, and its head
// window is dispatched, resumed, preempted or truncated at its deadline. A
// two-stage tournament picks urgent heads first, then heads of streams with
// credit left in their deficit, then any other, and earliest deadline within a
// class. A stop request goes to one running engine of a stream over its share
// when a window of the first two classes finds no engine, the stop that lands
// first and, among those, the stream with the smallest balance per weight.
module hb_sched (
    input wire clk,
    input wire rst_n,

    // stream configuration
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [ 63:0] cfg_weight,
    input wire [127:0] cfg_cap,
    input wire [383:0] cfg_period,

    // window ready from ingest
    input wire        win_valid,
    input wire [ 3:0] win_stream,
    input wire [15:0] win_wseq,
    input wire [ 7:0] win_erase,
    input wire [ 2:0] win_lag,

    // dispatch and resume
    output wire        disp_valid,
    input  wire        disp_ready,
    output wire [ 3:0] disp_stream,
    output wire [ 1:0] disp_engine,
    output wire [15:0] disp_wseq,
    output wire [ 7:0] disp_erase,
    output wire        disp_resume,

    // commit without an engine
    output wire        trunc_valid,
    input  wire        trunc_ready,
    output wire [ 3:0] trunc_stream,
    output wire [15:0] trunc_wseq,
    output wire [ 7:0] trunc_erase,
    output wire        trunc_saved,

    // engines
    input  wire [7:0] eng_state,
    input  wire [3:0] eng_iter_tick,
    input  wire [3:0] eng_leg_tick,
    input  wire [3:0] eng_done,
    output wire [3:0] eng_stop_req,
    output wire [3:0] eng_trunc_req,
    output wire [3:0] eng_abort_req,

    // context manager events
    input wire [ 3:0] ctx_load_abort,
    input wire [27:0] ctx_eng_leglen,
    input wire        save_done_valid,
    input wire [ 3:0] save_done_stream,
    input wire        ctx_drop_valid,
    input wire [ 3:0] ctx_drop_stream,

    // stream halts
    input wire [15:0] sched_halt_set,

    // window retirements
    input wire       cmt_done_valid,
    input wire [3:0] cmt_done_stream,

    // stream status
    output wire [15:0] stream_late,
    output wire [15:0] stream_active,
    output wire [15:0] sched_ref_clr,
    output wire [15:0] cnt_iter_inc,
    output wire [15:0] cnt_preempt_inc
);
  `include "hb_defs.vh"

  localparam integer ClassW = 2;
  localparam [ClassW-1:0] ClassOther = 2'd0;
  localparam [ClassW-1:0] ClassEligible = 2'd1;
  localparam [ClassW-1:0] ClassUrgent = 2'd2;
  localparam integer SlackW = 26;

  // The engine state shows a finished window as DONE or STOPPED, so the done
  // pulses are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_NUM_ENGINES-1:0] sched_unused_done = eng_done;

  // read by the checker only
  wire [HB_NUM_STREAMS-1:0] sched_queue_full;
  wire [HB_NUM_STREAMS*HB_TIME_W-1:0] sched_head_deadline;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_deficit;
  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_balance;
  wire [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] sched_weight;
  wire [HB_NUM_STREAMS-1:0] sched_covered;
  wire [HB_NUM_STREAMS-1:0] sched_miss;
  reg [14:0] stop_extra_q;

  // read by the checker and trace
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_deficit_next;
  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_balance_next;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [HB_TIME_W-1:0] sched_now;
  wire [HB_TIME_W-1:0] sched_now_next = sched_now + 1'b1;

  // per-stream view
  wire [HB_NUM_STREAMS-1:0] sched_stalled;
  wire [HB_NUM_STREAMS-1:0] sched_backlogged;
  wire [HB_NUM_STREAMS-1:0] sched_active;
  wire [HB_NUM_STREAMS-1:0] sched_running;
  wire [HB_NUM_STREAMS-1:0] sched_waiting;
  wire [HB_NUM_STREAMS-1:0] sched_preempted;
  wire [HB_NUM_STREAMS-1:0] sched_in_flight;
  wire [HB_NUM_STREAMS-1:0] sched_retire;
  wire [HB_NUM_STREAMS-1:0] sched_ref_clr_now;
  wire [HB_NUM_STREAMS-1:0] sched_preempt_now;
  wire [HB_NUM_STREAMS-1:0] sched_late;
  wire [HB_NUM_STREAMS-1:0] sched_urgent;
  wire [HB_NUM_STREAMS-1:0] sched_arriving;
  wire [HB_NUM_STREAMS-1:0] sched_positive;
  wire [HB_NUM_STREAMS-1:0] sched_eligible;
  wire [HB_NUM_STREAMS*SlackW-1:0] sched_head_slack;
  wire [HB_NUM_STREAMS*HB_WSEQ_W-1:0] sched_head_wseq;
  wire [HB_NUM_STREAMS*HB_ROUNDS-1:0] sched_head_erase;
  wire [HB_NUM_STREAMS-1:0] sched_cand;
  wire [HB_NUM_STREAMS*ClassW-1:0] sched_class;
  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_debt;
  wire [HB_NUM_STREAMS-1:0] sched_trunc_need;
  wire sched_replenish;

  // per-engine view
  wire [HB_NUM_ENGINES-1:0] eng_reserved;
  wire [HB_NUM_ENGINES-1:0] eng_held;
  wire [HB_NUM_ENGINES*HB_STREAM_W-1:0] eng_owner;
  wire [HB_NUM_ENGINES-1:0] eng_incoming;
  wire [HB_NUM_ENGINES*HB_STREAM_W-1:0] eng_incoming_owner;
  wire [HB_NUM_ENGINES-1:0] eng_free;
  wire [HB_NUM_ENGINES-1:0] eng_takeable;
  wire [HB_NUM_ENGINES-1:0] eng_settled;
  wire [HB_NUM_ENGINES-1:0] eng_running;
  wire [HB_NUM_ENGINES-1:0] eng_abort_now;
  wire [HB_NUM_ENGINES-1:0] eng_trunc_now;
  wire [HB_NUM_ENGINES-1:0] eng_stop_now;
  wire [HB_NUM_ENGINES-1:0] eng_stop_pending;
  wire [HB_NUM_ENGINES-1:0] eng_truncating;
  wire [HB_NUM_ENGINES*HB_LEGLEN_W-1:0] eng_leg_left;
  reg [HB_NUM_ENGINES-1:0] stop_pick_q;

  // selection and dispatch offer
  wire sel_valid_s2;
  wire [HB_STREAM_W-1:0] sel_stream_s2;
  wire [ClassW-1:0] sel_class_s2;
  reg offer_valid;
  reg [HB_STREAM_W-1:0] offer_stream;
  reg [HB_ENGINE_W-1:0] offer_engine;
  reg [HB_WSEQ_W-1:0] offer_wseq;
  reg [HB_ROUNDS-1:0] offer_erase;
  reg offer_resume;
  wire offer_fire;
  wire offer_taken = offer_valid && disp_ready;
  wire [HB_ENGINE_W-1:0] offer_engine_next;

  // truncation offer
  reg trunc_offer_valid;
  reg [HB_STREAM_W-1:0] trunc_offer_stream;
  reg [HB_WSEQ_W-1:0] trunc_offer_wseq;
  reg [HB_ROUNDS-1:0] trunc_offer_erase;
  reg trunc_offer_saved;
  wire trunc_fire;
  reg [HB_STREAM_W-1:0] trunc_pick;

  // iteration ticks per stream
  reg [HB_NUM_STREAMS-1:0] sched_iter_tick;
  reg [HB_NUM_STREAMS-1:0] sched_ref_clr_q;
  reg [HB_NUM_STREAMS-1:0] cnt_iter_q;
  reg [HB_NUM_STREAMS-1:0] cnt_preempt_q;
  integer tick;

  // cycle time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_now <= {HB_TIME_W{1'b0}};
    end else begin
      sched_now <= sched_now_next;
    end
  end

  // The ready time is win_lag cycles before the window is announced.
  wire [HB_PERIOD_W-1:0] push_period = cfg_period[win_stream*HB_PERIOD_W+:HB_PERIOD_W];
  wire [HB_TIME_W-1:0] push_deadline = sched_now -
      {{(HB_TIME_W - HB_WIN_LAG_W) {1'b0}}, win_lag} +
      {{(HB_TIME_W - HB_PERIOD_W - 2) {1'b0}}, push_period, 2'b00};

  always @(*) begin
    sched_iter_tick = {HB_NUM_STREAMS{1'b0}};
    for (tick = 0; tick < HB_NUM_ENGINES; tick = tick + 1) begin
      if (eng_iter_tick[tick] && eng_reserved[tick]) begin
        sched_iter_tick[eng_owner[tick*HB_STREAM_W+:HB_STREAM_W]] = 1'b1;
      end
    end
  end

  // Replenish every backlogged stream when no active stream has credit left.
  // Without an active stream nobody could use the credit, so none is given.
  assign sched_replenish = (|sched_active) && !(|(sched_active & sched_positive));

  // streams
  genvar s;
  generate
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin : g_stream
      wire engine_held;

      hb_sched_stream u_stream (
          .clk              (clk),
          .rst_n            (rst_n),
          .now_next         (sched_now_next),
          .cfg_enabled      (cfg_enabled[s]),
          .cfg_enable_pulse (cfg_enable_pulse[s]),
          .cfg_disable_pulse(cfg_disable_pulse[s]),
          .cfg_weight       (cfg_weight[s*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W]),
          .cfg_cap          (cfg_cap[s*HB_ITER_W+:HB_ITER_W]),
          .halt             (sched_halt_set[s]),
          .win_hit          (win_valid && (win_stream == s)),
          .win_deadline     (push_deadline),
          .win_wseq         (win_wseq),
          .win_erase        (win_erase),
          .dispatch         (offer_fire && (sel_stream_s2 == s)),
          .dispatch_engine  (offer_engine_next),
          .dispatch_taken   (offer_taken && (offer_stream == s)),
          .trunc_offer      (trunc_fire && (trunc_pick == s)),
          .eng_state        (eng_state),
          .ctx_load_abort   (ctx_load_abort),
          .iter_tick        (sched_iter_tick[s]),
          .save_done        (save_done_valid && (save_done_stream == s)),
          .ctx_drop         (ctx_drop_valid && (ctx_drop_stream == s)),
          .cmt_done         (cmt_done_valid && (cmt_done_stream == s)),
          .replenish        (sched_replenish),
          .stop_extra       (stop_extra_q),
          .head_waiting     (sched_waiting[s]),
          .head_preempted   (sched_preempted[s]),
          .head_running     (sched_running[s]),
          .in_flight        (sched_in_flight[s]),
          .head_deadline    (sched_head_deadline[s*HB_TIME_W+:HB_TIME_W]),
          .head_wseq        (sched_head_wseq[s*HB_WSEQ_W+:HB_WSEQ_W]),
          .head_erase       (sched_head_erase[s*HB_ROUNDS+:HB_ROUNDS]),
          .head_late        (sched_late[s]),
          .head_slack       (sched_head_slack[s*SlackW+:SlackW]),
          .head_urgent      (sched_urgent[s]),
          .head_arriving    (sched_arriving[s]),
          .retire           (sched_retire[s]),
          .stalled          (sched_stalled[s]),
          .queue_full       (sched_queue_full[s]),
          .ref_clr          (sched_ref_clr_now[s]),
          .preempted        (sched_preempt_now[s]),
          .backlogged       (sched_backlogged[s]),
          .active           (sched_active[s]),
          .positive         (sched_positive[s]),
          .deficit          (sched_deficit[s*HB_DEFICIT_W+:HB_DEFICIT_W]),
          .deficit_next     (sched_deficit_next[s*HB_DEFICIT_W+:HB_DEFICIT_W]),
          .balance          (sched_balance[s*HB_DEFICIT_W+:HB_DEFICIT_W]),
          .balance_next     (sched_balance_next[s*HB_DEFICIT_W+:HB_DEFICIT_W]),
          .weight_used      (sched_weight[s*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W]),
          .covered          (sched_covered[s]),
          .would_miss       (sched_miss[s])
      );

      // A stream whose previous window still holds an engine waits for the
      // engine's release, so two engines never hold one stream.
      reg held_any;
      integer h;

      always @(*) begin
        held_any = 1'b0;
        for (h = 0; h < HB_NUM_ENGINES; h = h + 1) begin
          if ((eng_held[h] && (eng_owner[h*HB_STREAM_W+:HB_STREAM_W] == s)) ||
              (eng_incoming[h] && (eng_incoming_owner[h*HB_STREAM_W+:HB_STREAM_W] == s))) begin
            held_any = 1'b1;
          end
        end
      end
      assign engine_held = held_any;

      wire stream_open = cfg_enabled[s] && !cfg_disable_pulse[s] && !sched_halt_set[s] &&
          !sched_retire[s];

      assign sched_eligible[s] = sched_backlogged[s] && sched_positive[s];
      assign sched_cand[s] = (sched_waiting[s] || sched_preempted[s]) && stream_open &&
          !sched_late[s] && !engine_held;
      assign sched_trunc_need[s] = (sched_waiting[s] || sched_preempted[s]) && stream_open &&
          !sched_stalled[s] && sched_late[s];
      assign sched_class[s*ClassW+:ClassW] = sched_urgent[s] ? ClassUrgent :
          sched_eligible[s] ? ClassEligible : ClassOther;

      // The third class goes by the smallest debt first, so its debt is the
      // first key after the class there, and zero in the other classes.
      assign sched_debt[s*HB_DEFICIT_W+:HB_DEFICIT_W] =
          (sched_eligible[s] || !sched_deficit[s*HB_DEFICIT_W+HB_DEFICIT_W-1]) ?
          {HB_DEFICIT_W{1'b0}} : (~sched_deficit[s*HB_DEFICIT_W+:HB_DEFICIT_W] + 1'b1);
    end
  endgenerate

  // dispatch selection
  hb_sched_select u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .cand       (sched_cand),
      .cand_class (sched_class),
      .cand_slack (sched_head_slack),
      .cand_debt  (sched_debt),
      .pick_valid (sel_valid_s2),
      .pick_stream(sel_stream_s2),
      .pick_class (sel_class_s2)
  );

  // The pick shows the candidates of two cycles ago, so we wait while a stream
  // has since become a candidate or moved up a class, and check the pick
  // against its current class. Top-ups are not waited for, because while
  // every stream is in debt they come every cycle and would idle the engines.
  reg [HB_NUM_STREAMS-1:0] sel_cand_q;
  reg [HB_NUM_STREAMS*ClassW-1:0] sel_class_q;
  reg sel_rise_q;
  reg sel_rise;
  integer rise;

  always @(*) begin
    sel_rise = 1'b0;
    for (rise = 0; rise < HB_NUM_STREAMS; rise = rise + 1) begin
      if (sched_cand[rise] && (!sel_cand_q[rise] ||
          (sched_class[rise*ClassW+:ClassW] > sel_class_q[rise*ClassW+:ClassW]))) begin
        sel_rise = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_cand_q  <= {HB_NUM_STREAMS{1'b0}};
      sel_class_q <= {(HB_NUM_STREAMS * ClassW) {1'b0}};
      sel_rise_q  <= 1'b0;
    end else begin
      sel_cand_q  <= sched_cand;
      sel_class_q <= sched_class;
      sel_rise_q  <= sel_rise;
    end
  end

  wire sel_current = !sel_rise && !sel_rise_q;
  wire [ClassW-1:0] sel_class_now = sched_class[sel_stream_s2*ClassW+:ClassW];

  // Dispatch offer to the lowest idle engine, else for a new window to the
  // lowest engine being saved with nothing loading beside it. A resume waits
  // for an idle engine, because its restore cannot start before the release.
  reg [HB_ENGINE_W-1:0] offer_engine_pick;
  integer pick;

  wire [HB_NUM_ENGINES-1:0] eng_beside = sched_preempted[sel_stream_s2] ?
      {HB_NUM_ENGINES{1'b0}} : eng_takeable;

  always @(*) begin
    offer_engine_pick = {HB_ENGINE_W{1'b0}};
    for (pick = HB_NUM_ENGINES - 1; pick >= 0; pick = pick - 1) begin
      if (eng_beside[pick]) begin
        offer_engine_pick = pick[HB_ENGINE_W-1:0];
      end
    end
    for (pick = HB_NUM_ENGINES - 1; pick >= 0; pick = pick - 1) begin
      if (eng_free[pick]) begin
        offer_engine_pick = pick[HB_ENGINE_W-1:0];
      end
    end
  end

  assign offer_engine_next = offer_engine_pick;

  // A new head, a finished save or a top-up reaches the candidates one or two
  // cycles late, so an engine that went free in the last two cycles does not
  // take the older pick. One free for longer may, or a run of arrivals could
  // keep every engine idle.
  wire sel_arrival_hold = ((|sched_arriving) || sched_replenish) && !eng_settled[offer_engine_next];

  assign offer_fire = sel_valid_s2 && sel_current && !sel_arrival_hold &&
      sched_cand[sel_stream_s2] && (sel_class_now >= sel_class_s2) &&
      (|(eng_free | eng_beside)) && disp_ready && !offer_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid  <= 1'b0;
      offer_stream <= {HB_STREAM_W{1'b0}};
      offer_engine <= {HB_ENGINE_W{1'b0}};
      offer_wseq   <= {HB_WSEQ_W{1'b0}};
      offer_erase  <= {HB_ROUNDS{1'b0}};
      offer_resume <= 1'b0;
    end else if (offer_fire) begin
      offer_valid  <= 1'b1;
      offer_stream <= sel_stream_s2;
      offer_engine <= offer_engine_next;
      offer_wseq   <= sched_head_wseq[sel_stream_s2*HB_WSEQ_W+:HB_WSEQ_W];
      offer_erase  <= sched_head_erase[sel_stream_s2*HB_ROUNDS+:HB_ROUNDS];
      offer_resume <= sched_preempted[sel_stream_s2];
    end else if (offer_taken) begin
      offer_valid <= 1'b0;
    end
  end

  // truncation offer, lowest late stream
  integer need;

  always @(*) begin
    trunc_pick = {HB_STREAM_W{1'b0}};
    for (need = HB_NUM_STREAMS - 1; need >= 0; need = need - 1) begin
      if (sched_trunc_need[need]) begin
        trunc_pick = need[HB_STREAM_W-1:0];
      end
    end
  end

  assign trunc_fire = (|sched_trunc_need) && !trunc_offer_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_offer_valid  <= 1'b0;
      trunc_offer_stream <= {HB_STREAM_W{1'b0}};
      trunc_offer_wseq   <= {HB_WSEQ_W{1'b0}};
      trunc_offer_erase  <= {HB_ROUNDS{1'b0}};
      trunc_offer_saved  <= 1'b0;
    end else if (trunc_fire) begin
      trunc_offer_valid  <= 1'b1;
      trunc_offer_stream <= trunc_pick;
      trunc_offer_wseq   <= sched_head_wseq[trunc_pick*HB_WSEQ_W+:HB_WSEQ_W];
      trunc_offer_erase  <= sched_head_erase[trunc_pick*HB_ROUNDS+:HB_ROUNDS];
      trunc_offer_saved  <= sched_preempted[trunc_pick];
    end else if (trunc_ready) begin
      trunc_offer_valid <= 1'b0;
    end
  end

  // engines
  genvar e;
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_engine
      hb_sched_engine u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .estate        (eng_state[e*HB_ESTATE_W+:HB_ESTATE_W]),
          .iter_tick     (eng_iter_tick[e]),
          .leg_tick      (eng_leg_tick[e]),
          .leglen        (ctx_eng_leglen[e*HB_LEGLEN_W+:HB_LEGLEN_W]),
          .load_abort    (ctx_load_abort[e]),
          .reserve       (offer_fire && (offer_engine_next == e)),
          .reserve_stream(sel_stream_s2),
          .stream_retire (sched_retire),
          .stream_late   (sched_late),
          .stop_issue    (stop_pick_q[e]),
          .reserved      (eng_reserved[e]),
          .held          (eng_held[e]),
          .owner         (eng_owner[e*HB_STREAM_W+:HB_STREAM_W]),
          .incoming      (eng_incoming[e]),
          .incoming_owner(eng_incoming_owner[e*HB_STREAM_W+:HB_STREAM_W]),
          .free          (eng_free[e]),
          .takeable      (eng_takeable[e]),
          .settled       (eng_settled[e]),
          .running       (eng_running[e]),
          .abort_now     (eng_abort_now[e]),
          .trunc_now     (eng_trunc_now[e]),
          .stop_now      (eng_stop_now[e]),
          .stop_pending  (eng_stop_pending[e]),
          .truncating    (eng_truncating[e]),
          .leg_left      (eng_leg_left[e*HB_LEGLEN_W+:HB_LEGLEN_W])
      );
    end
  endgenerate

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
          (ctx_eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W] > leg_longest)) begin
        leg_longest = ctx_eng_leglen[longest*HB_LEGLEN_W+:HB_LEGLEN_W];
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

  // Preemption. While more windows of the first two classes wait than engines
  // will take them, we ask one more running engine to stop, at most one per
  // cycle. A window that would miss its deadline is stopped only when no
  // other candidate exists, and a covered one only for an urgent window.
  // The stop that lands first wins, then the smallest balance per unit of
  // weight, then the lower engine.
  localparam integer WaitCountW = 5;
  localparam integer ProductW = HB_DEFICIT_W + HB_WEIGHT_CFG_W + 1;

  reg [WaitCountW-1:0] high_waiting;
  reg [WaitCountW-1:0] engines_serving;
  integer high;

  always @(*) begin
    high_waiting = {WaitCountW{1'b0}};
    for (high = 0; high < HB_NUM_STREAMS; high = high + 1) begin
      high_waiting = high_waiting + {{(WaitCountW - 1) {1'b0}},
          sched_cand[high] && (sched_class[high*ClassW+:ClassW] != ClassOther)};
    end
    engines_serving = {WaitCountW{1'b0}};
    for (high = 0; high < HB_NUM_ENGINES; high = high + 1) begin
      engines_serving = engines_serving + {{(WaitCountW - 1) {1'b0}},
          eng_free[high] || eng_stop_pending[high] || eng_takeable[high]};
    end
  end

  wire stop_wanted = sel_valid_s2 && (sel_class_s2 != ClassOther) &&
      (high_waiting > engines_serving);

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
      victim_balance[victim] = sched_balance[victim_stream*HB_DEFICIT_W+:HB_DEFICIT_W];
      victim_weight[victim] = sched_weight[victim_stream*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
      stop_cand[victim] = eng_running[victim] && !eng_truncating[victim] &&
          !eng_stop_pending[victim] && sched_running[victim_stream] &&
          !sched_retire[victim_stream] &&
          runs_out(sched_deficit[victim_stream*HB_DEFICIT_W+:HB_DEFICIT_W], victim_left[victim]);
      stop_group[victim*GroupW+:GroupW] = sched_covered[victim_stream] ? GroupCovered :
          sched_miss[victim_stream] ? GroupMiss : GroupPlain;
    end

    // Every ordered pair is compared in parallel, so that the scan below
    // chains only these bits and not the products behind them.
    for (victim = 0; victim < HB_NUM_ENGINES; victim = victim + 1) begin
      for (other = 0; other < HB_NUM_ENGINES; other = other + 1) begin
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
    end else if (group_found[GroupCovered] && (sel_class_s2 == ClassUrgent)) begin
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

  // registered pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ref_clr_q <= {HB_NUM_STREAMS{1'b0}};
      cnt_iter_q      <= {HB_NUM_STREAMS{1'b0}};
      cnt_preempt_q   <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      sched_ref_clr_q <= sched_ref_clr_now;
      cnt_iter_q      <= sched_iter_tick;
      cnt_preempt_q   <= sched_preempt_now;
    end
  end

  assign disp_valid = offer_valid;
  assign disp_stream = offer_stream;
  assign disp_engine = offer_engine;
  assign disp_wseq = offer_wseq;
  assign disp_erase = offer_erase;
  assign disp_resume = offer_resume;
  assign trunc_valid = trunc_offer_valid;
  assign trunc_stream = trunc_offer_stream;
  assign trunc_wseq = trunc_offer_wseq;
  assign trunc_erase = trunc_offer_erase;
  assign trunc_saved = trunc_offer_saved;
  assign eng_stop_req = eng_stop_now;
  assign eng_trunc_req = eng_trunc_now;
  assign eng_abort_req = eng_abort_now;
  assign stream_active = sched_in_flight;
  assign stream_late = sched_late;
  assign sched_ref_clr = sched_ref_clr_q;
  assign cnt_iter_inc = cnt_iter_q;
  assign cnt_preempt_inc = cnt_preempt_q;

endmodule
