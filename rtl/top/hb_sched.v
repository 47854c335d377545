// Window scheduler. Each stream queues up to three ready windows, and its head
// window is dispatched, resumed, preempted or truncated at its truncation point
// ahead of the deadline. A two-stage tournament picks urgent heads first, then
// heads of streams with credit left in their deficit, then any other, and
// earliest deadline within a class. A stop request goes to one running engine
// of a stream over its share when a window of the first two classes finds no
// engine, the stop that lands first and, among those, the stream with the
// smallest balance per weight. Engine-less commits go out in deadline order.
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
    output wire [3:0] load_abort_req,

    // context manager events
    input wire [ 3:0] ctx_load_abort,
    input wire [ 3:0] ctx_leglen_load,
    input wire [27:0] ctx_leglen_next,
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
  localparam integer SlackW = HB_SCHED_SLACK_W;

  // The engine state shows a finished window as DONE or STOPPED, so the done
  // pulses are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_NUM_ENGINES-1:0] sched_unused_done = eng_done;

  // read by the checker only
  wire [HB_NUM_STREAMS-1:0] sched_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HB_NUM_STREAMS*HB_TIME_W-1:0] sched_head_deadline;

  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_deficit;
  wire [HB_NUM_STREAMS*HB_DEFICIT_W-1:0] sched_balance;
  wire [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] sched_weight;
  wire [HB_NUM_STREAMS-1:0] sched_covered;
  wire [HB_NUM_STREAMS-1:0] sched_miss;
  wire [HB_NUM_STREAMS*HB_ITER_W-1:0] sched_left;
  wire [HB_SCHED_COST_W-1:0] stop_extra;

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
  reg [HB_NUM_STREAMS-1:0] sched_trunc_request;
  wire sched_replenish;

  // deadline guard per stream
  wire [HB_NUM_STREAMS-1:0] sched_run_due;
  wire [HB_NUM_STREAMS-1:0] sched_engineless_due;
  wire [HB_NUM_STREAMS-1:0] sched_start_closed;
  wire [HB_NUM_STREAMS-1:0] sched_abort_load;
  wire [HB_NUM_STREAMS-1:0] sched_lane_hold;
  wire [HB_NUM_STREAMS-1:0] sched_hold;
  wire [HB_NUM_STREAMS-1:0] sched_head_bound;
  wire [HB_NUM_STREAMS-1:0] sched_second_valid;
  wire [HB_NUM_STREAMS*HB_NUM_STREAMS-1:0] sched_head_before;
  wire [HB_NUM_STREAMS*HB_SCHED_RANK_W-1:0] sched_rank;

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
  wire [HB_NUM_ENGINES-1:0] eng_load_abort;
  wire [HB_NUM_ENGINES-1:0] eng_stop_closed;

  // read by the trace
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_NUM_ENGINES-1:0] eng_stop_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HB_NUM_ENGINES-1:0] stop_pick_q;

  // selection and dispatch offer
  wire sel_valid_s2;
  wire [HB_STREAM_W-1:0] sel_stream_s2;
  wire [ClassW-1:0] sel_class_s2;
  wire offer_valid;
  wire [HB_STREAM_W-1:0] offer_stream;
  wire [HB_ENGINE_W-1:0] offer_engine;
  wire [HB_WSEQ_W-1:0] offer_wseq;
  wire [HB_ROUNDS-1:0] offer_erase;
  wire offer_resume;
  wire [HB_NUM_STREAMS-1:0] offer_dispatch;
  wire [HB_NUM_ENGINES-1:0] offer_reserve;
  wire [HB_STREAM_W-1:0] offer_next_stream;
  wire offer_taken;
  wire [HB_ENGINE_W-1:0] offer_engine_next;

  // read by the checker and the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  wire offer_fire;
  /* verilator lint_on UNUSEDSIGNAL */

  // truncation offer
  wire trunc_offer_valid;
  wire [HB_STREAM_W-1:0] trunc_offer_stream;
  wire [HB_WSEQ_W-1:0] trunc_offer_wseq;
  wire [HB_ROUNDS-1:0] trunc_offer_erase;
  wire trunc_offer_saved;
  wire trunc_fire;
  wire [HB_STREAM_W-1:0] trunc_pick;

  // iteration ticks per stream
  reg [HB_NUM_STREAMS-1:0] sched_iter_tick;
  reg [HB_NUM_STREAMS-1:0] sched_ref_clr_q;
  reg [HB_NUM_STREAMS-1:0] cnt_iter_q;
  reg [HB_NUM_STREAMS-1:0] cnt_preempt_q;
  integer tick;
  integer asked;

  // cycle time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_now <= {HB_TIME_W{1'b0}};
    end else begin
      sched_now <= sched_now_next;
    end
  end

  // The ready time is win_lag cycles before the window is announced. Each
  // stream's deadline base, the time plus four of its periods, is registered
  // for the next cycle, so an announcement only selects its stream's base and
  // subtracts the lag, and the period sum stays off the path from the
  // announcement ports into the queue entries. An announcement in cycle t so
  // takes the period of cycle t - 1.
  reg [HB_NUM_STREAMS*HB_TIME_W-1:0] push_base;
  reg [HB_NUM_STREAMS*HB_TIME_W-1:0] push_base_next;
  integer based;

  // Four periods end in two zero bits, so the one of the next cycle's time
  // goes into bit 0 of the sum rather than through an increment first. The
  // period comes from the configuration port late in the cycle, so the sum
  // is a carry-select over bytes: each byte is added with a carry in of 0
  // and of 1 at once, and the carries only choose between them.
  localparam integer AddBlockW = 8;
  localparam integer AddBlocks = HB_TIME_W / AddBlockW;

  function automatic [HB_TIME_W-1:0] base_sum;
    input [HB_TIME_W-1:0] time_now;
    input [HB_TIME_W-1:0] addend;
    reg [AddBlockW:0] sum_zero;
    reg [AddBlockW:0] sum_one;
    reg carry;
    integer block;
    begin
      base_sum = {HB_TIME_W{1'b0}};
      carry = 1'b0;
      for (block = 0; block < AddBlocks; block = block + 1) begin
        sum_zero = {1'b0, time_now[block*AddBlockW+:AddBlockW]} +
            {1'b0, addend[block*AddBlockW+:AddBlockW]};
        sum_one = {1'b0, time_now[block*AddBlockW+:AddBlockW]} +
            {1'b0, addend[block*AddBlockW+:AddBlockW]} + 1'b1;
        base_sum[block*AddBlockW+:AddBlockW] = carry ? sum_one[AddBlockW-1:0] :
            sum_zero[AddBlockW-1:0];
        carry = carry ? sum_one[AddBlockW] : sum_zero[AddBlockW];
      end
    end
  endfunction

  always @(*) begin
    for (based = 0; based < HB_NUM_STREAMS; based = based + 1) begin
      push_base_next[based*HB_TIME_W+:HB_TIME_W] = base_sum(sched_now, {
          {(HB_TIME_W - HB_PERIOD_W - 2) {1'b0}},
          cfg_period[based*HB_PERIOD_W+:HB_PERIOD_W],
          2'b01});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_base <= {(HB_NUM_STREAMS * HB_TIME_W) {1'b0}};
    end else begin
      push_base <= push_base_next;
    end
  end

  // The announced stream's base is selected as an AND-OR of the stream
  // decode, so the stream port drives sixteen compares and not the selects of
  // a 32-bit mux tree. The lag is subtracted from the low bits alone, and a
  // borrow out of them takes the upper bits as already decremented for every
  // stream, so no carry runs from the lag port through the upper bits.
  localparam integer PushUpperW = HB_TIME_W - HB_WIN_LAG_W;

  reg [HB_TIME_W-1:0] push_base_win;
  reg [PushUpperW-1:0] push_upper_less;
  integer picked;

  always @(*) begin
    push_base_win   = {HB_TIME_W{1'b0}};
    push_upper_less = {PushUpperW{1'b0}};
    for (picked = 0; picked < HB_NUM_STREAMS; picked = picked + 1) begin
      push_base_win = push_base_win |
          ({HB_TIME_W{win_stream == picked[HB_STREAM_W-1:0]}} &
           push_base[picked*HB_TIME_W+:HB_TIME_W]);
      push_upper_less = push_upper_less |
          ({PushUpperW{win_stream == picked[HB_STREAM_W-1:0]}} &
           (push_base[picked*HB_TIME_W+HB_WIN_LAG_W+:PushUpperW] - 1'b1));
    end
  end

  wire [HB_WIN_LAG_W:0] push_low = {1'b0, push_base_win[HB_WIN_LAG_W-1:0]} - {1'b0, win_lag};
  wire [HB_TIME_W-1:0] push_deadline = {
      push_low[HB_WIN_LAG_W] ? push_upper_less : push_base_win[HB_TIME_W-1:HB_WIN_LAG_W],
      push_low[HB_WIN_LAG_W-1:0]};

  always @(*) begin
    sched_trunc_request = {HB_NUM_STREAMS{1'b0}};
    for (asked = 0; asked < HB_NUM_ENGINES; asked = asked + 1) begin
      if (eng_trunc_now[asked]) begin
        sched_trunc_request[eng_owner[asked*HB_STREAM_W+:HB_STREAM_W]] = 1'b1;
      end
    end
  end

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
  // A stream over its share that holds an engine while every waiting head is
  // in debt also calls a top-up, so the round ends without waiting for the
  // running streams with credit to spend it.
  reg [HB_NUM_ENGINES-1:0] topup_running_q;
  reg topup_held_over;
  integer over;

  // Engine states reach the scheduler's head registers a cycle late, so the
  // held engine is taken from the registered state too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topup_running_q <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      topup_running_q <= eng_running;
    end
  end

  always @(*) begin
    topup_held_over = 1'b0;
    for (over = 0; over < HB_NUM_ENGINES; over = over + 1) begin
      if (topup_running_q[over] && !sched_positive[eng_owner[over*HB_STREAM_W+:HB_STREAM_W]]) begin
        topup_held_over = 1'b1;
      end
    end
  end

  // A head leaves the wait at its offer, but the rules count it as waiting
  // until the context manager takes the offer, so a standing offer waits here.
  wire [HB_NUM_STREAMS-1:0] topup_offered = {{(HB_NUM_STREAMS - 1) {1'b0}}, offer_valid} <<
      offer_stream;
  wire [HB_NUM_STREAMS-1:0] topup_waiting = sched_active &
      (sched_waiting | sched_preempted | topup_offered);
  wire topup_round_spent = !(|(sched_active & sched_positive));
  wire topup_waiting_spent = (|topup_waiting) && !(|(topup_waiting & sched_positive));

  assign sched_replenish = (|sched_active) &&
      (topup_round_spent || (topup_held_over && topup_waiting_spent));

  // streams
  genvar s;
  generate
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin : g_stream
      wire engine_held;

      hb_sched_stream #(
          .RANK_W(HB_SCHED_RANK_W)
      ) u_stream (
          .clk              (clk),
          .rst_n            (rst_n),
          .now              (sched_now),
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
          .dispatch         (offer_dispatch[s]),
          .dispatch_engine  (offer_engine_next),
          .dispatch_taken   (offer_taken && (offer_stream == s)),
          .trunc_offer      (trunc_fire && (trunc_pick == s)),
          .trunc_request    (sched_trunc_request[s]),
          .eng_state        (eng_state),
          .ctx_load_abort   (ctx_load_abort),
          .iter_tick        (sched_iter_tick[s]),
          .save_done        (save_done_valid && (save_done_stream == s)),
          .ctx_drop         (ctx_drop_valid && (ctx_drop_stream == s)),
          .cmt_done         (cmt_done_valid && (cmt_done_stream == s)),
          .replenish        (sched_replenish),
          .stop_extra       (stop_extra),
          .rank             (sched_rank[s*HB_SCHED_RANK_W+:HB_SCHED_RANK_W]),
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
          .second_valid     (sched_second_valid[s]),
          .head_bound       (sched_head_bound[s]),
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
          .would_miss       (sched_miss[s]),
          .left             (sched_left[s*HB_ITER_W+:HB_ITER_W]),
          .run_due          (sched_run_due[s]),
          .engineless_due   (sched_engineless_due[s]),
          .start_closed     (sched_start_closed[s]),
          .abort_load       (sched_abort_load[s]),
          .lane_hold        (sched_lane_hold[s])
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
          !sched_start_closed[s] && !engine_held;
      assign sched_trunc_need[s] = (sched_waiting[s] || sched_preempted[s]) && stream_open &&
          !sched_stalled[s] && sched_engineless_due[s];
      assign sched_hold[s] = sched_lane_hold[s] && stream_open;
      assign sched_class[s*ClassW+:ClassW] = sched_urgent[s] ? ClassUrgent :
          sched_eligible[s] ? ClassEligible : ClassOther;

      // The third class goes by the smallest debt first, so its debt is the
      // first key after the class there, and zero in the other classes.
      assign sched_debt[s*HB_DEFICIT_W+:HB_DEFICIT_W] =
          (sched_eligible[s] || !sched_deficit[s*HB_DEFICIT_W+HB_DEFICIT_W-1]) ?
          {HB_DEFICIT_W{1'b0}} : (~sched_deficit[s*HB_DEFICIT_W+:HB_DEFICIT_W] + 1'b1);
    end
  endgenerate

  // deadline order of the engine-less-bound windows
  hb_sched_rank #(
      .STREAMS(HB_NUM_STREAMS),
      .TIME_W (HB_TIME_W),
      .RANK_W (HB_SCHED_RANK_W)
  ) u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_deadline(sched_head_deadline),
      .head_bound   (sched_head_bound),
      .second_valid (sched_second_valid),
      .head_before  (sched_head_before),
      .rank         (sched_rank)
  );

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

  // dispatch offer
  hb_sched_offer #(
      .STREAMS  (HB_NUM_STREAMS),
      .STREAM_W (HB_STREAM_W),
      .ENGINES  (HB_NUM_ENGINES),
      .ENGINE_W (HB_ENGINE_W),
      .CLASS_W  (ClassW),
      .DEFICIT_W(HB_DEFICIT_W),
      .SLACK_W  (SlackW),
      .WSEQ_W   (HB_WSEQ_W),
      .ROUNDS   (HB_ROUNDS)
  ) u_offer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cand          (sched_cand),
      .cand_class    (sched_class),
      .cand_deficit  (sched_deficit),
      .cand_slack    (sched_head_slack),
      .head_preempted(sched_preempted),
      .head_wseq     (sched_head_wseq),
      .head_erase    (sched_head_erase),
      .head_arriving (sched_arriving),
      .replenish     (sched_replenish),
      .pick_valid    (sel_valid_s2),
      .pick_stream   (sel_stream_s2),
      .pick_class    (sel_class_s2),
      .eng_free      (eng_free),
      .eng_takeable  (eng_takeable),
      .eng_settled   (eng_settled),
      .disp_ready    (disp_ready),
      .fire          (offer_fire),
      .dispatch      (offer_dispatch),
      .reserve       (offer_reserve),
      .stream_next   (offer_next_stream),
      .engine_next   (offer_engine_next),
      .taken         (offer_taken),
      .offer_valid   (offer_valid),
      .offer_stream  (offer_stream),
      .offer_engine  (offer_engine),
      .offer_wseq    (offer_wseq),
      .offer_erase   (offer_erase),
      .offer_resume  (offer_resume)
  );

  // engine-less commit offer
  hb_sched_lane #(
      .STREAMS (HB_NUM_STREAMS),
      .STREAM_W(HB_STREAM_W),
      .WSEQ_W  (HB_WSEQ_W),
      .ROUNDS  (HB_ROUNDS)
  ) u_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .trunc_need    (sched_trunc_need),
      .lane_hold     (sched_hold),
      .head_before   (sched_head_before),
      .head_wseq     (sched_head_wseq),
      .head_erase    (sched_head_erase),
      .head_preempted(sched_preempted),
      .trunc_ready   (trunc_ready),
      .pick          (trunc_pick),
      .fire          (trunc_fire),
      .offer_valid   (trunc_offer_valid),
      .offer_stream  (trunc_offer_stream),
      .offer_wseq    (trunc_offer_wseq),
      .offer_erase   (trunc_offer_erase),
      .offer_saved   (trunc_offer_saved)
  );

  // leg length of each engine's window, loaded as its start or resume pulse
  // is registered in the context manager
  wire [HB_NUM_ENGINES*HB_LEGLEN_W-1:0] eng_leglen;

  // engines
  genvar e;
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_engine
      reg [HB_LEGLEN_W-1:0] leglen_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leglen_q <= {HB_LEGLEN_W{1'b0}};
        end else if (ctx_leglen_load[e]) begin
          leglen_q <= ctx_leglen_next[e*HB_LEGLEN_W+:HB_LEGLEN_W];
        end
      end

      assign eng_leglen[e*HB_LEGLEN_W+:HB_LEGLEN_W] = leglen_q;

      hb_sched_engine #(
          .STREAMS(HB_NUM_STREAMS),
          .TIME_W (HB_TIME_W),
          .RANK_W (HB_SCHED_RANK_W)
      ) u_engine (
          .clk              (clk),
          .rst_n            (rst_n),
          .now              (sched_now),
          .estate           (eng_state[e*HB_ESTATE_W+:HB_ESTATE_W]),
          .iter_tick        (eng_iter_tick[e]),
          .leg_tick         (eng_leg_tick[e]),
          .leglen           (leglen_q),
          .load_abort       (ctx_load_abort[e]),
          .reserve          (offer_reserve[e]),
          .reserve_stream   (offer_next_stream),
          .stream_retire    (sched_retire),
          .stream_run_due   (sched_run_due),
          .stream_abort_load(sched_abort_load),
          .stream_deadline  (sched_head_deadline),
          .stream_rank      (sched_rank),
          .stream_second    (sched_second_valid),
          .stop_issue       (stop_pick_q[e]),
          .reserved         (eng_reserved[e]),
          .held             (eng_held[e]),
          .owner            (eng_owner[e*HB_STREAM_W+:HB_STREAM_W]),
          .incoming         (eng_incoming[e]),
          .incoming_owner   (eng_incoming_owner[e*HB_STREAM_W+:HB_STREAM_W]),
          .free             (eng_free[e]),
          .takeable         (eng_takeable[e]),
          .settled          (eng_settled[e]),
          .running          (eng_running[e]),
          .abort_now        (eng_abort_now[e]),
          .trunc_now        (eng_trunc_now[e]),
          .stop_now         (eng_stop_now[e]),
          .stop_pending     (eng_stop_pending[e]),
          .truncating       (eng_truncating[e]),
          .stop_closed      (eng_stop_closed[e]),
          .stop_drop        (eng_stop_drop[e]),
          .load_abort_req   (eng_load_abort[e]),
          .leg_left         (eng_leg_left[e*HB_LEGLEN_W+:HB_LEGLEN_W])
      );
    end
  endgenerate

  // preemption
  hb_sched_stop u_stop (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (sched_cand),
      .cand_class      (sched_class),
      .pick_valid      (sel_valid_s2),
      .pick_class      (sel_class_s2),
      .stream_running  (sched_running),
      .stream_retire   (sched_retire),
      .stream_deficit  (sched_deficit),
      .stream_balance  (sched_balance),
      .stream_weight   (sched_weight),
      .stream_covered  (sched_covered),
      .stream_miss     (sched_miss),
      .stream_backlog  (sched_backlogged),
      .stream_left     (sched_left),
      .stream_slack    (sched_head_slack),
      .eng_leglen      (eng_leglen),
      .eng_owner       (eng_owner),
      .eng_free        (eng_free),
      .eng_takeable    (eng_takeable),
      .eng_running     (eng_running),
      .eng_truncating  (eng_truncating),
      .eng_stop_pending(eng_stop_pending),
      .eng_stop_closed (eng_stop_closed),
      .eng_leg_left    (eng_leg_left),
      .stop_extra      (stop_extra),
      .stop_issue      (stop_pick_q)
  );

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
  assign load_abort_req = eng_load_abort;
  assign stream_active = sched_in_flight;
  assign stream_late = sched_late;
  assign sched_ref_clr = sched_ref_clr_q;
  assign cnt_iter_inc = cnt_iter_q;
  assign cnt_preempt_inc = cnt_preempt_q;

endmodule
