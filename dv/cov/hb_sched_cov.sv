// Scheduler cover points
module hb_sched_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       disp_valid,
    input logic       disp_ready,
    input logic       disp_resume,
    input logic       trunc_valid,
    input logic       trunc_ready,
    input logic       trunc_saved,
    input logic [7:0] eng_state,
    input logic [3:0] eng_stop_req,
    input logic [3:0] eng_trunc_req,
    input logic [3:0] eng_abort_req,
    input logic [1:0] pick_class,
    input logic       offer_made
);

  localparam int Engines = 4;
  localparam int StateW = 2;
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRunning = 2'd1;
  localparam logic [1:0] StateDone = 2'd2;
  localparam logic [1:0] StateStopped = 2'd3;

  localparam logic [1:0] ClassOther = 2'd0;
  localparam logic [1:0] ClassEligible = 2'd1;
  localparam logic [1:0] ClassUrgent = 2'd2;

  typedef enum int {
    OutcomeStopped,
    OutcomeFinished,
    OutcomeAborted
  } stop_outcome_e;

  typedef enum int {
    TruncRunning,
    TruncWaiting,
    TruncPreempted,
    AbortRunning
  } trunc_kind_e;

  function automatic int unsigned engines_in(input logic [7:0] states, input logic [1:0] state);
    int unsigned count;
    count = 0;
    for (int e = 0; e < Engines; e++) begin
      if (states[e*StateW+:StateW] == state) count++;
    end
    return count;
  endfunction

  logic [1:0] dispatch_class;
  logic dispatch_resume;
  int unsigned idle_engines;
  int unsigned stopped_engines;
  logic stop_outstanding;
  logic [1:0] stop_class;
  stop_outcome_e stop_outcome;
  int unsigned running_engines;
  trunc_kind_e trunc_kind;

  covergroup cg_sched_dispatch;
    cp_class: coverpoint dispatch_class {
      bins urgent = {ClassUrgent};
      bins eligible = {ClassEligible};
      bins other = {ClassOther};
    }
    cp_resume: coverpoint dispatch_resume {
      bins new_window = {1'b0};
      bins resume = {1'b1};
    }
    cp_idle: coverpoint idle_engines {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    cp_stopped: coverpoint stopped_engines {
      bins none = {0};
      bins some = {[1 : 4]};
    }
    cp_stop_outstanding: coverpoint stop_outstanding {
      bins none = {1'b0};
      bins some = {1'b1};
    }
    x_class_resume: cross cp_class, cp_resume;
    x_class_idle: cross cp_class, cp_idle;
    x_class_stopped: cross cp_class, cp_stopped;
    x_class_stop_outstanding: cross cp_class, cp_stop_outstanding;
  endgroup

  covergroup cg_sched_stop;
    cp_class: coverpoint stop_class {
      bins urgent = {ClassUrgent};
      bins eligible = {ClassEligible};
    }
    cp_outcome: coverpoint stop_outcome {
      bins stopped = {OutcomeStopped};
      bins window_ended = {OutcomeFinished};
      bins aborted = {OutcomeAborted};
    }
    cp_running: coverpoint running_engines {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    x_class_outcome: cross cp_class, cp_outcome;
  endgroup

  covergroup cg_sched_trunc;
    cp_kind: coverpoint trunc_kind {
      bins running = {TruncRunning};
      bins never_dispatched = {TruncWaiting};
      bins preempted = {TruncPreempted};
      bins abort_running = {AbortRunning};
    }
  endgroup

  cg_sched_dispatch cov_dispatch = new();
  cg_sched_stop cov_stop = new();
  cg_sched_trunc cov_trunc = new();

  // stop requests not yet answered by the engine, with the class that asked
  logic [Engines-1:0] stop_open;
  logic [1:0] stop_open_class[Engines];
  int unsigned stop_open_running[Engines];
  logic [1:0] offer_class;
  logic [1:0] pick_class_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_open <= {Engines{1'b0}};
    end else begin
      pick_class_q <= pick_class;
      if (offer_made) offer_class <= pick_class;

      // dispatch
      if (disp_valid && disp_ready) begin
        dispatch_class = offer_class;
        dispatch_resume = disp_resume;
        idle_engines = engines_in(eng_state, StateIdle);
        stopped_engines = engines_in(eng_state, StateStopped);
        stop_outstanding = |stop_open;
        cov_dispatch.sample();
      end

      // stop requests and outcomes
      for (int e = 0; e < Engines; e++) begin
        logic [1:0] state;
        state = eng_state[e*StateW+:StateW];
        if (stop_open[e] && state != StateRunning) begin
          stop_class = stop_open_class[e];
          running_engines = stop_open_running[e];
          stop_outcome = (state == StateStopped) ? OutcomeStopped :
              (state == StateDone) ? OutcomeFinished : OutcomeAborted;
          cov_stop.sample();
          stop_open[e] <= 1'b0;
        end
        if (eng_stop_req[e]) begin
          stop_open[e] <= 1'b1;
          stop_open_class[e] <= pick_class_q;
          stop_open_running[e] <= engines_in(eng_state, StateRunning);
        end
      end

      // truncations and aborts
      if (|eng_trunc_req) begin
        trunc_kind = TruncRunning;
        cov_trunc.sample();
      end
      if (|eng_abort_req) begin
        trunc_kind = AbortRunning;
        cov_trunc.sample();
      end
      if (trunc_valid && trunc_ready) begin
        trunc_kind = trunc_saved ? TruncPreempted : TruncWaiting;
        cov_trunc.sample();
      end
    end
  end

endmodule
