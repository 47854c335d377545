// Bound checker of hb_sched
module hb_sched_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] cfg_enabled,
    input logic [ 15:0] cfg_enable_pulse,
    input logic [ 15:0] cfg_disable_pulse,
    input logic         win_valid,
    input logic [  3:0] win_stream,
    input logic [  2:0] win_lag,
    input logic [383:0] cfg_period,
    input logic [ 31:0] push_deadline,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  3:0] disp_stream,
    input logic [  1:0] disp_engine,
    input logic [ 15:0] disp_wseq,
    input logic [  7:0] disp_erase,
    input logic         disp_resume,
    input logic         trunc_valid,
    input logic         trunc_ready,
    input logic [  3:0] trunc_stream,
    input logic [ 15:0] trunc_wseq,
    input logic [  7:0] trunc_erase,
    input logic         trunc_saved,
    input logic [  7:0] eng_state,
    input logic [  3:0] eng_stop_req,
    input logic [  3:0] eng_trunc_req,
    input logic [  3:0] eng_abort_req,
    input logic [  3:0] ctx_load_abort,
    input logic         save_done_valid,
    input logic [  3:0] save_done_stream,
    input logic         ctx_drop_valid,
    input logic [  3:0] ctx_drop_stream,
    input logic [ 15:0] sched_halt_set,
    input logic         cmt_done_valid,
    input logic [  3:0] cmt_done_stream,
    input logic [ 15:0] cnt_preempt_inc,
    input logic [  3:0] eng_reserved,
    input logic [ 15:0] eng_owner,
    input logic [  3:0] eng_incoming,
    input logic [ 15:0] eng_incoming_owner,
    input logic [  3:0] eng_free,
    input logic [  3:0] eng_takeable,
    input logic [  1:0] offer_engine_next,
    input logic [  3:0] eng_stop_pending,
    input logic [ 15:0] sched_in_flight,
    input logic [ 15:0] sched_stalled,
    input logic [ 15:0] sched_queue_full,
    input logic [ 15:0] sched_cand,
    input logic [ 15:0] sched_arriving,
    input logic         sched_replenish,
    input logic [ 31:0] sched_class,
    input logic [ 15:0] sched_late,
    input logic [ 15:0] sched_waiting,
    input logic [ 15:0] sched_preempted,
    input logic [ 15:0] sched_backlogged,
    input logic [191:0] sched_deficit,
    input logic [191:0] sched_balance,
    input logic [ 15:0] sched_covered,
    input logic [ 63:0] sched_weight,
    input logic [127:0] sched_left,
    input logic [415:0] sched_head_slack,
    input logic [  3:0] stop_pick_q,
    input logic [  1:0] sel_class_s2,
    input logic [511:0] sched_head_deadline,
    input logic [255:0] sched_head_wseq,
    input logic         offer_fire,
    input logic         offer_valid,
    input logic [  3:0] offer_next_stream,
    input logic         trunc_fire,
    input logic [  3:0] trunc_pick,
    input logic [ 31:0] sched_now,
    input logic [ 15:0] sched_retire,
    input logic [ 15:0] sched_head_bound,
    input logic [ 15:0] sched_second_valid,
    input logic [ 79:0] sched_rank,
    input logic [ 15:0] sched_start_closed,
    input logic [ 15:0] sched_engineless_due,
    input logic [  3:0] load_abort_req,
    input logic [  3:0] eng_iter_tick,
    input logic [  3:0] eng_leg_tick,
    input logic [ 27:0] eng_leglen
);

  localparam int Engines = 4;
  localparam int Streams = 16;
  localparam int DeficitW = 12;
  localparam logic [1:0] EngineIdle = 2'd0;
  localparam logic [1:0] EngineRunning = 2'd1;
  localparam logic [1:0] EngineStopped = 2'd3;
  localparam logic [1:0] ClassOther = 2'd0;
  localparam logic [1:0] ClassUrgent = 2'd2;
  localparam int RankW = 5;
  `include "hb_defs.vh"

  // Cycles a dispatchable window may wait beside a free engine. The selection
  // takes three, and every stream that becomes a candidate or moves to a higher
  // class in that time adds two, which the limit allows for three of.
  localparam int IdleLimit = 12;

  logic shared_stream;
  logic dispatch_stream_busy;
  logic engine_unreserved_busy;

  // one engine per stream
  always_comb begin
    shared_stream = 1'b0;
    dispatch_stream_busy = 1'b0;
    engine_unreserved_busy = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      for (int f = e + 1; f < Engines; f++) begin
        if (eng_reserved[e] && eng_reserved[f] && (eng_owner[e*4+:4] == eng_owner[f*4+:4])) begin
          shared_stream = 1'b1;
        end
      end
      if (eng_reserved[e] && (e != int'(disp_engine)) && (eng_owner[e*4+:4] == disp_stream)) begin
        dispatch_stream_busy = 1'b1;
      end
      if (eng_incoming[e] && (e != int'(disp_engine)) &&
          (eng_incoming_owner[e*4+:4] == disp_stream)) begin
        dispatch_stream_busy = 1'b1;
      end
      if ((eng_state[e*2+:2] != EngineIdle) && !eng_reserved[e]) begin
        engine_unreserved_busy = 1'b1;
      end
    end
  end

  a_one_window_per_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_stream)
  else $error("%m: two engines hold windows of one stream");

  a_dispatch_stream_free :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !dispatch_stream_busy)
  else $error("%m: dispatch of a stream that is still in an engine");

  a_busy_engine_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_unreserved_busy)
  else $error("%m: an engine runs without a reservation");

  // Dispatch handshake. A window may go to an engine that is being saved and
  // load beside the save.
  a_dispatch_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> eng_state[disp_engine*2+:2] inside {EngineIdle, EngineStopped})
  else $error("%m: dispatch to an engine that is neither idle nor being saved");

  logic [3:0] incoming_state_ok;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      incoming_state_ok[e] = !eng_incoming[e] ||
          (eng_state[e*2+:2] inside {EngineIdle, EngineStopped});
    end
  end

  a_incoming_beside_save :
  assert property (@(posedge clk) disable iff (!rst_n) &incoming_state_ok)
  else $error("%m: a window loads beside an engine that is not being saved");

  a_dispatch_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=> disp_valid)
  else $error("%m: dispatch withdrawn before it was taken");

  // verilog_format: off
  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=>
      $stable({disp_stream, disp_engine, disp_wseq, disp_erase, disp_resume}))
  else $error("%m: dispatch payload changed while waiting");
  // verilog_format: on

  a_dispatch_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> (eng_reserved[disp_engine] && eng_owner[disp_engine*4+:4] == disp_stream) ||
      (eng_incoming[disp_engine] && eng_incoming_owner[disp_engine*4+:4] == disp_stream))
  else $error("%m: dispatched engine is not reserved for the stream");

  a_dispatch_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire |-> !sched_start_closed[offer_next_stream] &&
      (sched_waiting[offer_next_stream] || sched_preempted[offer_next_stream]))
  else $error("%m: dispatch of a head that is not waiting, or past its dispatch cut-off");

  // never an engine and the lane for one head
  a_offer_lane_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire && trunc_fire |-> offer_next_stream != trunc_pick)
  else $error("%m: one head offered an engine and the commit lane in the same cycle");

  a_offer_lane_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && trunc_valid |-> disp_stream != trunc_stream)
  else $error("%m: dispatch and engine-less commit offered for one stream at once");

  logic offer_preempted;
  logic trunc_preempted;

  assign offer_preempted = sched_preempted[offer_next_stream];
  assign trunc_preempted = sched_preempted[trunc_pick];

  a_resume_preempted :
  assert property (@(posedge clk) disable iff (!rst_n) offer_fire |=> disp_resume == $past(
      offer_preempted
  ))
  else $error("%m: resume flag does not match the head state");

  // truncation handshake
  a_trunc_held :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_valid && !trunc_ready |=> trunc_valid)
  else $error("%m: truncation withdrawn before it was taken");

  // verilog_format: off
  a_trunc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_valid && !trunc_ready |=>
      $stable({trunc_stream, trunc_wseq, trunc_erase, trunc_saved}))
  else $error("%m: truncation payload changed while waiting");
  // verilog_format: on

  a_trunc_due_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_fire |-> sched_engineless_due[trunc_pick] &&
      (sched_waiting[trunc_pick] || sched_preempted[trunc_pick]))
  else $error("%m: truncation of a head that is not due, or not waiting or preempted");

  // A head's rank is its own three cycles after the head changes, and no
  // lane offer is made on an older one.
  logic [767:0] head_key_q;
  logic [15:0] head_new;
  logic [15:0] head_new_q1;
  logic [15:0] head_new_q2;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      head_new[s] = {sched_head_deadline[s*32+:32], sched_head_wseq[s*16+:16]} !=
          head_key_q[s*48+:48];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_key_q  <= '0;
      head_new_q1 <= '0;
      head_new_q2 <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        head_key_q[s*48+:48] <= {sched_head_deadline[s*32+:32], sched_head_wseq[s*16+:16]};
      end
      head_new_q1 <= head_new;
      head_new_q2 <= head_new_q1;
    end
  end

  a_trunc_rank_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_fire |-> !(head_new[trunc_pick] || head_new_q1[trunc_pick] || head_new_q2[trunc_pick]))
  else $error("%m: engine-less commit offered on the rank of an earlier head");

  a_trunc_saved :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_fire |=> trunc_saved == $past(
      trunc_preempted
  ))
  else $error("%m: saved flag does not match the head state");

  // A window's deadline is its ready time plus four periods, the period as it
  // read in the cycle before the announcement.
  logic [383:0] period_q;

  always_ff @(posedge clk) period_q <= cfg_period;

  a_push_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid |-> push_deadline == sched_now - 32'(win_lag) +
      {6'd0, period_q[24*win_stream+:24], 2'b00})
  else $error("%m: announced deadline is not the ready time plus four periods");

  // window queue and retirement
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid && cfg_enabled[win_stream] && !cfg_disable_pulse[win_stream] &&
      !sched_stalled[win_stream] |-> !sched_queue_full[win_stream])
  else $error("%m: ready window lost to a full queue");

  a_commit_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_done_valid |-> sched_in_flight[cmt_done_stream])
  else $error("%m: commit of a stream with no window in flight");

  a_save_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_done_valid |-> sched_in_flight[save_done_stream])
  else $error("%m: save done for a stream with no window in flight");

  a_drop_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_drop_valid |-> sched_in_flight[ctx_drop_stream])
  else $error("%m: context drop for a stream with no window in flight");

  a_load_abort_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_load_abort & ~eng_reserved) == 4'b0)
  else $error("%m: load abort for an engine that is not reserved");

  // engine requests
  logic [3:0] running;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      running[e] = eng_state[e*2+:2] == EngineRunning;
    end
  end

  a_abort_running :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_abort_req & ~running) == 4'b0)
  else $error("%m: abort request to an engine that is not running");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_abort_req & $past(
      eng_abort_req
  )) == 4'b0)
  else $error("%m: abort request longer than one cycle");

  a_trunc_running :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_trunc_req & ~running) == 4'b0)
  else $error("%m: truncate request to an engine that is not running");

  a_trunc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_trunc_req & $past(
      eng_trunc_req
  )) == 4'b0)
  else $error("%m: truncate request longer than one cycle");

  // Deadline guard. The slack is the deadline less the time of this cycle,
  // and every point is recomputed here from the guard constants, with the
  // rank and second-window flag that the scheduler's registered compares had.
  function automatic int slack_of(input logic [3:0] stream);
    logic [31:0] lead;
    lead = sched_head_deadline[stream*32+:32] - sched_now;
    return int'($signed(lead));
  endfunction

  function automatic int second_cost(input logic second);
    return second ? HB_SCHED_COMMIT_COST : 0;
  endfunction

  function automatic int rank_cost(input logic [79:0] rank, input logic [3:0] stream);
    return HB_SCHED_COMMIT_COST * int'(rank[stream*RankW+:RankW]);
  endfunction

  // A head with a second window is committed from its engine by that
  // window's lane point.
  function automatic int run_guard(input logic [79:0] rank, input logic [15:0] second,
                                   input logic [3:0] stream);
    if (!second[stream]) return HB_SCHED_GUARD_RUN;
    return HB_SCHED_GUARD_RUN + HB_SCHED_GUARD_EL + rank_cost(rank, stream);
  endfunction

  function automatic int load_guard(input logic [79:0] rank, input logic [15:0] second,
                                    input logic [3:0] stream);
    int guard;
    if (second[stream]) return run_guard(rank, second, stream);
    guard = HB_SCHED_GUARD_ABORT + HB_SCHED_GUARD_EL + rank_cost(rank, stream);
    if (guard < HB_SCHED_GUARD_RUN) guard = HB_SCHED_GUARD_RUN;
    return guard;
  endfunction

  logic [15:0] second_q;
  logic [15:0] second_q2;
  logic [79:0] rank_q;
  logic [79:0] rank_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q    <= '0;
      second_q2   <= '0;
      rank_q      <= '0;
      rank_q2     <= '0;
    end else begin
      second_q    <= sched_second_valid;
      second_q2   <= second_q;
      rank_q      <= sched_rank;
      rank_q2     <= rank_q;
    end
  end

  // The rank of a head counts the other streams whose head comes first in
  // deadline order and is short of its commit, and those of them that hold a
  // second ready window, from the state two cycles before.
  function automatic int rank_of(input int stream, input logic [511:0] deadline,
                                 input logic [15:0] bound, input logic [15:0] second);
    int count;
    logic [31:0] lead;
    count = 0;
    for (int t = 0; t < Streams; t++) begin
      lead = deadline[t*32+:32] - deadline[stream*32+:32];
      if ((t != stream) && (lead[31] || ((lead == 32'd0) && (t < stream)))) begin
        count += (bound[t] ? 1 : 0) + (second[t] ? 1 : 0);
      end
    end
    return count;
  endfunction

  logic [511:0] deadline_q1;
  logic [511:0] deadline_q2;
  logic [15:0] bound_q1;
  logic [15:0] bound_q2;
  logic [1:0] rank_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q1  <= '0;
      deadline_q2  <= '0;
      bound_q1     <= '0;
      bound_q2     <= '0;
      rank_history <= '0;
    end else begin
      deadline_q1  <= sched_head_deadline;
      deadline_q2  <= deadline_q1;
      bound_q1     <= sched_head_bound;
      bound_q2     <= bound_q1;
      rank_history <= {rank_history[0], 1'b1};
    end
  end

  logic [15:0] rank_wrong;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      rank_wrong[s] = rank_history[1] && (int'(sched_rank[s*RankW+:RankW]) !=
          rank_of(s, deadline_q2, bound_q2, second_q2));
    end
  end

  a_rank :
  assert property (@(posedge clk) disable iff (!rst_n) rank_wrong == 16'b0)
  else $error("%m: engine-less rank differs from the deadline order");

  // A preempted head's start closes at its resume limit, or at its lane point
  // when that comes first, from its first cycle as a preempted head on.
  logic [15:0] resume_limit_wrong;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      resume_limit_wrong[s] = sched_preempted[s] && bound_q1[s] && (sched_start_closed[s] !=
          ((slack_of(s) < run_guard(rank_q, second_q, s) + HB_SCHED_RESUME_CUT) ||
          (slack_of(s) <= HB_SCHED_GUARD_EL + rank_cost(rank_q, s) + second_cost(second_q[s]))));
    end
  end

  a_resume_limit :
  assert property (@(posedge clk) disable iff (!rst_n) resume_limit_wrong == 16'b0)
  else $error("%m: start limit of a preempted head differs from its resume limit");

  // Latest landing of a stop on each engine, kept from the engine's own
  // ticks: a new leg lands after its initial pass and all its iterations, and
  // an iteration tick leaves the iterations still to do in the leg.
  logic [31:0] land[Engines];
  logic [6:0] leg_count[Engines];
  logic [3:0] running_q;
  logic [3:0] leg_begins;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      leg_begins[e] = (running[e] && !running_q[e]) || eng_leg_tick[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      for (int e = 0; e < Engines; e++) begin
        land[e] <= '0;
        leg_count[e] <= '0;
      end
    end else begin
      running_q <= running;
      for (int e = 0; e < Engines; e++) begin
        int length;
        int rest;
        length = int'(eng_leglen[e*7+:7]);
        if (leg_begins[e]) begin
          leg_count[e] <= '0;
          land[e] <= sched_now + 32'(HB_LEG_COST + HB_ITER_COST * length);
        end else if (eng_iter_tick[e]) begin
          leg_count[e] <= leg_count[e] + 7'd1;
          rest = length - (int'(leg_count[e]) + 1);
          if (rest < 0) rest = 0;
          land[e] <= sched_now + 32'(HB_ITER_COST * rest);
        end
      end
    end
  end

  // The cut-off compare sees the landing of the cycle before and the owner's
  // rank of two cycles before, and no stop goes out in the cycle a leg begins
  // or the one after.
  logic [31:0] land_q1[Engines];
  logic [3:0] leg_begins_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Engines; e++) begin
        land_q1[e] <= '0;
      end
      leg_begins_q1 <= '0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        land_q1[e] <= land[e];
      end
      leg_begins_q1 <= leg_begins;
    end
  end

  logic [3:0] cutoff_passed;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      logic [3:0] owner;
      logic [31:0] margin;
      owner = eng_owner[e*4+:4];
      margin = deadline_q1[owner*32+:32] - land_q1[e];
      cutoff_passed[e] = int'($signed(margin)) < HB_SCHED_STOP_GUARD + HB_SCHED_GUARD_EL +
          HB_SCHED_COMMIT_COST * (int'(rank_q2[owner*RankW+:RankW]) + int'(second_q2[owner]));
    end
  end

  a_stop_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_stop_req & (cutoff_passed | leg_begins | leg_begins_q1)) == 4'b0)
  else $error("%m: stop request past its cut-off");

  // A stop still outstanding at its cut-off turns into a truncation in that
  // cycle.
  logic [3:0] stop_outstanding;
  logic stop_past_cutoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_outstanding <= 4'b0;
    else stop_outstanding <= (stop_outstanding | eng_stop_req) & ~eng_trunc_req & running;
  end

  always_comb begin
    stop_past_cutoff = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      if (stop_outstanding[e] && running[e] && cutoff_passed[e] && !eng_trunc_req[e] &&
          !sched_retire[eng_owner[e*4+:4]]) begin
        stop_past_cutoff = 1'b1;
      end
    end
  end

  a_stop_outstanding_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) !stop_past_cutoff)
  else $error("%m: a stop request still outstanding past its cut-off");

  // A truncation request goes out at or after its point: the running point,
  // or the cut-off of a stop still outstanding.
  logic trunc_early;

  always_comb begin
    logic [3:0] owner;
    trunc_early = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      owner = eng_owner[e*4+:4];
      if (eng_trunc_req[e] && !(stop_outstanding[e] && cutoff_passed[e]) &&
          (slack_of(owner) > run_guard(rank_q, second_q, owner))) begin
        trunc_early = 1'b1;
      end
    end
  end

  a_trunc_at_point :
  assert property (@(posedge clk) disable iff (!rst_n) !trunc_early)
  else $error("%m: truncate request before the window's truncation point");

  a_engineless_at_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_fire |-> slack_of(trunc_pick) <= HB_SCHED_GUARD_EL + rank_cost(rank_q, trunc_pick) +
      second_cost(second_q[trunc_pick]))
  else $error("%m: engine-less commit before its truncation point");

  // Engine-less commits go out in deadline order, lowest stream on ties.
  logic trunc_order_broken;

  always_comb begin
    logic [31:0] lead;
    trunc_order_broken = 1'b0;
    for (int s = 0; s < Streams; s++) begin
      lead = sched_head_deadline[s*32+:32] - sched_head_deadline[trunc_pick*32+:32];
      if (trunc_fire && (s != int'(trunc_pick)) && sched_engineless_due[s] &&
          (sched_waiting[s] || sched_preempted[s]) && !sched_stalled[s] &&
          !sched_retire[s] && cfg_enabled[s] && !cfg_disable_pulse[s] && !sched_halt_set[s] &&
          (lead[31] || ((lead == 32'd0) && (s < int'(trunc_pick))))) begin
        trunc_order_broken = 1'b1;
      end
    end
  end

  a_engineless_order :
  assert property (@(posedge clk) disable iff (!rst_n) !trunc_order_broken)
  else $error("%m: engine-less commit passed over an earlier deadline");

  // A head committed from the lane with a second window keeps the lane for
  // that window: no later deadline is offered from the head's offer until the
  // window has been the head for three cycles.
  logic [15:0] pair_on_lane;
  logic [15:0] promoted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_on_lane <= '0;
      promoted <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        if (head_new[s]) begin
          pair_on_lane[s] <= 1'b0;
          promoted[s] <= second_q[s];
        end else if (trunc_fire && (int'(trunc_pick) == s) && sched_second_valid[s]) begin
          pair_on_lane[s] <= 1'b1;
        end
      end
    end
  end

  logic pair_passed;

  always_comb begin
    logic [31:0] lead;
    pair_passed = 1'b0;
    for (int s = 0; s < Streams; s++) begin
      lead = sched_head_deadline[s*32+:32] - sched_head_deadline[trunc_pick*32+:32];
      if (trunc_fire && (s != int'(trunc_pick)) && cfg_enabled[s] && !sched_retire[s] &&
          !sched_stalled[s] && (pair_on_lane[s] || (promoted[s] &&
          (head_new_q1[s] || head_new_q2[s]))) &&
          (lead[31] || ((lead == 32'd0) && (s < int'(trunc_pick))))) begin
        pair_passed = 1'b1;
      end
    end
  end

  a_engineless_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_passed)
  else $error("%m: engine-less commit passed over a second window whose head is on the lane");

  // No dispatch or resume past the cut-off. A head offered in its first
  // preempted cycle is a resume, so the flag of the offer's own cycle decides.
  a_dispatch_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire |-> slack_of(offer_next_stream) >= (sched_preempted[offer_next_stream] ?
      run_guard(rank_q, second_q, offer_next_stream) + HB_SCHED_RESUME_CUT :
      load_guard(rank_q, second_q, offer_next_stream) + HB_SCHED_DISPATCH_CUT))
  else $error("%m: dispatch past the window's dispatch cut-off");

  // Load abort: only after the dispatch handshake of a new window and before
  // its start, for a window past its loading point, and held until the
  // answer or the start.
  logic [3:0] abort_early;
  logic [3:0] taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= 4'b0;
    else taken <= (taken | ((disp_valid && disp_ready) ? (4'b1 << disp_engine) : 4'b0)) &
        ~(running | ctx_load_abort);
  end

  // A request is held once raised, so only its rise is checked against the point.
  logic [3:0] abort_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_req_q <= 4'b0;
    else abort_req_q <= load_abort_req;
  end

  always_comb begin
    logic [3:0] owner;
    for (int e = 0; e < Engines; e++) begin
      owner = eng_incoming[e] ? eng_incoming_owner[e*4+:4] : eng_owner[e*4+:4];
      abort_early[e] = load_abort_req[e] && !abort_req_q[e] &&
          (slack_of(owner) > load_guard(rank_q, second_q, owner));
    end
  end

  a_load_abort_at_point :
  assert property (@(posedge clk) disable iff (!rst_n) abort_early == 4'b0)
  else $error("%m: load abort requested before the window's loading point");

  a_load_abort_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) (load_abort_req & running) == 4'b0)
  else $error("%m: load abort requested for a running engine");

  a_load_abort_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (load_abort_req & ~taken) == 4'b0)
  else $error("%m: load abort requested before the dispatch was taken");

  for (genvar e = 0; e < Engines; e++) begin : g_load_abort
    a_load_abort_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_abort_req[e] && !ctx_load_abort[e] |=>
        load_abort_req[e] || (eng_state[e*2+:2] == EngineRunning))
    else $error("%m: load abort withdrawn before the answer or the start");
  end

  a_stop_running :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_stop_req & ~running) == 4'b0)
  else $error("%m: stop request to an engine that is not running");

  a_stop_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_stop_req))
  else $error("%m: more than one new stop request in a cycle");

  // A stop request goes once to an engine, which keeps it until the window
  // stops or ends.
  logic [3:0] stop_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_sent <= 4'b0;
    else stop_sent <= (stop_sent | eng_stop_req) & running;
  end

  a_stop_once :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_stop_req & stop_sent) == 4'b0)
  else $error("%m: a second stop request to an engine that is still stopping");

  a_preempt_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_preempt_inc != 16'b0 |-> $past(
      save_done_valid
  ) && (cnt_preempt_inc == (16'b1 << $past(
      save_done_stream
  ))))
  else $error("%m: preemption counted without a save");

  // A stream that stays out of the backlog holds no credit.
  logic [15:0] idle_credit;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      idle_credit[s] = !sched_backlogged[s] && ($signed(sched_deficit[s*DeficitW+:DeficitW]) > 0);
    end
  end

  a_idle_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (idle_credit & $past(
      ~sched_backlogged
  )) == 16'b0)
  else $error("%m: a stream banks credit while not backlogged");

  // After a truncated window leaves, its stream stays backlogged up to
  // HB_SCHED_TRUNC_LINGER cycles past that window's deadline. A later window of
  // the stream that leaves starts the count afresh.
  logic [ 15:0] truncating_now;
  logic [ 15:0] trunc_seen;
  logic [ 15:0] linger_armed;
  logic [511:0] linger_end;
  logic [ 15:0] linger_within;
  logic [ 15:0] linger_open;

  always_comb begin
    truncating_now = '0;
    if (trunc_fire) truncating_now[trunc_pick] = 1'b1;
    for (int e = 0; e < Engines; e++) begin
      if (eng_trunc_req[e]) truncating_now[eng_owner[e*4+:4]] = 1'b1;
    end
    for (int s = 0; s < Streams; s++) begin
      linger_within[s] = $signed(linger_end[s*32+:32] - sched_now) >= 0;
      linger_open[s]   = cfg_enabled[s] && !sched_stalled[s] && !sched_retire[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_seen   <= '0;
      linger_armed <= '0;
      linger_end   <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        if (cfg_enable_pulse[s] || cfg_disable_pulse[s] || sched_halt_set[s]) begin
          trunc_seen[s]   <= 1'b0;
          linger_armed[s] <= 1'b0;
        end else if ((cmt_done_valid && (cmt_done_stream == s)) ||
                     (ctx_drop_valid && (ctx_drop_stream == s))) begin
          trunc_seen[s] <= 1'b0;
          linger_armed[s] <= cmt_done_valid && (cmt_done_stream == s) &&
              (trunc_seen[s] || truncating_now[s]);
          linger_end[s*32+:32] <= sched_head_deadline[s*32+:32] + HB_SCHED_TRUNC_LINGER;
        end else begin
          if (truncating_now[s]) trunc_seen[s] <= 1'b1;
          if (!linger_within[s]) linger_armed[s] <= 1'b0;
        end
      end
    end
  end

  a_linger_after_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (linger_armed & linger_within & linger_open & ~sched_backlogged) == 16'b0)
  else $error("%m: a stream left the backlog before the linger after its truncated window");

  // Highest class first, then the smaller debt in the third class, then the
  // earliest deadline and the lowest stream. The tournament sees debts two
  // cycles old and the offer does not wait for a top-up, so the third-class
  // order must hold against the debts of one of the last three cycles.
  logic [191:0] deficit_q1;
  logic [191:0] deficit_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q1 <= '0;
      deficit_q2 <= '0;
    end else begin
      deficit_q1 <= sched_deficit;
      deficit_q2 <= deficit_q1;
    end
  end

  function automatic logic passed_over_by(input logic [191:0] deficit);
    logic [31:0] lead;
    logic [1:0] class_pick;
    logic [1:0] class_other;
    int debt_pick;
    int debt_other;
    logic found;
    found = 1'b0;
    class_pick = sched_class[offer_next_stream*2+:2];
    debt_pick = (class_pick == 2'd0) ?
        -int'($signed(deficit[offer_next_stream*DeficitW+:DeficitW])) : 0;
    if (debt_pick < 0) debt_pick = 0;
    for (int s = 0; s < Streams; s++) begin
      lead = sched_head_deadline[offer_next_stream*32+:32] - sched_head_deadline[s*32+:32];
      class_other = sched_class[s*2+:2];
      debt_other = (class_other == 2'd0) ? -int'($signed(deficit[s*DeficitW+:DeficitW])) : 0;
      if (debt_other < 0) debt_other = 0;
      if (offer_fire && sched_cand[s] && (s != int'(offer_next_stream)) &&
          ((class_other > class_pick) || ((class_other == class_pick) && ((debt_other < debt_pick) ||
          ((debt_other == debt_pick) && ((!lead[31] && (lead != 32'd0)) ||
          ((lead == 32'd0) && (s < int'(offer_next_stream))))))))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic passed_over;

  assign passed_over = passed_over_by(sched_deficit) && passed_over_by(deficit_q1) &&
      passed_over_by(deficit_q2);

  a_dispatch_order :
  assert property (@(posedge clk) disable iff (!rst_n) !passed_over)
  else $error("%m: a waiting window that ranks higher was passed over");

  // A window on its way into the selection, or a class change from a top-up,
  // is not passed over for an engine that went free after it.
  logic [3:0] free_q;
  logic [3:0] free_q2;
  logic [3:0] free_two_cycles;
  logic [3:0] offerable;

  assign offerable = eng_free | eng_takeable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= 4'b0;
      free_q2 <= 4'b0;
    end else begin
      free_q  <= offerable;
      free_q2 <= free_q;
    end
  end

  assign free_two_cycles = offerable & free_q & free_q2;

  a_dispatch_sees_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire && ((sched_arriving != 16'b0) || sched_replenish) |->
      free_two_cycles[offer_engine_next])
  else $error("%m: a just-freed engine offered while a new head window enters the selection");

  // An engine that has just gone idle is free in that cycle, both for dispatch
  // and for the count of engines that stop requests are weighed against.
  logic [7:0] eng_state_q;
  logic [3:0] engine_went_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eng_state_q <= 8'b0;
    else eng_state_q <= eng_state;
  end

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      engine_went_idle[e] = (eng_state[e*2+:2] == EngineIdle) &&
          (eng_state_q[e*2+:2] != EngineIdle);
    end
  end

  // An engine released to a window loaded beside its save is not free.
  a_idle_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine_went_idle & ~eng_free & ~eng_incoming) == 4'b0)
  else $error("%m: an engine that went idle is not counted as free");

  // Work conservation: a dispatchable window never waits beside a free engine
  // and a ready context manager for longer than the selection pipeline takes.
  int idle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_cycles <= 0;
    else if ((sched_cand != 16'b0) && (eng_free != 4'b0) && !offer_valid && disp_ready)
      idle_cycles <= idle_cycles + 1;
    else idle_cycles <= 0;
  end

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles <= IdleLimit)
  else $error("%m: a free engine stayed idle beside a dispatchable window");

  // A window that its stream's balance covers is stopped only for an urgent window.
  logic [3:0] stop_covered;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      stop_covered[e] = sched_covered[eng_owner[e*4+:4]];
    end
  end

  a_covered_only_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stop_pick_q & $past(stop_covered)) != 4'b0 |-> $past(sel_class_s2 == ClassUrgent))
  else $error("%m: a covered window asked to stop for a window that is not urgent");

  // A window within its share of the engines until its deadline, work(cap -
  // done) W <= 4 w (deadline - now) with the time counted up to 32,767 cycles,
  // is stopped only for an urgent window or while a waiting window of the first
  // two classes belongs to a stream that has a leg of credit and a greater
  // weight than the window's own stream. The scheduler's stop rule takes the
  // weights and the backlog a cycle late, then registers the figures, the
  // products and the compare, and the owed flags and their greatest weight,
  // before the registered pick. So the share is taken four cycles before the
  // request with the weights of five, the credit three cycles before, and the
  // window's own weight two cycles before with its owner of one.
  localparam int ShareSlackMax = 32767;
  logic [3:0] share_now;
  logic [HB_WEIGHT_CFG_W-1:0] owed_weight_now;
  logic [HB_WEIGHT_CFG_W*Streams-1:0] weight_prev;
  logic [Streams-1:0] backlog_prev;
  logic [HB_WEIGHT_CFG_W*Engines-1:0] owner_weight_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_prev  <= '0;
      backlog_prev <= '0;
    end else begin
      weight_prev  <= sched_weight;
      backlog_prev <= sched_backlogged;
    end
  end

  always_comb begin
    longint unsigned weights;
    longint unsigned left;
    longint unsigned slack;
    longint unsigned cost;
    weights = 0;
    owed_weight_now = '0;
    for (int s = 0; s < Streams; s++) begin
      if (backlog_prev[s]) weights += weight_prev[s*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
      if (sched_cand[s] && (sched_class[s*2+:2] != ClassOther) &&
          ($signed(sched_deficit[s*DeficitW+:DeficitW]) >= HB_LEGLEN_MIN) &&
          (sched_weight[s*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] > owed_weight_now)) begin
        owed_weight_now = sched_weight[s*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
      end
    end
    for (int e = 0; e < Engines; e++) begin
      left = sched_left[eng_owner[e*4+:4]*HB_ITER_W+:HB_ITER_W];
      slack = sched_head_slack[eng_owner[e*4+:4]*HB_SCHED_SLACK_W+:HB_SCHED_SLACK_W];
      if (slack > ShareSlackMax) slack = ShareSlackMax;
      cost = HB_ITER_COST * left + HB_LEG_COST * ((left + 7) / 8);
      share_now[e] = cost * weights <=
          Engines * weight_prev[eng_owner[e*4+:4]*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] * slack;
      owner_weight_prev[e*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] =
          weight_prev[eng_owner[e*4+:4]*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
    end
  end

  // the credit's weight of 3 cycles before and the owner's weight of 1
  logic [HB_WEIGHT_CFG_W-1:0] owed_weight_d[3];
  logic [HB_WEIGHT_CFG_W*Engines-1:0] owner_weight_d;
  logic [3:0] owed_heavier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_weight_d  <= '{default: '0};
      owner_weight_d <= '0;
    end else begin
      owed_weight_d  <= '{owed_weight_now, owed_weight_d[0], owed_weight_d[1]};
      owner_weight_d <= owner_weight_prev;
    end
  end

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      owed_heavier[e] = owed_weight_d[2] > owner_weight_d[e*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W];
    end
  end

  a_share_only_urgent_or_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stop_pick_q & $past(share_now, 4) & ~owed_heavier) != 4'b0 |->
      $past(sel_class_s2 == ClassUrgent))
  else $error("%m: a window within its share asked to stop for one neither urgent nor of a heavier stream owed a leg");

  // no dispatch while halted
  logic [15:0] halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) halted <= 16'd0;
    else halted <= (halted | sched_halt_set) & ~cfg_enable_pulse;
  end

  a_halted_not_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire |-> !halted[offer_next_stream] && !sched_halt_set[offer_next_stream])
  else $error("%m: dispatch of a halted stream");

endmodule

bind hb_sched hb_sched_chk u_hb_sched_chk (.*);
