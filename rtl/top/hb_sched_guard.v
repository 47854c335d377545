// Truncation points of one stream's head window. Each point is the deadline
// less a guard that depends on the head's state, its rank on the commit lane
// and a second ready window, and each compare is registered for the cycle it
// is used in. A head with a second window also holds the lane's order for
// that window while the head is committed from the lane and until the
// window's own rank has settled.
module hb_sched_guard #(
    parameter integer COST_W = 15,
    parameter integer RANK_W = 5
) (
    input wire clk,
    input wire rst_n,

    // head window
    input wire [COST_W-1:0] slack_short,
    input wire slack_negative,
    input wire head_change,
    input wire second_now,
    input wire [RANK_W-1:0] rank,
    input wire in_wait,
    input wire in_load,
    input wire in_run,
    input wire in_preempt,
    input wire in_save,
    input wire new_load,
    input wire retire,
    input wire promote,

    // dispatch and lane handshakes
    input wire dispatch,
    input wire dispatch_taken,
    input wire trunc_offer,

    output wire run_due,
    output wire engineless_due,
    output wire start_closed,
    output wire abort_load,
    output wire lane_hold
);
  `include "hb_defs.vh"

  localparam integer CostW = COST_W;

  // A second ready window moves every lane point of the head one
  // engine-less commit earlier, because it can be folded only after the head.
  localparam [CostW-1:0] GuardRun = HB_SCHED_GUARD_RUN[CostW-1:0];
  localparam [CostW-1:0] GuardEngineless = HB_SCHED_GUARD_EL[CostW-1:0];
  localparam [CostW-1:0] GuardAbort = HB_SCHED_GUARD_ABORT[CostW-1:0];
  localparam [CostW-1:0] CommitCost = HB_SCHED_COMMIT_COST[CostW-1:0];
  localparam [CostW-1:0] DispatchCut = HB_SCHED_DISPATCH_CUT[CostW-1:0];
  localparam [CostW-1:0] ResumeCut = HB_SCHED_RESUME_CUT[CostW-1:0];
  localparam [CostW-1:0] GuardPair = GuardRun + GuardEngineless;

  wire [CostW-1:0] second_cost = second_now ? CommitCost : {CostW{1'b0}};
  wire [CostW-1:0] rank_cost = CommitCost * {{(CostW - RANK_W) {1'b0}}, rank};

  // A head with a second window is committed from its engine by that
  // window's lane point, which has the head's rank. A new window that still
  // loads is aborted early enough for its engine-less commit, and never
  // before the running point.
  wire [CostW-1:0] engineless_guard = GuardEngineless + rank_cost + second_cost;
  wire [CostW-1:0] run_guard = second_now ? (GuardPair + rank_cost) : GuardRun;
  wire [CostW-1:0] abort_base = GuardAbort + GuardEngineless + rank_cost;
  wire [CostW-1:0] load_guard = second_now ? run_guard :
      ((abort_base > GuardRun) ? abort_base : GuardRun);
  // A head being saved already takes the resume limit. Its start limit is
  // read only once it is preempted, and the register then holds the right
  // guard from that first cycle on.
  wire [CostW-1:0] start_guard = (in_preempt || in_save) ? (run_guard + ResumeCut) :
      (load_guard + DispatchCut);

  // From a rank of 6 a preempted head reaches its lane point before its
  // resume cut, so the start also closes at the lane point. Otherwise the
  // head could be offered an engine and the lane in one cycle.
  reg run_due_q;
  reg load_due_q;
  reg engineless_due_q;
  reg start_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_due_q        <= 1'b0;
      load_due_q       <= 1'b0;
      engineless_due_q <= 1'b0;
      start_closed_q   <= 1'b0;
    end else begin
      run_due_q <= slack_negative || (slack_short <= run_guard);
      load_due_q <= slack_negative || (slack_short <= load_guard);
      engineless_due_q <= slack_negative || (slack_short <= engineless_guard);
      start_closed_q   <= slack_negative || (slack_short < start_guard) ||
          (slack_short <= engineless_guard);
    end
  end

  // The rank of a new head comes from its own deadline only three cycles
  // after the head changes, through the pairwise order and the count, so
  // the lane and the load abort wait for it. Until then the rank is that of
  // the previous head, or of a reset entry.
  localparam integer SettleW = 2;
  localparam [SettleW-1:0] RankSettle = 2'd3;
  reg [SettleW-1:0] rank_settle_q;
  wire rank_settled = rank_settle_q == {SettleW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_settle_q <= {SettleW{1'b0}};
    end else if (head_change) begin
      rank_settle_q <= RankSettle;
    end else if (!rank_settled) begin
      rank_settle_q <= rank_settle_q - 1'b1;
    end
  end

  // The context manager takes a load abort only after the dispatch handshake.
  reg load_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_taken <= 1'b0;
    end else if (dispatch) begin
      load_taken <= 1'b0;
    end else if (dispatch_taken) begin
      load_taken <= 1'b1;
    end
  end

  // The context manager is ready for the next offer up to 7 cycles before the
  // head's commit cycle, and the second window is due on its own rank only 3
  // cycles after it became the head, so the lane is held for it meanwhile.
  // Otherwise a later deadline could take the lane in between.
  reg pair_lane_q;
  reg promoted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_lane_q <= 1'b0;
      promoted_q  <= 1'b0;
    end else begin
      if (head_change) begin
        pair_lane_q <= 1'b0;
        promoted_q  <= promote;
      end else if (trunc_offer && second_now) begin
        pair_lane_q <= 1'b1;
      end
    end
  end

  assign run_due = run_due_q && (in_load || in_run);
  assign engineless_due = engineless_due_q && rank_settled && (in_wait || in_preempt);
  assign start_closed = start_closed_q;
  assign abort_load = load_due_q && rank_settled && new_load && load_taken && !retire;
  assign lane_hold = pair_lane_q || (promoted_q && !rank_settled);

endmodule
