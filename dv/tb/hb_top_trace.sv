// Unit-port traces and owner-record fault injection of the top-level testbench
package hb_trace_pkg;

  localparam int Streams = 16;
  localparam int Engines = 4;
  localparam int PeriodW = 24;
  localparam int EpochW = 8;
  localparam real ClockPeriodNs = 12.5;

  // cycles since time zero, the same count in every bound module
  function automatic longint now();
    return longint'($floor($realtime / ClockPeriodNs));
  endfunction

  // deadline of every announced window, by stream and window sequence
  longint deadline[Streams][int];
  longint ready_time[Streams][int];
  longint announce_cycle[Streams][int];

  // commit cycles in commit order, and where each window came from
  longint commit_cycle[Streams][$];
  longint engine_done[Streams][$];
  int context_commits[Streams];
  longint handover[Streams][$];
  longint finish_cycles[$];

  // last cycle in which a stream read disabled at the commit unit after
  // reading enabled, 0 when it never did
  longint disable_cycle[Streams];

  // preemption trace
  int save_count[Streams];
  int preempt_inc_count[Streams];
  bit preempted[Streams];
  int stop_engine[Streams];
  int resume_count[Streams];
  int moved_resume_count[Streams];
  string engine_log[Streams];

  // owner-record fault injection, taken by the bound injector
  bit flip_request;
  int flip_stream;
  bit flip_after_handover;
  bit flip_done;
  string flip_note;
  longint flip_cleared;

  // context-path activity: loads, restores, saves and commits without an
  // engine, each from its request to its end
  localparam int KindLoad = 0;
  localparam int KindRestore = 1;
  localparam int KindSave = 2;
  localparam int KindContextCommit = 3;
  localparam int KindFoldCommit = 4;
  localparam int KindRun = 5;
  localparam int Kinds = 6;

  // A run keeps the state the engine enters when it leaves RUNNING, and
  // finished is set by a done pulse during the run or in that cycle. Other
  // kinds keep -1 and 0.
  typedef struct {
    int     kind;
    int     stream;
    int     engine;
    longint first;
    longint last;
    bit     aborted;
    int     ending;
    bit     finished;
  } interval_t;

  interval_t intervals[$];
  int load_cycles[2][$];
  longint save_cycles[$];

  // windows whose running engine got a truncation request
  bit truncated_windows[Streams][int];

  function automatic void truncation_requested(input int stream, input int wseq);
    truncated_windows[stream][wseq] = 1;
  endfunction

  function automatic bit trunc_requested(input int stream, input int wseq);
    return truncated_windows[stream].exists(wseq);
  endfunction

  // a restore between its dispatch and its resume, a new window loading
  // beside the save of its engine, and a commit without an engine from its
  // request to its last word, by stream
  bit restore_open[Streams];
  bit beside_save_open[Streams];
  int commit_open_kind[Streams];

  // iteration ticks of every engine in the pass
  longint iteration_ticks[Engines][$];

  // cycles in which an engine entered DONE, and dispatch handshakes of new
  // windows, by stream and window sequence
  longint done_cycle[Streams][int];
  longint dispatched[Streams][int];

  // cycles in which a stream read enabled at the commit unit after reading
  // disabled
  longint enable_cycles[Streams][$];

  // cycle in which the ingest's halted flag of a stream last rose, -1 before
  longint halt_cycle[Streams];

  // counter increment pulses at the unit ports, by counter and stream
  localparam int CounterWindows = 0;
  localparam int CounterIterations = 1;
  localparam int CounterPreemptions = 2;
  localparam int CounterMisses = 3;
  localparam int CounterUnconverged = 4;
  localparam int Counters = 5;
  longint increment_cycle[Counters][Streams][$];

  // Host accesses placed against an increment: the handshake cycle, the
  // event they aim at and the side of the increment the value shows (0 for
  // the first expected value, 1 for the second).
  typedef struct {
    bit     clear;
    int     counter;
    int     stream;
    bit     tick;
    int     index;
    int     aimed;
    longint handshake;
    int     side;
    int     line;
  } edge_access_t;
  edge_access_t edge_accesses[$];

  // cycles in which s_axis took a beat, in all and by stream
  longint input_beat_cycles[$];
  longint stream_beat_cycles[Streams][$];

  function automatic int input_beats_in(input longint first, input longint last);
    int count;
    count = 0;
    foreach (input_beat_cycles[i])
    if (input_beat_cycles[i] >= first && input_beat_cycles[i] <= last) count++;
    return count;
  endfunction

  // cycles in which two or more error sources pushed into their queues
  longint error_meet_cycle[$];
  int error_meet_sources[$];

  function automatic string counter_name(input int counter);
    case (counter)
      CounterWindows: return "WINDOWS";
      CounterIterations: return "ITERATIONS";
      CounterPreemptions: return "PREEMPTIONS";
      CounterMisses: return "MISSES";
      CounterUnconverged: return "UNCONVERGED";
      default: return "?";
    endcase
  endfunction

  function automatic int counter_of(input string name);
    for (int counter = 0; counter < Counters; counter++)
    if (counter_name(counter) == name) return counter;
    return -1;
  endfunction

  // the increment an edge access aimed at: the tick of that index, or the
  // first increment of the counter from the cycle the window's engine
  // entered DONE; -1 when none was traced
  function automatic longint aimed_increment(input edge_access_t access);
    if (access.tick) begin
      if (increment_cycle[CounterIterations][access.stream].size() < access.index) return -1;
      return increment_cycle[CounterIterations][access.stream][access.index-1];
    end
    if (!done_cycle[access.stream].exists(access.index)) return -1;
    foreach (increment_cycle[access.counter][access.stream][i])
    if (increment_cycle[access.counter][access.stream][i] >= done_cycle[access.stream][access.index])
      return increment_cycle[access.counter][access.stream][i];
    return -1;
  endfunction

  // code ring reads by stream: the cycle each was taken and answered, and
  // whether the answer failed its tag
  typedef struct {
    longint taken;
    longint answered;
    bit     tag_err;
  } code_read_t;
  code_read_t code_reads[Streams][$];

  // a disable placed in an activity of the stream's window, and the window
  // a full output bank holds in its engine
  int disable_in_stream;
  int disable_in_kind;
  bit disable_in_aborts;
  // the aborted load must end in the first idle cycle after the save beside it
  bit disable_in_at_save_end;
  int held_wseq[Streams];

  // dispatch and start cycles of every new window, by stream and sequence
  longint dispatch_cycle[Streams][int];
  longint start_cycle[Streams][int];

  function automatic void record_start(input int stream, input int wseq, input longint dispatched);
    dispatch_cycle[stream][wseq] = dispatched;
    start_cycle[stream][wseq] = now();
  endfunction

  // the class copy an engine ran from each start or resume
  longint copy_cycle[Engines][$];
  int copy_id[Engines][$];

  function automatic string kind_name(input int kind);
    case (kind)
      KindLoad: return "LOAD";
      KindRestore: return "RESTORE";
      KindSave: return "SAVE";
      KindContextCommit: return "CTXC";
      KindFoldCommit: return "FOLD";
      KindRun: return "RUN";
      default: return "?";
    endcase
  endfunction

  function automatic int kind_of(input string name);
    for (int kind = 0; kind < Kinds; kind++) if (kind_name(kind) == name) return kind;
    return -1;
  endfunction

  function automatic void record_interval(input int kind, input int stream, input int engine,
                                          input longint first, input longint last,
                                          input bit aborted = 0, input int ending = -1,
                                          input bit finished = 0);
    interval_t entry;
    entry = '{kind, stream, engine, first, last, aborted, ending, finished};
    intervals.push_back(entry);
  endfunction

  function automatic void engine_copy(input int engine, input int copy);
    copy_cycle[engine].push_back(now());
    copy_id[engine].push_back(copy);
  endfunction

  // copy of the window that an engine started or resumed in a cycle, -1 if
  // none was seen
  function automatic int copy_at(input int engine, input longint cycle);
    foreach (copy_cycle[engine][i]) if (copy_cycle[engine][i] == cycle) return copy_id[engine][i];
    return -1;
  endfunction

  function automatic void clear();
    for (int s = 0; s < Streams; s++) begin
      deadline[s].delete();
      ready_time[s].delete();
      announce_cycle[s].delete();
      stream_beat_cycles[s].delete();
      commit_cycle[s].delete();
      engine_done[s].delete();
      handover[s].delete();
      finish_cycles.delete();
      disable_cycle[s] = 0;
      context_commits[s] = 0;
      save_count[s] = 0;
      preempt_inc_count[s] = 0;
      preempted[s] = 0;
      stop_engine[s] = -1;
      resume_count[s] = 0;
      moved_resume_count[s] = 0;
      engine_log[s] = "";
      restore_open[s] = 0;
      beside_save_open[s] = 0;
      commit_open_kind[s] = -1;
      code_reads[s].delete();
      truncated_windows[s].delete();
      dispatch_cycle[s].delete();
      start_cycle[s].delete();
      held_wseq[s] = -1;
      done_cycle[s].delete();
      dispatched[s].delete();
      enable_cycles[s].delete();
      halt_cycle[s] = -1;
      for (int counter = 0; counter < Counters; counter++) increment_cycle[counter][s].delete();
    end
    edge_accesses.delete();
    input_beat_cycles.delete();
    error_meet_cycle.delete();
    error_meet_sources.delete();
    disable_in_stream = -1;
    disable_in_kind = -1;
    disable_in_aborts = 0;
    disable_in_at_save_end = 0;
    intervals.delete();
    foreach (load_cycles[kind]) load_cycles[kind].delete();
    save_cycles.delete();
    for (int e = 0; e < Engines; e++) begin
      copy_cycle[e].delete();
      copy_id[e].delete();
      iteration_ticks[e].delete();
    end
    flip_request = 0;
    flip_after_handover = 0;
    flip_done = 0;
    flip_note = "";
    flip_cleared = 0;
  endfunction

  // engine events, reported by the testbench from the engine ports
  function automatic void engine_stopped(input int stream, input int engine);
    stop_engine[stream] = engine;
    engine_log[stream]  = {engine_log[stream], $sformatf(" stop@%0d", engine)};
  endfunction

  function automatic void engine_resumed(input int stream, input int engine);
    resume_count[stream]++;
    if (stop_engine[stream] >= 0 && stop_engine[stream] != engine) moved_resume_count[stream]++;
    preempted[stream]  = 0;
    engine_log[stream] = {engine_log[stream], $sformatf(" resume@%0d", engine)};
  endfunction

  function automatic void engine_finished(input int stream, input int engine);
    engine_done[stream].push_back(now());
    finish_cycles.push_back(now());
    engine_log[stream] = {engine_log[stream], $sformatf(" done@%0d", engine)};
  endfunction

  // the shortest span of cycles in which four engines entered DONE
  function automatic longint closest_four();
    longint sorted[$];
    longint best;
    sorted = finish_cycles;
    sorted.sort();
    best = -1;
    for (int i = 0; i + Engines - 1 < sorted.size(); i++)
    if (best < 0 || sorted[i+Engines-1] - sorted[i] < best) best = sorted[i+Engines-1] - sorted[i];
    return best;
  endfunction

  // the most engines that entered DONE in one cycle
  function automatic int most_in_one_cycle();
    int count[longint];
    int most;
    most = 0;
    foreach (finish_cycles[i]) begin
      if (!count.exists(finish_cycles[i])) count[finish_cycles[i]] = 0;
      count[finish_cycles[i]]++;
      if (count[finish_cycles[i]] > most) most = count[finish_cycles[i]];
    end
    return most;
  endfunction

endpackage

// ready times, deadlines and saves at the scheduler's ports
module hb_sched_deadline_trace (
    input logic         clk,
    input logic         rst_n,
    input logic [383:0] cfg_period,
    input logic         win_valid,
    input logic [  3:0] win_stream,
    input logic [ 15:0] win_wseq,
    input logic [  2:0] win_lag,
    input logic         save_done_valid,
    input logic [  3:0] save_done_stream,
    input logic [ 15:0] cnt_preempt_inc,
    input logic [ 15:0] cnt_iter_inc
);
  import hb_trace_pkg::*;

  // The ready time is the announcing cycle less the lag, and the period is
  // the one programmed when the window was announced.
  always @(posedge clk) begin
    if (rst_n) begin
      if (win_valid) begin
        longint ready;
        ready = now() - longint'(win_lag);
        announce_cycle[win_stream][int'(win_wseq)] = now();
        ready_time[win_stream][int'(win_wseq)] = ready;
        deadline[win_stream][int'(win_wseq)] =
            ready + 4 * longint'(cfg_period[PeriodW*win_stream+:PeriodW]);
      end
      if (save_done_valid) begin
        save_count[save_done_stream]++;
        preempted[save_done_stream]  = 1;
        engine_log[save_done_stream] = {engine_log[save_done_stream], " saved"};
      end
      for (int s = 0; s < Streams; s++) if (cnt_preempt_inc[s]) preempt_inc_count[s]++;
      for (int s = 0; s < Streams; s++) begin
        if (cnt_preempt_inc[s]) increment_cycle[CounterPreemptions][s].push_back(now());
        if (cnt_iter_inc[s]) increment_cycle[CounterIterations][s].push_back(now());
      end
    end
  end
endmodule

// commit cycles and context commits at the commit unit's ports
module hb_cmt_trace (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cnt_window_inc,
    input logic [15:0] cnt_miss_inc,
    input logic [15:0] cnt_unconv_inc,
    input logic [15:0] cfg_enabled,
    input logic        ctxc_valid,
    input logic        ctxc_ready,
    input logic [ 3:0] ctxc_stream
);
  import hb_trace_pkg::*;

  int pending_context[Streams];
  logic [Streams-1:0] enabled_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pending_context[s]) pending_context[s] = 0;
      enabled_before = '0;
    end else begin
      if (ctxc_valid && ctxc_ready) pending_context[ctxc_stream]++;
      for (int s = 0; s < Streams; s++) begin
        if (enabled_before[s] && !cfg_enabled[s]) disable_cycle[s] = now();
        if (!enabled_before[s] && cfg_enabled[s]) enable_cycles[s].push_back(now());
      end
      enabled_before = cfg_enabled;
      for (int s = 0; s < Streams; s++) begin
        if (cnt_window_inc[s]) increment_cycle[CounterWindows][s].push_back(now());
        if (cnt_miss_inc[s]) increment_cycle[CounterMisses][s].push_back(now());
        if (cnt_unconv_inc[s]) increment_cycle[CounterUnconverged][s].push_back(now());
      end
      for (int s = 0; s < Streams; s++) begin
        if (!cnt_window_inc[s]) continue;
        commit_cycle[s].push_back(now());
        if (pending_context[s] > 0) begin
          pending_context[s]--;
          context_commits[s]++;
          preempted[s] = 0;
        end else if (engine_done[s].size() != 0) begin
          handover[s].push_back(now() - engine_done[s][$]);
          engine_done[s].delete();
        end
      end
    end
  end
endmodule

// error sources that push in one cycle, at the queues in front of the log
module hb_csr_error_trace #(
    parameter int Sources = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [Sources-1:0] source_valid
);
  import hb_trace_pkg::*;

  always @(posedge clk) begin
    if (rst_n && $countones(source_valid) >= 2) begin
      error_meet_cycle.push_back(now());
      error_meet_sources.push_back(int'(source_valid));
    end
  end
endmodule

// code ring reads at the context manager's code port
module hb_ctx_code_trace (
    input logic       clk,
    input logic       rst_n,
    input logic       code_rd_valid,
    input logic       code_rd_ready,
    input logic [3:0] code_rd_stream,
    input logic       code_rsp_valid,
    input logic       code_rsp_tag_err
);
  import hb_trace_pkg::*;

  int waiting_stream[$];
  int waiting_index [$];

  // Answers come in request order, so each one closes the oldest open read.
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_stream.delete();
      waiting_index.delete();
    end else begin
      if (code_rsp_valid && waiting_stream.size() != 0) begin
        int stream;
        int index;
        stream = waiting_stream.pop_front();
        index = waiting_index.pop_front();
        code_reads[stream][index].answered = now();
        code_reads[stream][index].tag_err = code_rsp_tag_err;
      end
      if (code_rd_valid && code_rd_ready) begin
        code_read_t entry;
        entry = '{now(), -1, 0};
        code_reads[code_rd_stream].push_back(entry);
        waiting_stream.push_back(int'(code_rd_stream));
        waiting_index.push_back(code_reads[code_rd_stream].size() - 1);
      end
    end
  end
endmodule

bind hb_sched hb_sched_deadline_trace u_hb_sched_deadline_trace (.*);
bind hb_ctx hb_ctx_code_trace u_hb_ctx_code_trace (
    .clk             (clk),
    .rst_n           (rst_n),
    .code_rd_valid   (code_rd_valid),
    .code_rd_ready   (code_rd_ready),
    .code_rd_stream  (code_rd_stream),
    .code_rsp_valid  (code_rsp_valid),
    .code_rsp_tag_err(code_rsp_tag_err)
);
bind hb_cmt hb_cmt_trace u_hb_cmt_trace (.*);
bind hb_csr hb_csr_error_trace u_hb_csr_error_trace (
    .clk(clk),
    .rst_n(rst_n),
    .source_valid(u_errlog.errlog_src_valid)
);

// Owner-record fault injection. We flip bit 0 of a stream's record epoch
// while its window is preempted, which the context checker flags, so
// assertions are off until the record is cleared. The record is written
// through an upward reference, so the simulator's second-driver warning is
// expected, and $assertoff gets no scope because the simulator ignores one.
module hb_ctx_owner_flip (
    input logic       clk,
    input logic       rst_n,
    input logic       ctxc_valid,
    input logic       ctxc_ready,
    input logic [3:0] ctxc_stream
);
  import hb_trace_pkg::*;

  localparam int ClearTimeout = 200000;

  bit waiting_clear = 0;
  int waited = 0;
  bit handed = 0;

  // An armed flip at the hand-over lands in the cycle after the commit unit
  // takes the stream's window, before the context manager reads its decision.
  always @(posedge clk) begin
    if (!rst_n || !flip_request) handed = 0;
    else if (flip_after_handover && ctxc_valid && ctxc_ready && int'(ctxc_stream) == flip_stream)
      handed = 1;
  end

  always @(posedge clk) begin
    if (rst_n && flip_request && !flip_done && (!flip_after_handover || handed)) begin
      logic [EpochW-1:0] previous;
      previous = hb_ctx.ctx_owner_epoch_q[flip_stream];
      hb_ctx.ctx_owner_epoch_q[flip_stream][0] <= ~previous[0];
      $assertoff;
      flip_note = $sformatf(
          "owner epoch of stream %0d flipped from %02h at cycle %0d%s, assertions off until the record clears",
          flip_stream,
          previous,
          now(),
          flip_after_handover ? " after its hand-over to the commit unit" : ""
      );
      flip_done = 1;
      flip_request = 0;
      waiting_clear = 1;
      waited = 0;
    end else if (waiting_clear) begin
      waited++;
      if (!hb_ctx.ctx_owner_valid_q[flip_stream] || waited > ClearTimeout) begin
        $asserton;
        waiting_clear = 0;
        flip_cleared  = hb_ctx.ctx_owner_valid_q[flip_stream] ? -1 : now();
      end
    end
  end
endmodule

bind hb_ctx hb_ctx_owner_flip u_hb_ctx_owner_flip (.*);
