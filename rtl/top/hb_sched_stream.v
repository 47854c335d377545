// One stream of the scheduler: its queue of ready windows, the state of the
// head window, the deficit and balance, the urgency of a waiting head, the
// protection of a running one and the truncation points of the deadline guard.
// The head goes from wait through load and run to commit, or through save to
// preempted and back to load on a resume. The slack to the head deadline is
// registered for the current cycle, so the late flag, the urgency, the
// protection and the guard compares need no wide subtract.
module hb_sched_stream #(
    parameter integer RANK_W = 5
) (
    input wire clk,
    input wire rst_n,

    // time and stream configuration
    input wire [31:0] now,
    input wire        cfg_enabled,
    input wire        cfg_enable_pulse,
    input wire        cfg_disable_pulse,
    input wire [ 3:0] cfg_weight,
    input wire [ 7:0] cfg_cap,
    input wire        halt,

    // ready window from ingest
    input wire        win_hit,
    input wire [31:0] win_deadline,
    input wire [15:0] win_wseq,
    input wire [ 7:0] win_erase,

    // events for this stream
    input wire              dispatch,
    input wire [       1:0] dispatch_engine,
    input wire              dispatch_taken,
    input wire              trunc_offer,
    input wire              trunc_request,
    input wire [       7:0] eng_state,
    input wire [       3:0] ctx_load_abort,
    input wire              iter_tick,
    input wire              save_done,
    input wire              ctx_drop,
    input wire              cmt_done,
    input wire              replenish,
    input wire [      14:0] stop_extra,
    input wire [RANK_W-1:0] rank,

    // head window
    output wire        head_waiting,
    output wire        head_preempted,
    output wire        head_running,
    output wire        in_flight,
    output wire [31:0] head_deadline,
    output wire [15:0] head_wseq,
    output wire [ 7:0] head_erase,
    output wire        head_late,
    output wire [25:0] head_slack,
    output wire        head_urgent,
    output wire        head_arriving,
    output wire        second_valid,
    output wire        head_bound,

    // queue
    output wire retire,
    output wire stalled,
    output wire queue_full,
    output wire ref_clr,
    output wire preempted,

    // deficit, balance and protection
    output wire        backlogged,
    output wire        active,
    output wire        positive,
    output wire [11:0] deficit,
    output wire [11:0] deficit_next,
    output wire [11:0] balance,
    output wire [11:0] balance_next,
    output wire [ 3:0] weight_used,
    output wire        covered,
    output wire        would_miss,
    output wire [ 7:0] left,

    // deadline guard
    output wire run_due,
    output wire engineless_due,
    output wire start_closed,
    output wire abort_load,
    output wire lane_hold
);
  `include "hb_defs.vh"

  localparam integer CountW = 2;
  localparam [CountW-1:0] CountFull = 2'd3;
  localparam integer EntryW = HB_TIME_W + HB_ROUNDS + HB_WSEQ_W;
  localparam integer EntryWseqLsb = 0;
  localparam integer EntryEraseLsb = HB_WSEQ_W;
  localparam integer EntryDeadlineLsb = HB_WSEQ_W + HB_ROUNDS;

  // head window state
  localparam integer HeadW = 3;
  localparam [HeadW-1:0] HeadWait = 3'd0;
  localparam [HeadW-1:0] HeadLoad = 3'd1;
  localparam [HeadW-1:0] HeadRun = 3'd2;
  localparam [HeadW-1:0] HeadSave = 3'd3;
  localparam [HeadW-1:0] HeadPreempt = 3'd4;
  localparam [HeadW-1:0] HeadCommit = 3'd5;

  // slack and latest start
  localparam integer SlackW = HB_SCHED_SLACK_W;
  localparam integer CostW = HB_SCHED_COST_W;
  localparam [CostW-1:0] CostSaturated = {CostW{1'b1}};
  localparam integer SumW = HB_DEFICIT_W + 2;
  localparam signed [SumW-1:0] DeficitMax = 14'sd2047;
  localparam signed [SumW-1:0] DeficitMin = -14'sd2048;
  localparam signed [SumW-1:0] DeficitZero = 14'sd0;
  localparam signed [SumW-1:0] DeficitCharge = 14'sd1;
  localparam integer QuantumW = HB_WEIGHT_CFG_W + 4;
  localparam [QuantumW-1:0] QuantumValue = HB_SCHED_QUANTUM[QuantumW-1:0];
  localparam [CostW-1:0] IterCost = HB_ITER_COST[CostW-1:0];
  localparam [CostW-1:0] LegCost = HB_LEG_COST[CostW-1:0];
  localparam [CostW-1:0] FixedCost = HB_SCHED_FIXED_COST[CostW-1:0];
  // rounds n / 8 up
  localparam [CostW-1:0] PassRound = 15'd7;

  reg [HeadW-1:0] head_state;
  reg [CountW-1:0] count;
  reg retire_q;
  reg stalled_q;
  reg [HB_ENGINE_W-1:0] engine;
  reg [EntryW-1:0] entry0;
  reg [EntryW-1:0] entry1;
  reg [EntryW-1:0] entry2;

  wire [HB_ESTATE_W-1:0] estate = eng_state[engine*HB_ESTATE_W+:HB_ESTATE_W];
  wire in_wait = head_state == HeadWait;
  wire in_load = head_state == HeadLoad;
  wire in_run = head_state == HeadRun;
  wire in_save = head_state == HeadSave;
  wire in_preempt = head_state == HeadPreempt;
  wire in_commit = head_state == HeadCommit;
  wire has_head = count != {CountW{1'b0}};
  wire stop_stream = cfg_disable_pulse || halt;

  // retirement events
  // A load abort of a stream that is neither disabled nor halted answers our
  // own request, and the window goes back to waiting for its engine-less commit.
  wire load_abort = in_load && ctx_load_abort[engine];
  wire load_back = load_abort && !retire_q && !stop_stream;
  wire load_drop = load_abort && !load_back;
  wire aborted = in_run && (estate == HB_ESTATE_IDLE);
  wire committed = cmt_done && (in_run || in_commit);
  wire dropped = ctx_drop && (in_save || in_preempt || in_commit);
  wire saved_retired = save_done && in_save && retire_q;
  wire pop = load_drop || aborted || committed || dropped || saved_retired;

  // A save that ends in the cycle of a disable leaves a preempted head marked
  // for retirement, which is dropped in the next cycle.
  wire drop_preempted = (stop_stream || retire_q) && in_preempt;

  // queue fill
  wire full = (count == CountFull) && !pop;
  wire push = win_hit && cfg_enabled && !cfg_disable_pulse && !stalled_q && !full;
  wire [CountW-1:0] slot = count - {{(CountW - 1) {1'b0}}, pop};
  wire [EntryW-1:0] win_entry = {win_deadline, win_erase, win_wseq};

  // A window dispatched to an engine that is still saving another one loads
  // beside the save, so the engine state belongs to the other window until
  // the engine has been idle once.
  reg load_clear;
  wire [HB_ESTATE_W-1:0] dispatch_estate = eng_state[dispatch_engine*HB_ESTATE_W+:HB_ESTATE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_clear <= 1'b0;
    end else if (dispatch) begin
      load_clear <= dispatch_estate == HB_ESTATE_IDLE;
    end else if (in_load && (estate == HB_ESTATE_IDLE)) begin
      load_clear <= 1'b1;
    end
  end

  // head window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state <= HeadWait;
      engine     <= {HB_ENGINE_W{1'b0}};
    end else if (cfg_enable_pulse || pop || drop_preempted || load_back) begin
      head_state <= HeadWait;
    end else begin
      case (head_state)
        HeadWait, HeadPreempt: begin
          if (dispatch) begin
            head_state <= HeadLoad;
            engine     <= dispatch_engine;
          end else if (trunc_offer) begin
            head_state <= HeadCommit;
          end
        end
        HeadLoad: begin
          if (load_clear && (estate == HB_ESTATE_DONE)) begin
            head_state <= HeadCommit;
          end else if (load_clear && (estate == HB_ESTATE_STOPPED)) begin
            head_state <= HeadSave;
          end else if (load_clear && (estate == HB_ESTATE_RUNNING)) begin
            head_state <= HeadRun;
          end
        end
        HeadRun: begin
          if (estate == HB_ESTATE_DONE) begin
            head_state <= HeadCommit;
          end else if (estate == HB_ESTATE_STOPPED) begin
            head_state <= HeadSave;
          end
        end
        HeadSave: begin
          if (save_done) begin
            head_state <= HeadPreempt;
          end
        end
        default: ;
      endcase
    end
  end

  // Disable drops the waiting windows and a preempted one at once, and marks a
  // window still held by an engine, the context manager or the commit unit for
  // retirement. A halt does the same and also stalls the stream, because its
  // later windows would start from a carry that was never written.
  reg [CountW-1:0] count_next;

  always @(*) begin
    if (cfg_enable_pulse || load_drop) begin
      count_next = {CountW{1'b0}};
    end else if (stop_stream) begin
      if ((in_load || in_run || in_save || in_commit) && !pop) begin
        count_next = {{(CountW - 1) {1'b0}}, 1'b1};
      end else begin
        count_next = {CountW{1'b0}};
      end
    end else if (drop_preempted) begin
      count_next = {CountW{1'b0}};
    end else begin
      count_next = slot + {{(CountW - 1) {1'b0}}, push};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= {CountW{1'b0}};
      retire_q  <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      count <= count_next;
      if (cfg_enable_pulse) begin
        retire_q  <= 1'b0;
        stalled_q <= 1'b0;
      end else if (load_drop) begin
        retire_q  <= 1'b0;
        stalled_q <= 1'b1;
      end else if (stop_stream) begin
        retire_q <= (in_load || in_run || in_save || in_commit) && !pop;
        if (halt) begin
          stalled_q <= 1'b1;
        end
      end else if (pop || drop_preempted) begin
        retire_q <= 1'b0;
      end
    end
  end

  // linger after the last window
  wire emptied = (count != {CountW{1'b0}}) && (count_next == {CountW{1'b0}});
  wire [HB_TIME_W-1:0] linger_reach;
  wire lingering;

  hb_sched_linger u_linger (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable_pulse(cfg_enable_pulse),
      .emptied         (emptied),
      .committed       (committed),
      .truncated       (trunc_offer || trunc_request),
      .head_clear      (pop || drop_preempted),
      .empty_kept      ((count == {CountW{1'b0}}) && !push),
      .slack_ok        (!linger_reach[HB_TIME_W-1]),
      .lingering       (lingering)
  );

  // queue entries
  reg [EntryW-1:0] entry0_next;

  always @(*) begin
    if (push && (slot == 2'd0)) begin
      entry0_next = win_entry;
    end else if (pop && (count > 2'd1)) begin
      entry0_next = entry1;
    end else begin
      entry0_next = entry0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry0 <= {EntryW{1'b0}};
      entry1 <= {EntryW{1'b0}};
      entry2 <= {EntryW{1'b0}};
    end else begin
      entry0 <= entry0_next;
      if (pop) begin
        entry1 <= entry2;
      end
      if (push && (slot == 2'd1)) begin
        entry1 <= win_entry;
      end
      if (push && (slot == 2'd2)) begin
        entry2 <= win_entry;
      end
    end
  end

  // Slack for the next cycle. A deadline lies at most 4 x (2^24 - 1) cycles
  // ahead, so a slack that is not negative fits in 26 bits. We take it from
  // the registered head to keep the pop decode out of the subtract, so the
  // head is held back for one cycle after it changes. The next cycle's time
  // is one more than now, so we add the inverted time rather than subtract an
  // incremented one, which keeps the increment out of the path.
  wire [HB_TIME_W-1:0] slack_full = entry0[EntryDeadlineLsb+:HB_TIME_W] + ~now;
  assign linger_reach = slack_full + HB_SCHED_TRUNC_LINGER[HB_TIME_W-1:0];
  // A push reaches the head when the queue is empty after the pop, so the
  // announcement hit is ANDed in last and the full check is left out.
  wire push_open = cfg_enabled && !cfg_disable_pulse && !stalled_q;
  wire push_to_head = push_open && (pop ? (count == 2'd1) : (count == 2'd0));
  wire head_change = (win_hit && push_to_head) || pop;
  wire head_arrive = (win_hit && push_to_head) || (pop && (count > 2'd1));
  wire slack_negative = slack_full[HB_TIME_W-1];
  wire [CostW-1:0] slack_short = (slack_full[HB_TIME_W-1:CostW] != {(HB_TIME_W - CostW) {1'b0}}) ?
      CostSaturated : slack_full[CostW-1:0];

  reg late_q;
  reg fresh_q;
  reg arrive_q;
  reg [SlackW-1:0] slack_q;
  reg urgent_q;
  reg [CostW-1:0] cost_q;

  // dispatched window figures
  reg [HB_ITER_W-1:0] done_q;
  reg [HB_ITER_W-1:0] cap_q;
  reg [HB_WEIGHT_CFG_W-1:0] weight_q;
  reg weight_sampled;
  reg fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q         <= {HB_ITER_W{1'b0}};
      cap_q          <= {HB_ITER_W{1'b0}};
      weight_q       <= {HB_WEIGHT_CFG_W{1'b0}};
      weight_sampled <= 1'b0;
      fresh          <= 1'b0;
    end else begin
      if (dispatch && in_wait) begin
        done_q <= {HB_ITER_W{1'b0}};
      end else if (iter_tick) begin
        done_q <= done_q + 1'b1;
      end
      if (dispatch) begin
        fresh <= in_wait;
      end
      if (dispatch_taken && fresh) begin
        cap_q <= cfg_cap;
      end
      if (cfg_enable_pulse) begin
        weight_sampled <= 1'b0;
      end else if (dispatch_taken || committed) begin
        weight_q       <= cfg_weight;
        weight_sampled <= 1'b1;
      end
    end
  end

  // Deficit and balance. A top-up credits every open stream, the iterations of
  // the cycle are charged, and a stream that is not backlogged keeps no credit
  // in its deficit. The sum is limited once, after both.
  reg signed [HB_DEFICIT_W-1:0] deficit_q;
  reg signed [HB_DEFICIT_W-1:0] balance_q;
  reg signed [SumW-1:0] deficit_sum;
  reg signed [SumW-1:0] balance_sum;
  reg signed [HB_DEFICIT_W-1:0] deficit_new;
  reg signed [HB_DEFICIT_W-1:0] balance_new;

  wire [HB_WEIGHT_CFG_W-1:0] weight = weight_sampled ? weight_q : cfg_weight;
  wire [QuantumW-1:0] quantum = weight * QuantumValue;
  wire open_stream = cfg_enabled && !stalled_q;
  wire backlogged_now = cfg_enabled && !stalled_q && !retire_q &&
      ((count != {CountW{1'b0}}) || lingering);

  // A stream back from an idle spell with no debt gets its quantum in the
  // cycle it becomes backlogged, so it can ask for a stop without waiting for
  // the next top-up. It is one quantum, also when a top-up falls in that cycle.
  reg backlogged_q;
  wire deficit_zero = deficit_q == {HB_DEFICIT_W{1'b0}};
  wire quantum_at_once = backlogged_now && !backlogged_q && deficit_zero;
  wire topped = (replenish || quantum_at_once) && open_stream;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlogged_q <= 1'b0;
    end else begin
      backlogged_q <= backlogged_now;
    end
  end

  always @(*) begin
    deficit_sum = {{(SumW - HB_DEFICIT_W) {deficit_q[HB_DEFICIT_W-1]}}, deficit_q};
    balance_sum = {{(SumW - HB_DEFICIT_W) {balance_q[HB_DEFICIT_W-1]}}, balance_q};
    if (topped) begin
      deficit_sum = deficit_sum + $signed({{(SumW - QuantumW) {1'b0}}, quantum});
      balance_sum = balance_sum + $signed({{(SumW - QuantumW) {1'b0}}, quantum});
    end
    if (iter_tick) begin
      deficit_sum = deficit_sum - DeficitCharge;
      balance_sum = balance_sum - DeficitCharge;
    end
    if (!backlogged_now && (deficit_sum > DeficitZero)) begin
      deficit_new = {HB_DEFICIT_W{1'b0}};
    end else if (deficit_sum > DeficitMax) begin
      deficit_new = DeficitMax[HB_DEFICIT_W-1:0];
    end else if (deficit_sum < DeficitMin) begin
      deficit_new = DeficitMin[HB_DEFICIT_W-1:0];
    end else begin
      deficit_new = deficit_sum[HB_DEFICIT_W-1:0];
    end
    if (balance_sum > DeficitMax) begin
      balance_new = DeficitMax[HB_DEFICIT_W-1:0];
    end else if (balance_sum < DeficitMin) begin
      balance_new = DeficitMin[HB_DEFICIT_W-1:0];
    end else begin
      balance_new = balance_sum[HB_DEFICIT_W-1:0];
    end
  end

  wire [HB_DEFICIT_W-1:0] deficit_next_value = cfg_enable_pulse ? {HB_DEFICIT_W{1'b0}} :
      deficit_new;
  wire [HB_DEFICIT_W-1:0] balance_next_value = cfg_enable_pulse ? {HB_DEFICIT_W{1'b0}} :
      balance_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= {HB_DEFICIT_W{1'b0}};
      balance_q <= {HB_DEFICIT_W{1'b0}};
    end else begin
      deficit_q <= deficit_next_value;
      balance_q <= balance_next_value;
    end
  end

  wire deficit_positive = !deficit_q[HB_DEFICIT_W-1] && (deficit_q != {HB_DEFICIT_W{1'b0}});

  // Latest start, as slack <= 70 N + 43 ceil(N / 8) + fixed cost with
  // N = min(cap - done, D). N, the cost and the urgency are registered in
  // turn, so a change of N shows in the urgency three cycles later, and the compare uses
  // the slack of the cycle it is registered for.
  // cost of n iterations
  function automatic [CostW-1:0] work_cost;
    input [HB_ITER_W-1:0] iterations;
    reg [CostW-1:0] passes;
    begin
      passes = ({{(CostW - HB_ITER_W) {1'b0}}, iterations} + PassRound) >> 3;
      work_cost = {{(CostW - HB_ITER_W) {1'b0}}, iterations} * IterCost + passes * LegCost;
    end
  endfunction

  reg [HB_ITER_W-1:0] need_q;
  reg need_valid_q;
  reg cost_valid_q;

  wire eligible_head = deficit_positive && backlogged_now && ((in_wait && has_head) || in_preempt);
  wire [HB_ITER_W-1:0] remaining = in_preempt ? (cap_q - done_q) : cfg_cap;
  wire deficit_above = (deficit_q[HB_DEFICIT_W-1:HB_ITER_W] != {(HB_DEFICIT_W - HB_ITER_W) {1'b0}}) ||
      (deficit_q[HB_ITER_W-1:0] >= remaining);
  wire [HB_ITER_W-1:0] need = deficit_above ? remaining : deficit_q[HB_ITER_W-1:0];
  wire [CostW-1:0] cost = work_cost(need_q) + FixedCost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      fresh_q <= 1'b0;
      arrive_q <= 1'b0;
      slack_q <= {SlackW{1'b0}};
      urgent_q <= 1'b0;
      need_q <= {HB_ITER_W{1'b0}};
      cost_q <= {CostW{1'b0}};
      need_valid_q <= 1'b0;
      cost_valid_q <= 1'b0;
    end else begin
      late_q <= slack_negative;
      fresh_q <= !head_change;
      arrive_q <= head_arrive;
      slack_q <= slack_full[SlackW-1:0];
      urgent_q <= cost_valid_q && !slack_negative && (slack_short <= cost_q);
      need_q <= need;
      cost_q <= cost;
      need_valid_q <= eligible_head;
      cost_valid_q <= need_valid_q && eligible_head;
    end
  end

  // Running head at a stop: covered when its balance covers the iterations
  // left under its cap, and a miss when a stop now (left work plus the stop
  // cost) would pass its deadline. Like the latest start it takes two stages,
  // and the compare uses the slack of the cycle it is registered for.
  reg [HB_ITER_W-1:0] left_q;
  reg cover_q;
  reg cover_late_q;
  reg [CostW-1:0] stop_cost_q;
  reg covered_q;
  reg miss_q;

  wire [HB_ITER_W-1:0] left_now = (cap_q > done_q) ? (cap_q - done_q) : {HB_ITER_W{1'b0}};
  wire cover_now = !balance_q[HB_DEFICIT_W-1] && (balance_q >= $signed(
      {{(HB_DEFICIT_W - HB_ITER_W) {1'b0}}, left_now}
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q       <= {HB_ITER_W{1'b0}};
      cover_q      <= 1'b0;
      cover_late_q <= 1'b0;
      stop_cost_q  <= {CostW{1'b0}};
      covered_q    <= 1'b0;
      miss_q       <= 1'b0;
    end else begin
      left_q       <= left_now;
      cover_q      <= cover_now;
      cover_late_q <= cover_q;
      stop_cost_q  <= work_cost(left_q) + stop_extra;
      covered_q    <= cover_late_q;
      miss_q       <= slack_negative || (slack_short < stop_cost_q);
    end
  end

  // Any head short of its commit may still need the lane, a running one
  // through a stop.
  wire stream_open = cfg_enabled && !stalled_q && !retire_q;
  wire new_load = in_load && fresh;
  wire second_now = count > 2'd1;

  assign head_bound   = stream_open && has_head && !in_commit;
  assign second_valid = stream_open && second_now;

  // deadline guard
  hb_sched_guard #(
      .COST_W(CostW),
      .RANK_W(RANK_W)
  ) u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .slack_short   (slack_short),
      .slack_negative(slack_negative),
      .head_change   (head_change),
      .second_now    (second_now),
      .rank          (rank),
      .in_wait       (in_wait),
      .in_load       (in_load),
      .in_run        (in_run),
      .in_preempt    (in_preempt),
      .in_save       (in_save),
      .new_load      (new_load),
      .retire        (retire_q),
      .promote       (pop && second_now),
      .dispatch      (dispatch),
      .dispatch_taken(dispatch_taken),
      .trunc_offer   (trunc_offer),
      .run_due       (run_due),
      .engineless_due(engineless_due),
      .start_closed  (start_closed),
      .abort_load    (abort_load),
      .lane_hold     (lane_hold)
  );

  assign head_waiting = in_wait && has_head && fresh_q;
  assign head_preempted = in_preempt;
  assign head_running = in_run;
  assign in_flight = !in_wait;
  assign head_deadline = entry0[EntryDeadlineLsb+:HB_TIME_W];
  assign head_wseq = entry0[EntryWseqLsb+:HB_WSEQ_W];
  assign head_erase = entry0[EntryEraseLsb+:HB_ROUNDS];
  assign head_late = has_head && fresh_q && late_q;
  assign head_slack = slack_q;
  assign head_urgent = urgent_q && fresh_q && eligible_head;
  assign head_arriving = head_arrive || arrive_q || (save_done && in_save);
  assign retire = retire_q;
  assign stalled = stalled_q;
  assign queue_full = full;
  assign ref_clr = pop || drop_preempted;
  assign preempted = save_done && in_save;
  assign backlogged = backlogged_now;
  assign active = backlogged_now &&
      (((head_waiting || in_preempt) && !start_closed) || in_load || in_run || in_save);
  assign positive = deficit_positive;
  assign deficit = deficit_q;
  assign deficit_next = deficit_next_value;
  assign balance = balance_q;
  assign balance_next = balance_next_value;
  assign weight_used = weight;
  assign covered = covered_q && in_run;
  assign would_miss = miss_q && in_run;
  assign left = left_q;

endmodule
