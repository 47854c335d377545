// Routed scheduler netlist against the RTL, both driven by one engine model
`timescale 1ns / 1ps
module hb_sched_gls_tb;
  `include "hb_defs.vh"

  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam integer X_CYCLES = 3;
  localparam integer RESET_CYCLES = 4;
  localparam integer SETTLE_NS = 1;
  localparam integer MAX_REPORTED = 10;
  localparam integer EVENT_DEPTH = 64;

  // engine model states, beside the state the engine shows
  localparam integer PHASE_FREE = 0;
  localparam integer PHASE_LOAD = 1;
  localparam integer PHASE_RUN = 2;
  localparam integer PHASE_COMMIT = 3;
  localparam integer PHASE_SAVE = 4;

  // event queues towards the scheduler
  localparam integer QUEUE_COMMIT = 0;
  localparam integer QUEUE_SAVE = 1;
  localparam integer QUEUE_DROP = 2;
  localparam integer QUEUES = 3;

  // why a load ends in an abort
  localparam integer ABORT_NONE = 0;
  localparam integer ABORT_TAG = 1;
  localparam integer ABORT_ASKED = 2;
  localparam integer ABORT_DISABLE = 3;

  // odds out of 1000
  localparam integer DISP_READY_ODDS = 800;
  localparam integer TRUNC_READY_ODDS = 600;
  localparam integer LONG_WINDOW_ODDS = 400;
  localparam integer ERASE_ODDS = 125;
  localparam integer GAP_ODDS = 150;
  localparam integer LOAD_ABORT_ODDS = 15;
  localparam integer LONG_LOAD_ODDS = 200;
  localparam integer LONG_SAVE_ODDS = 300;
  localparam integer SAVE_DISABLE_ODDS = 250;
  localparam integer DROP_ODDS = 700;
  localparam integer LONG_LEG_ODDS = 150;
  localparam integer DISABLE_ODDS_PER_CYCLE = 2;
  localparam integer HALT_ODDS_PER_CYCLE = 1;
  localparam integer CONFIG_ODDS_PER_CYCLE = 2;

  reg          clk;
  reg          rst_n;

  reg  [ 15:0] cfg_enabled;
  reg  [ 15:0] cfg_enable_pulse;
  reg  [ 15:0] cfg_disable_pulse;
  reg  [ 63:0] cfg_weight;
  reg  [127:0] cfg_cap;
  reg  [383:0] cfg_period;
  reg          win_valid;
  reg  [  3:0] win_stream;
  reg  [ 15:0] win_wseq;
  reg  [  7:0] win_erase;
  reg  [  2:0] win_lag;
  reg          disp_ready;
  reg          trunc_ready;
  reg  [  7:0] eng_state;
  reg  [  3:0] eng_iter_tick;
  reg  [  3:0] eng_leg_tick;
  reg  [  3:0] eng_done;
  reg  [  3:0] ctx_load_abort;
  reg  [ 27:0] ctx_eng_leglen;
  reg  [  3:0] ctx_leglen_load;
  reg  [ 27:0] ctx_leglen_next;
  reg          save_done_valid;
  reg  [  3:0] save_done_stream;
  reg          ctx_drop_valid;
  reg  [  3:0] ctx_drop_stream;
  reg  [ 15:0] sched_halt_set;
  reg          cmt_done_valid;
  reg  [  3:0] cmt_done_stream;

  // outputs of both models
  wire         rtl_disp_valid;
  wire [  3:0] rtl_disp_stream;
  wire [  1:0] rtl_disp_engine;
  wire [ 15:0] rtl_disp_wseq;
  wire [  7:0] rtl_disp_erase;
  wire         rtl_disp_resume;
  wire         rtl_trunc_valid;
  wire [  3:0] rtl_trunc_stream;
  wire [ 15:0] rtl_trunc_wseq;
  wire [  7:0] rtl_trunc_erase;
  wire         rtl_trunc_saved;
  wire [  3:0] rtl_eng_stop_req;
  wire [  3:0] rtl_eng_trunc_req;
  wire [  3:0] rtl_eng_abort_req;
  wire [  3:0] rtl_load_abort_req;
  wire [ 15:0] rtl_stream_late;
  wire [ 15:0] rtl_stream_active;
  wire [ 15:0] rtl_sched_ref_clr;
  wire [ 15:0] rtl_cnt_iter_inc;
  wire [ 15:0] rtl_cnt_preempt_inc;

  wire         gate_disp_valid;
  wire [  3:0] gate_disp_stream;
  wire [  1:0] gate_disp_engine;
  wire [ 15:0] gate_disp_wseq;
  wire [  7:0] gate_disp_erase;
  wire         gate_disp_resume;
  wire         gate_trunc_valid;
  wire [  3:0] gate_trunc_stream;
  wire [ 15:0] gate_trunc_wseq;
  wire [  7:0] gate_trunc_erase;
  wire         gate_trunc_saved;
  wire [  3:0] gate_eng_stop_req;
  wire [  3:0] gate_eng_trunc_req;
  wire [  3:0] gate_eng_abort_req;
  wire [  3:0] gate_load_abort_req;
  wire [ 15:0] gate_stream_late;
  wire [ 15:0] gate_stream_active;
  wire [ 15:0] gate_sched_ref_clr;
  wire [ 15:0] gate_cnt_iter_inc;
  wire [ 15:0] gate_cnt_preempt_inc;

  hb_sched u_rtl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enabled      (cfg_enabled),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_weight       (cfg_weight),
      .cfg_cap          (cfg_cap),
      .cfg_period       (cfg_period),
      .win_valid        (win_valid),
      .win_stream       (win_stream),
      .win_wseq         (win_wseq),
      .win_erase        (win_erase),
      .win_lag          (win_lag),
      .disp_valid       (rtl_disp_valid),
      .disp_ready       (disp_ready),
      .disp_stream      (rtl_disp_stream),
      .disp_engine      (rtl_disp_engine),
      .disp_wseq        (rtl_disp_wseq),
      .disp_erase       (rtl_disp_erase),
      .disp_resume      (rtl_disp_resume),
      .trunc_valid      (rtl_trunc_valid),
      .trunc_ready      (trunc_ready),
      .trunc_stream     (rtl_trunc_stream),
      .trunc_wseq       (rtl_trunc_wseq),
      .trunc_erase      (rtl_trunc_erase),
      .trunc_saved      (rtl_trunc_saved),
      .eng_state        (eng_state),
      .eng_iter_tick    (eng_iter_tick),
      .eng_leg_tick     (eng_leg_tick),
      .eng_done         (eng_done),
      .eng_stop_req     (rtl_eng_stop_req),
      .eng_trunc_req    (rtl_eng_trunc_req),
      .eng_abort_req    (rtl_eng_abort_req),
      .load_abort_req   (rtl_load_abort_req),
      .ctx_load_abort   (ctx_load_abort),
      .ctx_leglen_load  (ctx_leglen_load),
      .ctx_leglen_next  (ctx_leglen_next),
      .save_done_valid  (save_done_valid),
      .save_done_stream (save_done_stream),
      .ctx_drop_valid   (ctx_drop_valid),
      .ctx_drop_stream  (ctx_drop_stream),
      .sched_halt_set   (sched_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .stream_late      (rtl_stream_late),
      .stream_active    (rtl_stream_active),
      .sched_ref_clr    (rtl_sched_ref_clr),
      .cnt_iter_inc     (rtl_cnt_iter_inc),
      .cnt_preempt_inc  (rtl_cnt_preempt_inc)
  );

  hb_sched_routed u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enabled      (cfg_enabled),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_weight       (cfg_weight),
      .cfg_cap          (cfg_cap),
      .cfg_period       (cfg_period),
      .win_valid        (win_valid),
      .win_stream       (win_stream),
      .win_wseq         (win_wseq),
      .win_erase        (win_erase),
      .win_lag          (win_lag),
      .disp_valid       (gate_disp_valid),
      .disp_ready       (disp_ready),
      .disp_stream      (gate_disp_stream),
      .disp_engine      (gate_disp_engine),
      .disp_wseq        (gate_disp_wseq),
      .disp_erase       (gate_disp_erase),
      .disp_resume      (gate_disp_resume),
      .trunc_valid      (gate_trunc_valid),
      .trunc_ready      (trunc_ready),
      .trunc_stream     (gate_trunc_stream),
      .trunc_wseq       (gate_trunc_wseq),
      .trunc_erase      (gate_trunc_erase),
      .trunc_saved      (gate_trunc_saved),
      .eng_state        (eng_state),
      .eng_iter_tick    (eng_iter_tick),
      .eng_leg_tick     (eng_leg_tick),
      .eng_done         (eng_done),
      .eng_stop_req     (gate_eng_stop_req),
      .eng_trunc_req    (gate_eng_trunc_req),
      .eng_abort_req    (gate_eng_abort_req),
      .load_abort_req   (gate_load_abort_req),
      .ctx_load_abort   (ctx_load_abort),
      .ctx_leglen_load  (ctx_leglen_load),
      .ctx_leglen_next  (ctx_leglen_next),
      .save_done_valid  (save_done_valid),
      .save_done_stream (save_done_stream),
      .ctx_drop_valid   (ctx_drop_valid),
      .ctx_drop_stream  (ctx_drop_stream),
      .sched_halt_set   (sched_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .stream_late      (gate_stream_late),
      .stream_active    (gate_stream_active),
      .sched_ref_clr    (gate_sched_ref_clr),
      .cnt_iter_inc     (gate_cnt_iter_inc),
      .cnt_preempt_inc  (gate_cnt_preempt_inc)
  );

  // run control and counts
  integer        seed;
  integer        cycles;
  integer        min_dispatches;
  integer        min_resumes;
  integer        min_stops;
  integer        min_truncations;
  integer        min_commits;
  integer        cycle;
  reg            in_reset;
  integer        errors;
  integer        reported;
  integer        compared;
  integer        windows;
  integer        dispatches;
  integer        resumes;
  integer        beside_saves;
  integer        stop_requests;
  integer        trunc_requests;
  integer        abort_requests;
  integer        truncations;
  integer        saved_truncations;
  integer        commits;
  integer        saves;
  integer        drops;
  integer        load_aborts;
  integer        load_abort_requests;
  integer        tag_aborts;
  integer        save_disables;
  integer        gap_pairs;
  integer        late_cycles;
  integer        disables;
  integer        halts;
  integer        odd_dispatches;

  // host view of the streams
  reg     [15:0] stream_wseq         [0:HB_NUM_STREAMS-1];
  integer        next_window_at      [0:HB_NUM_STREAMS-1];
  integer        enable_at           [0:HB_NUM_STREAMS-1];
  reg            gap_second          [0:HB_NUM_STREAMS-1];

  // engine model
  integer        phase               [0:HB_NUM_ENGINES-1];
  integer        owner               [0:HB_NUM_ENGINES-1];
  integer        timer               [0:HB_NUM_ENGINES-1];
  integer        iteration_time      [0:HB_NUM_ENGINES-1];
  integer        iterations_left     [0:HB_NUM_ENGINES-1];
  integer        leg_iterations      [0:HB_NUM_ENGINES-1];
  reg            stop_asked          [0:HB_NUM_ENGINES-1];
  reg            trunc_asked         [0:HB_NUM_ENGINES-1];
  reg            load_pending        [0:HB_NUM_ENGINES-1];
  integer        pending_owner       [0:HB_NUM_ENGINES-1];
  integer        abort_load          [0:HB_NUM_ENGINES-1];
  integer        pending_abort       [0:HB_NUM_ENGINES-1];
  integer        pending_ready_at    [0:HB_NUM_ENGINES-1];
  integer        save_disable_at     [0:HB_NUM_ENGINES-1];
  reg            idle_seen           [0:HB_NUM_ENGINES-1];

  // commit, save and drop events, one of each per cycle
  integer        queue_stream        [        0:QUEUES-1] [0:EVENT_DEPTH-1];
  integer        queue_at            [        0:QUEUES-1] [0:EVENT_DEPTH-1];
  integer        queue_count         [        0:QUEUES-1];

  // The engine-less commit lane takes its next request only after the last
  // word of the commit before.
  integer        lane_free_at;
  integer        lane_length;

  // handshakes of the cycle before the edge
  reg            disp_fire;
  reg            trunc_fire;
  reg     [ 3:0] stop_seen;
  reg     [ 3:0] trunc_seen;
  reg     [ 3:0] abort_seen;
  reg     [ 3:0] load_abort_seen;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  function [31:0] draw_word;
    begin
      draw_word = $random(seed);
    end
  endfunction

  function integer draw(input integer range);
    reg [31:0] word;
    begin
      word = draw_word();
      draw = word % range;
    end
  endfunction

  function integer cap_of(input integer stream);
    begin
      cap_of = cfg_cap[stream*HB_ITER_W+:HB_ITER_W];
    end
  endfunction

  task automatic report(input string what);
    begin
      errors = errors + 1;
      if (reported < MAX_REPORTED) begin
        if (in_reset) begin
          $display("gls: reset cycle %0d: %s", cycle, what);
        end else begin
          $display("gls: cycle %0d: %s", cycle, what);
        end
        reported = reported + 1;
      end
    end
  endtask

  // Every output of the scheduler comes from reset state and known inputs, so
  // an X on either side fails as well as a difference.
  task automatic compare_port(input string name, input [15:0] rtl_value, input [15:0] gate_value,
                              input integer width);
    reg [15:0] mask;
    begin
      mask = (16'd1 << width) - 1'b1;
      if (^(rtl_value & mask) === 1'bx) begin
        report($sformatf("%s unknown in the RTL (%h)", name, rtl_value & mask));
      end else if ((gate_value & mask) !== (rtl_value & mask)) begin
        report($sformatf("%s netlist %h, RTL %h", name, gate_value & mask, rtl_value & mask));
      end
    end
  endtask

  task automatic compare_outputs;
    begin
      compare_port("disp_valid", rtl_disp_valid, gate_disp_valid, 1);
      compare_port("disp_stream", rtl_disp_stream, gate_disp_stream, 4);
      compare_port("disp_engine", rtl_disp_engine, gate_disp_engine, 2);
      compare_port("disp_wseq", rtl_disp_wseq, gate_disp_wseq, 16);
      compare_port("disp_erase", rtl_disp_erase, gate_disp_erase, 8);
      compare_port("disp_resume", rtl_disp_resume, gate_disp_resume, 1);
      compare_port("trunc_valid", rtl_trunc_valid, gate_trunc_valid, 1);
      compare_port("trunc_stream", rtl_trunc_stream, gate_trunc_stream, 4);
      compare_port("trunc_wseq", rtl_trunc_wseq, gate_trunc_wseq, 16);
      compare_port("trunc_erase", rtl_trunc_erase, gate_trunc_erase, 8);
      compare_port("trunc_saved", rtl_trunc_saved, gate_trunc_saved, 1);
      compare_port("eng_stop_req", rtl_eng_stop_req, gate_eng_stop_req, 4);
      compare_port("eng_trunc_req", rtl_eng_trunc_req, gate_eng_trunc_req, 4);
      compare_port("eng_abort_req", rtl_eng_abort_req, gate_eng_abort_req, 4);
      compare_port("load_abort_req", rtl_load_abort_req, gate_load_abort_req, 4);
      compare_port("stream_late", rtl_stream_late, gate_stream_late, 16);
      compare_port("stream_active", rtl_stream_active, gate_stream_active, 16);
      compare_port("sched_ref_clr", rtl_sched_ref_clr, gate_sched_ref_clr, 16);
      compare_port("cnt_iter_inc", rtl_cnt_iter_inc, gate_cnt_iter_inc, 16);
      compare_port("cnt_preempt_inc", rtl_cnt_preempt_inc, gate_cnt_preempt_inc, 16);
    end
  endtask

  task automatic push_event(input integer queue, input integer stream, input integer delay);
    integer index;
    begin
      if (queue_count[queue] < EVENT_DEPTH) begin
        index = queue_count[queue];
        queue_stream[queue][index] = stream;
        queue_at[queue][index] = cycle + delay;
        queue_count[queue] = queue_count[queue] + 1;
      end else begin
        report("event queue of the testbench overflowed");
      end
    end
  endtask

  // The oldest event that is due leaves its queue, or -1 when none is due.
  function integer pop_event(input integer queue);
    integer index;
    integer found;
    begin
      found = -1;
      for (index = 0; index < queue_count[queue]; index = index + 1) begin
        if (found < 0 && queue_at[queue][index] <= cycle) begin
          found = index;
        end
      end
      if (found >= 0) begin
        pop_event = queue_stream[queue][found];
        for (index = found; index < queue_count[queue] - 1; index = index + 1) begin
          queue_stream[queue][index] = queue_stream[queue][index+1];
          queue_at[queue][index] = queue_at[queue][index+1];
        end
        queue_count[queue] = queue_count[queue] - 1;
      end else begin
        pop_event = -1;
      end
    end
  endfunction

  // Most windows converge in a few iterations, and some run to the cap.
  function integer window_iterations(input integer stream);
    begin
      if (draw(1000) < LONG_WINDOW_ODDS) begin
        window_iterations = cap_of(stream);
      end else begin
        window_iterations = 1 + draw(12);
      end
    end
  endfunction

  // Most loads take a few tens of cycles, and some run towards the load
  // bound, where a rising rank can pass the loading point.
  function integer load_length;
    begin
      if (draw(1000) < LONG_LOAD_ODDS) begin
        load_length = 100 + draw(HB_CTX_LOAD_BOUND - 100);
      end else begin
        load_length = 4 + draw(40);
      end
    end
  endfunction

  task automatic start_load(input integer engine, input integer stream, input integer length);
    begin
      phase[engine] = PHASE_LOAD;
      owner[engine] = stream;
      timer[engine] = length;
      iterations_left[engine] = window_iterations(stream);
      iteration_time[engine] = 8 + draw(24);
      leg_iterations[engine] = 0;
      stop_asked[engine] = 1'b0;
      trunc_asked[engine] = 1'b0;
      abort_load[engine] = (draw(1000) < LOAD_ABORT_ODDS) ? ABORT_TAG : ABORT_NONE;
      ctx_eng_leglen[engine*HB_LEGLEN_W+:HB_LEGLEN_W] = (draw(1000) < LONG_LEG_ODDS) ? 16 : 8;
    end
  endtask

  // A save runs to the save bound now and then. The host disables the
  // saved stream during some saves, so that the context manager drops them.
  task automatic start_save(input integer engine);
    begin
      phase[engine] = PHASE_SAVE;
      if (draw(1000) < LONG_SAVE_ODDS) begin
        timer[engine] = 100 + draw(HB_CTX_SAVE_BOUND - 100);
      end else begin
        timer[engine] = 20 + draw(80);
      end
      save_disable_at[engine] = -1;
      if (draw(1000) < SAVE_DISABLE_ODDS) begin
        save_disable_at[engine] = cycle + 1 + draw(timer[engine] - 1);
      end
    end
  endtask

  task automatic finish_save(input integer engine);
    begin
      save_disable_at[engine] = -1;
      if (!cfg_enabled[owner[engine]] && draw(1000) < DROP_ODDS) begin
        push_event(QUEUE_DROP, owner[engine], 0);
      end else begin
        push_event(QUEUE_SAVE, owner[engine], 0);
      end
      phase[engine] = PHASE_FREE;
      idle_seen[engine] = 1'b0;
    end
  endtask

  // bookkeeping of the edge just passed, from the RTL's outputs
  task automatic observe_edge;
    integer engine;
    begin
      if (disp_fire) begin
        dispatches = dispatches + 1;
        engine = rtl_disp_engine;
        if (rtl_disp_resume) begin
          resumes = resumes + 1;
        end
        if (phase[engine] == PHASE_FREE) begin
          start_load(engine, rtl_disp_stream, load_length());
        end else if (phase[engine] == PHASE_SAVE && !load_pending[engine]) begin
          beside_saves = beside_saves + 1;
          load_pending[engine] = 1'b1;
          pending_owner[engine] = rtl_disp_stream;
          pending_ready_at[engine] = cycle + load_length();
        end else begin
          odd_dispatches = odd_dispatches + 1;
        end
      end

      if (trunc_fire) begin
        truncations = truncations + 1;
        if (rtl_trunc_saved) begin
          saved_truncations = saved_truncations + 1;
        end
        lane_length  = 36 + draw(HB_CTX_FOLD_BOUND - 35);
        lane_free_at = cycle + lane_length;
        push_event(QUEUE_COMMIT, rtl_trunc_stream, lane_length + draw(8));
      end

      for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
        if (stop_seen[engine]) begin
          stop_requests = stop_requests + 1;
          stop_asked[engine] = 1'b1;
        end
        if (trunc_seen[engine]) begin
          trunc_requests = trunc_requests + 1;
          trunc_asked[engine] = 1'b1;
        end
        if (abort_seen[engine]) begin
          abort_requests = abort_requests + 1;
          phase[engine] = PHASE_FREE;
          idle_seen[engine] = 1'b0;
        end

        // the context manager answers a load abort within a few cycles
        if (load_abort_seen[engine]) begin
          if (phase[engine] == PHASE_LOAD && abort_load[engine] == ABORT_NONE) begin
            load_abort_requests = load_abort_requests + 1;
            abort_load[engine]  = ABORT_ASKED;
            if (timer[engine] > 8) begin
              timer[engine] = 1 + draw(8);
            end
          end else if (phase[engine] == PHASE_SAVE && load_pending[engine] &&
                       pending_abort[engine] == ABORT_NONE) begin
            load_abort_requests   = load_abort_requests + 1;
            pending_abort[engine] = ABORT_ASKED;
          end
        end
      end

      if (rtl_stream_late !== 16'd0) begin
        late_cycles = late_cycles + 1;
      end
    end
  endtask

  // A tag fault halts the stream in the cycle of its abort, as the context
  // manager's report does, and the host enables the stream again later.
  task automatic answer_abort(input integer engine, input integer reason);
    integer stream;
    begin
      stream = (phase[engine] == PHASE_SAVE) ? pending_owner[engine] : owner[engine];
      ctx_load_abort[engine] = 1'b1;
      load_aborts = load_aborts + 1;
      if (reason == ABORT_TAG) begin
        tag_aborts = tag_aborts + 1;
        sched_halt_set[stream] = 1'b1;
        halts = halts + 1;
      end
      if (reason != ABORT_ASKED && enable_at[stream] < 0) begin
        enable_at[stream] = cycle + 20 + draw(200);
      end
    end
  endtask

  // One engine for one cycle. The engine state shown is that of this cycle.
  task automatic step_engine(input integer engine);
    reg [1:0] state;
    begin
      eng_iter_tick[engine] = 1'b0;
      eng_leg_tick[engine] = 1'b0;
      eng_done[engine] = 1'b0;
      ctx_load_abort[engine] = 1'b0;
      ctx_leglen_load[engine] = 1'b0;
      case (phase[engine])
        PHASE_FREE: begin
          if (load_pending[engine] && idle_seen[engine]) begin
            load_pending[engine] = 1'b0;
            start_load(engine, pending_owner[engine],
                       (pending_ready_at[engine] > cycle) ? pending_ready_at[engine] - cycle : 1);
          end
          idle_seen[engine] = 1'b1;
        end
        PHASE_LOAD: begin
          timer[engine] = timer[engine] - 1;
          if (timer[engine] <= 0) begin
            if (abort_load[engine] != ABORT_NONE) begin
              answer_abort(engine, abort_load[engine]);
              phase[engine] = PHASE_FREE;
              idle_seen[engine] = 1'b0;
            end else begin
              phase[engine] = PHASE_RUN;
              timer[engine] = iteration_time[engine];
              ctx_leglen_load[engine] = 1'b1;
              ctx_leglen_next[engine*HB_LEGLEN_W+:HB_LEGLEN_W] =
                  ctx_eng_leglen[engine*HB_LEGLEN_W+:HB_LEGLEN_W];
            end
          end
        end
        PHASE_RUN: begin
          timer[engine] = timer[engine] - 1;
          if (timer[engine] <= 0) begin
            timer[engine] = iteration_time[engine];
            eng_iter_tick[engine] = 1'b1;
            iterations_left[engine] = iterations_left[engine] - 1;
            leg_iterations[engine] = leg_iterations[engine] + 1;
            if (leg_iterations[engine] == ctx_eng_leglen[engine*HB_LEGLEN_W+:HB_LEGLEN_W]) begin
              eng_leg_tick[engine]   = 1'b1;
              leg_iterations[engine] = 0;
            end
            if (iterations_left[engine] <= 0 || trunc_asked[engine]) begin
              eng_done[engine] = 1'b1;
              phase[engine] = PHASE_COMMIT;
              timer[engine] = 2 + draw(20);
            end else if (eng_leg_tick[engine] && stop_asked[engine]) begin
              start_save(engine);
            end
          end
        end
        PHASE_COMMIT: begin
          timer[engine] = timer[engine] - 1;
          if (timer[engine] <= 0) begin
            push_event(QUEUE_COMMIT, owner[engine], 0);
            phase[engine] = PHASE_FREE;
            idle_seen[engine] = 1'b0;
          end
        end
        default: begin
          if (pending_abort[engine] != ABORT_NONE) begin
            answer_abort(engine, pending_abort[engine]);
            load_pending[engine]  = 1'b0;
            pending_abort[engine] = ABORT_NONE;
          end
          timer[engine] = timer[engine] - 1;
          if (timer[engine] <= 0) begin
            finish_save(engine);
          end
        end
      endcase

      case (phase[engine])
        PHASE_RUN: state = HB_ESTATE_RUNNING;
        PHASE_COMMIT: state = HB_ESTATE_DONE;
        PHASE_SAVE: state = HB_ESTATE_STOPPED;
        default: state = HB_ESTATE_IDLE;
      endcase
      eng_state[engine*HB_ESTATE_W+:HB_ESTATE_W] = state;
    end
  endtask

  task automatic drive_events;
    integer stream;
    begin
      cmt_done_valid = 1'b0;
      cmt_done_stream = draw(HB_NUM_STREAMS);
      stream = pop_event(QUEUE_COMMIT);
      if (stream >= 0) begin
        cmt_done_valid = 1'b1;
        cmt_done_stream = stream;
        commits = commits + 1;
      end

      save_done_valid = 1'b0;
      save_done_stream = draw(HB_NUM_STREAMS);
      stream = pop_event(QUEUE_SAVE);
      if (stream >= 0) begin
        save_done_valid = 1'b1;
        save_done_stream = stream;
        saves = saves + 1;
      end

      ctx_drop_valid = 1'b0;
      ctx_drop_stream = draw(HB_NUM_STREAMS);
      stream = pop_event(QUEUE_DROP);
      if (stream >= 0) begin
        ctx_drop_valid = 1'b1;
        ctx_drop_stream = stream;
        drops = drops + 1;
      end
    end
  endtask

  // Each stream announces a window every 4 rounds of its period, with jitter.
  // A packet after a gap of missing rounds completes two windows with erased
  // rounds, and ingest announces the second three cycles after the first.
  task automatic drive_windows;
    integer stream;
    integer first;
    integer period;
    begin
      win_valid = 1'b0;
      win_stream = draw(HB_NUM_STREAMS);
      win_wseq = draw_word();
      win_erase = draw(256);
      win_lag = draw(8);
      first = draw(HB_NUM_STREAMS);
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (!win_valid && cfg_enabled[(first+stream)%HB_NUM_STREAMS] &&
            next_window_at[(first+stream)%HB_NUM_STREAMS] <= cycle) begin
          win_valid  = 1'b1;
          win_stream = (first + stream) % HB_NUM_STREAMS;
        end
      end
      if (win_valid) begin
        windows = windows + 1;
        win_wseq = stream_wseq[win_stream];
        stream_wseq[win_stream] = stream_wseq[win_stream] + 1'b1;
        win_erase = (draw(1000) < ERASE_ODDS) ? draw(256) : 8'd0;
        period = cfg_period[win_stream*HB_PERIOD_W+:HB_PERIOD_W];
        next_window_at[win_stream] = cycle + 4 * period - 20 + draw(40);
        if (gap_second[win_stream]) begin
          gap_second[win_stream] = 1'b0;
          win_erase = 1 + draw(255);
        end else if (draw(1000) < GAP_ODDS) begin
          gap_second[win_stream] = 1'b1;
          gap_pairs = gap_pairs + 1;
          next_window_at[win_stream] = cycle + 3;
          win_erase = 1 + draw(255);
        end
      end
    end
  endtask

  task automatic configure_stream(input integer stream);
    begin
      cfg_weight[stream*HB_WEIGHT_CFG_W+:HB_WEIGHT_CFG_W] = 1 << draw(4);
      cfg_cap[stream*HB_ITER_W+:HB_ITER_W] = 16 + draw(64);
      cfg_period[stream*HB_PERIOD_W+:HB_PERIOD_W] = (draw(4) == 0) ? 60 + draw(100) :
          200 + draw(500);
    end
  endtask

  // A disable during a save ends in a drop or a retired save, so the host
  // picks such a stream half the time.
  function integer saving_stream;
    integer engine;
    begin
      saving_stream = -1;
      for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
        if (phase[engine] == PHASE_SAVE) begin
          saving_stream = owner[engine];
        end
      end
    end
  endfunction

  // the first save picked at its start for a disable whose cycle has come
  function integer save_to_disable;
    integer engine;
    begin
      save_to_disable = -1;
      for (engine = HB_NUM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
        if (phase[engine] == PHASE_SAVE && save_disable_at[engine] >= 0 &&
            save_disable_at[engine] <= cycle) begin
          save_to_disable = engine;
        end
      end
    end
  endfunction

  // The context manager aborts a new window or a restore that is still
  // loading when its stream is disabled. A load that finishes in the cycle of
  // the disable starts, and the scheduler aborts it on the engine instead.
  task automatic disable_stream(input integer stream);
    integer engine;
    begin
      cfg_enabled[stream] = 1'b0;
      cfg_disable_pulse[stream] = 1'b1;
      enable_at[stream] = cycle + 50 + draw(400);
      disables = disables + 1;
      for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
        if (phase[engine] == PHASE_LOAD && owner[engine] == stream &&
            abort_load[engine] == ABORT_NONE && timer[engine] > 1) begin
          abort_load[engine] = ABORT_DISABLE;
          if (timer[engine] > 10) begin
            timer[engine] = 2 + draw(8);
          end
        end
        if (phase[engine] == PHASE_SAVE && load_pending[engine] &&
            pending_owner[engine] == stream && pending_abort[engine] == ABORT_NONE) begin
          pending_abort[engine] = ABORT_DISABLE;
        end
      end
    end
  endtask

  // host: at most one enable or disable per cycle, as the register file does
  task automatic drive_host;
    integer stream;
    integer engine;
    reg     done;
    begin
      cfg_enable_pulse = 16'd0;
      cfg_disable_pulse = 16'd0;
      sched_halt_set = 16'd0;
      done = 1'b0;
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (!done && enable_at[stream] >= 0 && enable_at[stream] <= cycle) begin
          if (!cfg_enabled[stream]) begin
            configure_stream(stream);
          end
          cfg_enabled[stream] = 1'b1;
          cfg_enable_pulse[stream] = 1'b1;
          enable_at[stream] = -1;
          next_window_at[stream] = cycle + draw(200);
          done = 1'b1;
        end
      end
      engine = save_to_disable();
      if (!done && engine >= 0) begin
        save_disable_at[engine] = -1;
        if (cfg_enabled[owner[engine]]) begin
          disable_stream(owner[engine]);
          save_disables = save_disables + 1;
          done = 1'b1;
        end
      end
      if (!done && draw(1000) < DISABLE_ODDS_PER_CYCLE) begin
        stream = saving_stream();
        if (stream < 0 || draw(2) == 0) begin
          stream = draw(HB_NUM_STREAMS);
        end
        if (cfg_enabled[stream]) begin
          disable_stream(stream);
          done = 1'b1;
        end
      end
      if (draw(1000) < HALT_ODDS_PER_CYCLE) begin
        stream = draw(HB_NUM_STREAMS);
        sched_halt_set[stream] = 1'b1;
        halts = halts + 1;
        if (cfg_enabled[stream] && enable_at[stream] < 0) begin
          enable_at[stream] = cycle + 100 + draw(400);
        end
      end
      if (draw(1000) < CONFIG_ODDS_PER_CYCLE) begin
        configure_stream(draw(HB_NUM_STREAMS));
      end
    end
  endtask

  task automatic drive_inputs;
    integer engine;
    begin
      drive_host;
      drive_windows;
      drive_events;
      for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
        step_engine(engine);
      end
      disp_ready  = draw(1000) < DISP_READY_ODDS;
      trunc_ready = cycle >= lane_free_at && draw(1000) < TRUNC_READY_ODDS;
    end
  endtask

  task automatic require(input integer seen, input integer least, input string what);
    begin
      if (seen < least) begin
        report($sformatf("only %0d %s, at least %0d needed", seen, what, least));
      end
    end
  endtask

  integer stream;
  integer engine;
  integer queue;
  reg arguments_given;

  initial begin
    arguments_given = $value$plusargs("seed=%d", seed);
    arguments_given = arguments_given && $value$plusargs("cycles=%d", cycles);
    arguments_given = arguments_given && $value$plusargs("min_dispatches=%d", min_dispatches);
    arguments_given = arguments_given && $value$plusargs("min_resumes=%d", min_resumes);
    arguments_given = arguments_given && $value$plusargs("min_stops=%d", min_stops);
    arguments_given = arguments_given && $value$plusargs("min_truncations=%d", min_truncations);
    arguments_given = arguments_given && $value$plusargs("min_commits=%d", min_commits);
    if (!arguments_given) begin
      $display("gls: FAIL, give +seed, +cycles and the +min_ counts");
      $finish;
    end
    errors = 0;
    reported = 0;
    compared = 0;
    windows = 0;
    dispatches = 0;
    resumes = 0;
    beside_saves = 0;
    stop_requests = 0;
    trunc_requests = 0;
    abort_requests = 0;
    truncations = 0;
    saved_truncations = 0;
    commits = 0;
    saves = 0;
    drops = 0;
    load_aborts = 0;
    load_abort_requests = 0;
    tag_aborts = 0;
    save_disables = 0;
    gap_pairs = 0;
    late_cycles = 0;
    disables = 0;
    halts = 0;
    odd_dispatches = 0;
    disp_fire = 1'b0;
    trunc_fire = 1'b0;
    lane_free_at = 0;
    stop_seen = 4'd0;
    trunc_seen = 4'd0;
    abort_seen = 4'd0;
    load_abort_seen = 4'd0;
    cycle = 0;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      queue_count[queue] = 0;
    end
    for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
      phase[engine] = PHASE_FREE;
      owner[engine] = 0;
      timer[engine] = 0;
      load_pending[engine] = 1'b0;
      pending_abort[engine] = ABORT_NONE;
      pending_ready_at[engine] = 0;
      save_disable_at[engine] = -1;
      abort_load[engine] = ABORT_NONE;
      idle_seen[engine] = 1'b1;
    end
    for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
      stream_wseq[stream] = draw_word();
      next_window_at[stream] = 0;
      enable_at[stream] = 2 * stream;
      gap_second[stream] = 1'b0;
    end

    // inputs and reset start unknown, so every flop starts from X
    rst_n = 1'bx;
    cfg_enabled = 'x;
    cfg_enable_pulse = 'x;
    cfg_disable_pulse = 'x;
    cfg_weight = 'x;
    cfg_cap = 'x;
    cfg_period = 'x;
    win_valid = 1'bx;
    win_stream = 'x;
    win_wseq = 'x;
    win_erase = 'x;
    win_lag = 'x;
    disp_ready = 1'bx;
    trunc_ready = 1'bx;
    eng_state = 'x;
    eng_iter_tick = 'x;
    eng_leg_tick = 'x;
    eng_done = 'x;
    ctx_load_abort = 'x;
    ctx_eng_leglen = 'x;
    ctx_leglen_load = 'x;
    ctx_leglen_next = 'x;
    save_done_valid = 1'bx;
    save_done_stream = 'x;
    ctx_drop_valid = 1'bx;
    ctx_drop_stream = 'x;
    sched_halt_set = 'x;
    cmt_done_valid = 1'bx;
    cmt_done_stream = 'x;
    repeat (X_CYCLES) @(negedge clk);

    // reset, with the register file's reset values and idle engines
    rst_n = 1'b0;
    in_reset = 1'b1;
    cfg_enabled = 16'd0;
    cfg_enable_pulse = 16'd0;
    cfg_disable_pulse = 16'd0;
    for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
      configure_stream(stream);
    end
    win_valid = 1'b0;
    win_stream = 4'd0;
    win_wseq = 16'd0;
    win_erase = 8'd0;
    win_lag = 3'd0;
    disp_ready = 1'b0;
    trunc_ready = 1'b0;
    eng_state = {HB_NUM_ENGINES{HB_ESTATE_IDLE}};
    eng_iter_tick = 4'd0;
    eng_leg_tick = 4'd0;
    eng_done = 4'd0;
    ctx_load_abort = 4'd0;
    ctx_eng_leglen = {HB_NUM_ENGINES{7'd8}};
    ctx_leglen_load = 4'd0;
    ctx_leglen_next = {HB_NUM_ENGINES{7'd8}};
    save_done_valid = 1'b0;
    save_done_stream = 4'd0;
    ctx_drop_valid = 1'b0;
    ctx_drop_stream = 4'd0;
    sched_halt_set = 16'd0;
    cmt_done_valid = 1'b0;
    cmt_done_stream = 4'd0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      #(SETTLE_NS);
      compare_outputs;
      @(negedge clk);
    end

    // traffic
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      observe_edge;
      drive_inputs;
      #(SETTLE_NS);
      compare_outputs;
      compared = compared + 1;
      disp_fire = rtl_disp_valid === 1'b1 && disp_ready;
      trunc_fire = rtl_trunc_valid === 1'b1 && trunc_ready;
      stop_seen = rtl_eng_stop_req;
      trunc_seen = rtl_eng_trunc_req;
      abort_seen = rtl_eng_abort_req;
      load_abort_seen = rtl_load_abort_req;
      @(negedge clk);
    end

    $display("gls: %0d cycles compared, %0d windows announced, %0d pairs after a gap", compared,
             windows, gap_pairs);
    $display("gls: %0d dispatches, %0d of them resumes, %0d beside a save, %0d to a busy engine",
             dispatches, resumes, beside_saves, odd_dispatches);
    $display("gls: %0d stop, %0d truncate and %0d abort requests", stop_requests, trunc_requests,
             abort_requests);
    $display("gls: %0d truncations (%0d of saved windows), %0d commits, %0d saves, %0d drops",
             truncations, saved_truncations, commits, saves, drops);
    $display("gls: %0d load aborts, %0d of them asked for and %0d on a tag fault", load_aborts,
             load_abort_requests, tag_aborts);
    $display("gls: %0d disables, %0d of them during a save, %0d halts", disables, save_disables,
             halts);
    $display("gls: %0d cycles with a late stream", late_cycles);

    // a run in which nothing happened fails
    require(compared, cycles, "cycles compared");
    require(dispatches, min_dispatches, "dispatches");
    require(resumes, min_resumes, "resumes");
    require(stop_requests, min_stops, "stop requests");
    require(truncations, min_truncations, "truncations");
    require(commits, min_commits, "commits");
    require(beside_saves, 1, "loads beside a save");
    require(trunc_requests, 1, "truncate requests");
    require(abort_requests, 1, "abort requests");
    require(saves, 1, "saves");
    require(saved_truncations, 1, "truncations of saved windows");
    require(drops, 1, "context drops");
    require(load_aborts, 1, "load aborts");
    if (errors == 0) begin
      $display("gls: PASS");
    end else begin
      $display("gls: FAIL, %0d mismatches or shortfalls", errors);
    end
    $finish;
  end

endmodule
