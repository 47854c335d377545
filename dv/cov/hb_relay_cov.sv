// Relay cover points: the stop rules at each scan and how windows end
module hb_relay_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        rly_start,
    input logic        rly_resume,
    input logic        rly_stop_req,
    input logic        rly_trunc_req,
    input logic        rly_abort_req,
    input logic [ 1:0] rly_state,
    input logic [23:0] rly_result,
    input logic [ 7:0] rly_cap,
    input logic [ 2:0] rly_solutions,
    input logic        scan_done,
    input logic        rule_zero,
    input logic        rule_clean,
    input logic        rule_enough,
    input logic        rule_fewer,
    input logic        cap_hit,
    input logic        leg_length_hit,
    input logic        pass_end
);

  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRunning = 2'd1;
  localparam logic [1:0] StateDone = 2'd2;
  localparam logic [1:0] StateStopped = 2'd3;

  localparam int IterLsb = 0;
  localparam int IterW = 8;
  localparam int SolLsb = 13;
  localparam int SolW = 3;
  localparam int UnconvBit = 16;
  localparam int ZeroBit = 17;
  localparam int IntegrityBit = 18;
  localparam int TruncBit = 19;

  typedef enum int {
    ScanZero,
    ScanSolutionsReached,
    ScanSolutionEndsLeg,
    ScanFewerUnsatisfied,
    ScanNoBetter
  } scan_rule_e;

  typedef enum int {
    PassCap,
    PassLegLength,
    PassContinue
  } pass_rule_e;

  typedef enum int {
    EndZero,
    EndSolutionsReached,
    EndCapConverged,
    EndCapUnconverged,
    EndTruncConverged,
    EndTruncUnconverged,
    EndIntegrity,
    EndStopped,
    EndAborted,
    EndOther
  } window_end_e;

  typedef enum int {
    RequestNone,
    RequestStop,
    RequestTrunc,
    RequestAbort
  } request_e;

  scan_rule_e scan_rule;
  pass_rule_e pass_rule;
  window_end_e window_end;
  request_e request;

  covergroup cg_relay_scan;
    cp_rule: coverpoint scan_rule {
      bins zero_exit = {ScanZero};
      bins solutions_reached = {ScanSolutionsReached};
      bins solution_ends_leg = {ScanSolutionEndsLeg};
      bins fewer_unsatisfied = {ScanFewerUnsatisfied};
      bins no_better = {ScanNoBetter};
    }
  endgroup

  covergroup cg_relay_pass;
    cp_rule: coverpoint pass_rule {
      bins cap = {PassCap};
      bins leg_length = {PassLegLength};
      bins next_iteration = {PassContinue};
    }
  endgroup

  covergroup cg_relay_end;
    cp_end: coverpoint window_end {
      bins zero_exit = {EndZero};
      bins solutions_reached = {EndSolutionsReached};
      bins cap_converged = {EndCapConverged};
      bins cap_unconverged = {EndCapUnconverged};
      bins truncated_converged = {EndTruncConverged};
      bins truncated_unconverged = {EndTruncUnconverged};
      bins integrity = {EndIntegrity};
      bins stopped = {EndStopped};
      bins aborted = {EndAborted};
    }
    cp_request: coverpoint request {
      bins none = {RequestNone};
      bins stop = {RequestStop};
      bins truncate = {RequestTrunc};
      bins abort = {RequestAbort};
    }
  endgroup

  // a stop request that the window's own end overtakes
  covergroup cg_relay_request_met;
    cp_end: coverpoint window_end {
      bins zero_exit = {EndZero};
      bins solutions_reached = {EndSolutionsReached};
      bins cap_converged = {EndCapConverged};
      bins cap_unconverged = {EndCapUnconverged};
    }
  endgroup

  cg_relay_scan cov_scan = new();
  cg_relay_pass cov_pass = new();
  cg_relay_end cov_end = new();
  cg_relay_request_met cov_request_met = new();

  logic [1:0] state_q;
  request_e request_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= StateIdle;
      request_seen <= RequestNone;
    end else begin
      state_q <= rly_state;

      // scans
      if (scan_done) begin
        if (rule_zero) scan_rule = ScanZero;
        else if (rule_clean && rule_enough) scan_rule = ScanSolutionsReached;
        else if (rule_clean) scan_rule = ScanSolutionEndsLeg;
        else if (rule_fewer) scan_rule = ScanFewerUnsatisfied;
        else scan_rule = ScanNoBetter;
        cov_scan.sample();
      end

      // decision passes
      if (pass_end) begin
        pass_rule = cap_hit ? PassCap : leg_length_hit ? PassLegLength : PassContinue;
        cov_pass.sample();
      end

      // requests while running, the strongest kept
      if (rly_start || rly_resume) request_seen <= RequestNone;
      else if (rly_abort_req) request_seen <= RequestAbort;
      else if (rly_trunc_req && request_seen != RequestAbort) request_seen <= RequestTrunc;
      else if (rly_stop_req && request_seen == RequestNone) request_seen <= RequestStop;

      // window end, seen in the first cycle out of RUNNING
      if (state_q == StateRunning && rly_state != StateRunning) begin
        request = request_seen;
        case (rly_state)
          StateStopped: window_end = EndStopped;
          StateIdle: window_end = EndAborted;
          StateDone: begin
            if (rly_result[IntegrityBit]) window_end = EndIntegrity;
            else if (rly_result[TruncBit])
              window_end = rly_result[UnconvBit] ? EndTruncUnconverged : EndTruncConverged;
            else if (rly_result[ZeroBit]) window_end = EndZero;
            else if (rly_result[SolLsb+:SolW] >= rly_solutions) window_end = EndSolutionsReached;
            else if (rly_result[IterLsb+:IterW] >= rly_cap)
              window_end = rly_result[UnconvBit] ? EndCapUnconverged : EndCapConverged;
            else window_end = EndOther;
          end
          default: window_end = EndOther;
        endcase
        cov_end.sample();
        if (request == RequestStop && rly_state == StateDone) cov_request_met.sample();
      end
    end
  end

endmodule
