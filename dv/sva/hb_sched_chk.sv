// Assertions bound into hb_sched
module hb_sched_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] cfg_enabled,
    input logic [ 15:0] cfg_enable_pulse,
    input logic [ 15:0] cfg_disable_pulse,
    input logic         win_valid,
    input logic [  3:0] win_stream,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  3:0] disp_stream,
    input logic [  1:0] disp_engine,
    input logic [ 15:0] disp_wseq,
    input logic [  7:0] disp_erase,
    input logic         disp_resume,
    input logic [  7:0] eng_state,
    input logic [  3:0] eng_stop_req,
    input logic [  3:0] eng_trunc_req,
    input logic [  3:0] eng_abort_req,
    input logic [  3:0] ctx_load_abort,
    input logic [ 15:0] sched_halt_set,
    input logic         cmt_done_valid,
    input logic [  3:0] cmt_done_stream,
    input logic [ 15:0] cnt_preempt_inc,
    input logic [  3:0] eng_reserved,
    input logic [ 15:0] eng_owner,
    input logic [ 15:0] sched_in_flight,
    input logic [ 15:0] sched_stalled,
    input logic [ 15:0] sched_queue_full,
    input logic [ 15:0] sched_cand,
    input logic [511:0] sched_head_deadline,
    input logic         offer_fire,
    input logic [  3:0] sel_stream_s2
);

  localparam int Engines = 4;
  localparam logic [1:0] EngineIdle = 2'd0;
  localparam logic [1:0] EngineRunning = 2'd1;

  logic shared_stream;
  logic dispatch_stream_busy;
  logic engine_unreserved_busy;

  // two reserved engines never hold one stream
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

  // dispatch handshake
  a_dispatch_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> eng_state[disp_engine*2+:2] == EngineIdle)
  else $error("%m: dispatch to an engine that is not idle");

  a_dispatch_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=> disp_valid)
  else $error("%m: dispatch withdrawn before it was taken");

  // verilog_format: off
  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=> $stable({disp_stream, disp_engine, disp_wseq, disp_erase}))
  else $error("%m: dispatch payload changed while waiting");
  // verilog_format: on

  a_dispatch_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> eng_reserved[disp_engine] && eng_owner[disp_engine*4+:4] == disp_stream)
  else $error("%m: dispatched engine is not reserved for the stream");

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

  a_load_abort_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_load_abort & ~eng_reserved) == 4'b0)
  else $error("%m: load abort for an engine that is not reserved");

  a_abort_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_abort_req[0] -> eng_state[1:0] == EngineRunning) &&
      (eng_abort_req[1] -> eng_state[3:2] == EngineRunning) &&
      (eng_abort_req[2] -> eng_state[5:4] == EngineRunning) &&
      (eng_abort_req[3] -> eng_state[7:6] == EngineRunning))
  else $error("%m: abort request to an engine that is not running");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_abort_req & $past(
      eng_abort_req
  )) == 4'b0)
  else $error("%m: abort request longer than one cycle");

  // earliest deadline first, lowest stream on ties
  logic passed_over;

  always_comb begin
    logic [31:0] lead;
    passed_over = 1'b0;
    for (int s = 0; s < 16; s++) begin
      lead = sched_head_deadline[sel_stream_s2*32+:32] - sched_head_deadline[s*32+:32];
      if (offer_fire && sched_cand[s] && (s != int'(sel_stream_s2)) &&
          ((!lead[31] && (lead != 32'd0)) || ((lead == 32'd0) && (s < int'(sel_stream_s2))))) begin
        passed_over = 1'b1;
      end
    end
  end

  a_dispatch_earliest :
  assert property (@(posedge clk) disable iff (!rst_n) !passed_over)
  else $error("%m: a waiting window with an earlier deadline was passed over");

  // a halted stream is not dispatched again until it is enabled
  logic [15:0] halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) halted <= 16'd0;
    else halted <= (halted | sched_halt_set) & ~cfg_enable_pulse;
  end

  a_halted_not_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire |-> !halted[sel_stream_s2] && !sched_halt_set[sel_stream_s2])
  else $error("%m: dispatch of a halted stream");

  // preemption, truncation and resume are not built
  a_reserved_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disp_resume && eng_stop_req == 4'b0 && eng_trunc_req == 4'b0 && cnt_preempt_inc == 16'b0)
  else $error("%m: reserved output driven");

endmodule

bind hb_sched hb_sched_chk u_hb_sched_chk (.*);
