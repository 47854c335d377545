// Scheduler view of one engine: the reservation made at dispatch, the owner
// stream, the iterations left in the current leg and the stop, truncate,
// abort and load-abort requests sent for it. An engine that is being saved
// can take a second reservation, for a window that loads beside the save and
// owns the engine once the save has released it. Every engine request is
// decoded from the engine state of this cycle, so none reaches an engine that
// is not running.
module hb_sched_engine #(
    parameter integer STREAMS = 16,
    parameter integer TIME_W  = 32,
    parameter integer RANK_W  = 5
) (
    input wire clk,
    input wire rst_n,

    // time and engine status
    input wire [31:0] now,
    input wire [ 1:0] estate,
    input wire        iter_tick,
    input wire        leg_tick,
    input wire [ 6:0] leglen,
    input wire        load_abort,

    // reservation at dispatch
    input wire       reserve,
    input wire [3:0] reserve_stream,

    // owner stream status
    input wire [       STREAMS-1:0] stream_retire,
    input wire [       STREAMS-1:0] stream_run_due,
    input wire [       STREAMS-1:0] stream_abort_load,
    input wire [STREAMS*TIME_W-1:0] stream_deadline,
    input wire [STREAMS*RANK_W-1:0] stream_rank,
    input wire [       STREAMS-1:0] stream_second,

    // stop request
    input wire stop_issue,

    output wire       reserved,
    output wire       held,
    output wire [3:0] owner,
    output wire       incoming,
    output wire [3:0] incoming_owner,
    output wire       free,
    output wire       takeable,
    output wire       settled,
    output wire       running,
    output wire       abort_now,
    output wire       trunc_now,
    output wire       stop_now,
    output wire       stop_pending,
    output wire       truncating,
    output wire       stop_closed,
    output wire       stop_drop,
    output wire       load_abort_req,
    output wire [6:0] leg_left
);
  `include "hb_defs.vh"

  reg reserved_q;
  reg started;
  reg abort_sent;
  reg trunc_sent;
  reg stop_sent;
  reg running_q;
  reg incoming_q;
  localparam integer HistoryW = 2;
  reg [HistoryW-1:0] offer_history;
  reg [HB_STREAM_W-1:0] owner_q;
  reg [HB_STREAM_W-1:0] incoming_owner_q;
  reg [HB_LEGLEN_W-1:0] leg_iter;

  wire is_idle = estate == HB_ESTATE_IDLE;
  wire is_running = estate == HB_ESTATE_RUNNING;
  wire is_stopped = estate == HB_ESTATE_STOPPED;
  wire owner_retire = stream_retire[owner_q];
  wire owner_run_due = stream_run_due[owner_q];
  reg stop_closed_q;
  reg land_settle;
  wire stop_barred;

  // A load abort during a save belongs to the window loading beside it.
  wire incoming_abort = incoming_q && load_abort;
  wire release_engine = reserved_q && ((started && is_idle) || (load_abort && !incoming_q));
  wire hand_over = release_engine && incoming_q && !incoming_abort;

  // A stop still outstanding at its cut-off is dropped and becomes a
  // truncation, and no new one goes out past the cut-off.
  wire trunc_due = owner_run_due || (stop_sent && stop_closed_q);

  assign abort_now = reserved_q && is_running && owner_retire && !abort_sent;
  assign trunc_now = reserved_q && is_running && trunc_due && !owner_retire && !trunc_sent;
  assign stop_now  = reserved_q && is_running && stop_issue && !stop_sent && !stop_barred;

  // reservation and requests sent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q       <= 1'b0;
      started          <= 1'b0;
      abort_sent       <= 1'b0;
      trunc_sent       <= 1'b0;
      stop_sent        <= 1'b0;
      incoming_q       <= 1'b0;
      owner_q          <= {HB_STREAM_W{1'b0}};
      incoming_owner_q <= {HB_STREAM_W{1'b0}};
    end else if (reserve && reserved_q && !release_engine) begin
      incoming_q       <= 1'b1;
      incoming_owner_q <= reserve_stream;
    end else if (reserve) begin
      // An engine is free only with no window incoming or with the incoming
      // load aborted in this cycle, so a new reservation leaves none behind.
      reserved_q <= 1'b1;
      started    <= 1'b0;
      abort_sent <= 1'b0;
      trunc_sent <= 1'b0;
      stop_sent  <= 1'b0;
      incoming_q <= 1'b0;
      owner_q    <= reserve_stream;
    end else if (hand_over) begin
      started    <= 1'b0;
      abort_sent <= 1'b0;
      trunc_sent <= 1'b0;
      stop_sent  <= 1'b0;
      incoming_q <= 1'b0;
      owner_q    <= incoming_owner_q;
    end else if (release_engine) begin
      reserved_q <= 1'b0;
      started    <= 1'b0;
      abort_sent <= 1'b0;
      trunc_sent <= 1'b0;
      stop_sent  <= 1'b0;
      incoming_q <= 1'b0;
    end else begin
      if (incoming_abort) begin
        incoming_q <= 1'b0;
      end
      if (reserved_q && !is_idle) begin
        started <= 1'b1;
      end
      if (abort_now) begin
        abort_sent <= 1'b1;
      end
      if (trunc_now) begin
        trunc_sent <= 1'b1;
      end
      if (stop_now) begin
        stop_sent <= 1'b1;
      end else if (trunc_now) begin
        stop_sent <= 1'b0;
      end
    end
  end

  // Iterations in the current leg. The count restarts when the engine starts
  // or resumes and at every later leg, as the relay's own leg count does.
  wire leg_start = (is_running && !running_q) || leg_tick;

  assign stop_barred = stop_closed_q || leg_start || land_settle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      leg_iter  <= {HB_LEGLEN_W{1'b0}};
    end else begin
      running_q <= is_running;
      if (leg_start) begin
        leg_iter <= {HB_LEGLEN_W{1'b0}};
      end else if (iter_tick) begin
        leg_iter <= leg_iter + 1'b1;
      end
    end
  end

  // Stop cut-off. A stop lands at the latest at the end of the current leg,
  // with a whole iteration counted for the one in progress, and the scan, the
  // save at its bound and the commit from the context at its engine-less
  // point must still fit before the deadline. The landing moves only at a
  // tick, so we take its margin to the deadline there and hold it.
  localparam integer LandW = 14;
  localparam integer MarginW = 16;
  localparam [LandW-1:0] IterCost = HB_ITER_COST[LandW-1:0];
  localparam [LandW-1:0] LegCost = HB_LEG_COST[LandW-1:0];
  localparam [MarginW-1:0] StopGuard = HB_SCHED_STOP_GUARD[MarginW-1:0] +
      HB_SCHED_GUARD_EL[MarginW-1:0];
  localparam [MarginW-1:0] CommitCost = HB_SCHED_COMMIT_COST[MarginW-1:0];

  wire [HB_LEGLEN_W-1:0] leg_done = leg_iter + 1'b1;
  wire [HB_LEGLEN_W-1:0] leg_rest = (leglen > leg_done) ? (leglen - leg_done) : {HB_LEGLEN_W{1'b0}};
  wire [LandW-1:0] leg_span = LegCost + {{(LandW - HB_LEGLEN_W) {1'b0}}, leglen} * IterCost;
  wire [LandW-1:0] rest_span = {{(LandW - HB_LEGLEN_W) {1'b0}}, leg_rest} * IterCost;

  // We build the margin for both landings and let leg_start pick one at the
  // flops. The engine state arrives late from the engines, so it must not
  // start the subtract and saturate chain.
  wire [HB_TIME_W-1:0] owner_slack = stream_deadline[owner_q*HB_TIME_W+:HB_TIME_W] - now;
  wire [HB_TIME_W-1:0] leg_margin_full = owner_slack - {{(HB_TIME_W - LandW) {1'b0}}, leg_span};
  wire [HB_TIME_W-1:0] rest_margin_full = owner_slack - {{(HB_TIME_W - LandW) {1'b0}}, rest_span};
  wire leg_margin_negative = leg_margin_full[HB_TIME_W-1];
  wire rest_margin_negative = rest_margin_full[HB_TIME_W-1];
  wire [MarginW-1:0] leg_margin =
      (leg_margin_full[HB_TIME_W-1:MarginW] != {(HB_TIME_W - MarginW) {1'b0}}) ?
      {MarginW{1'b1}} : leg_margin_full[MarginW-1:0];
  wire [MarginW-1:0] rest_margin =
      (rest_margin_full[HB_TIME_W-1:MarginW] != {(HB_TIME_W - MarginW) {1'b0}}) ?
      {MarginW{1'b1}} : rest_margin_full[MarginW-1:0];

  wire [RANK_W:0] owner_weight =
      {1'b0, stream_rank[owner_q*RANK_W+:RANK_W]} +
      {{RANK_W{1'b0}}, stream_second[owner_q]};

  reg margin_negative_q;
  reg [MarginW-1:0] margin_q;
  reg [MarginW-1:0] stop_guard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_negative_q <= 1'b0;
      margin_q          <= {MarginW{1'b0}};
    end else if (leg_start) begin
      margin_negative_q <= leg_margin_negative;
      margin_q          <= leg_margin;
    end else if (iter_tick) begin
      margin_negative_q <= rest_margin_negative;
      margin_q          <= rest_margin;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_guard_q  <= {MarginW{1'b0}};
      stop_closed_q <= 1'b0;
    end else begin
      stop_guard_q  <= StopGuard + CommitCost * {{(MarginW - RANK_W - 1) {1'b0}}, owner_weight};
      stop_closed_q <= margin_negative_q || (margin_q < stop_guard_q);
    end
  end

  // A new leg moves the landing a whole leg on, and the compare follows two
  // cycles later, so no stop is asked for meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_settle <= 1'b0;
    end else begin
      land_settle <= leg_start;
    end
  end

  // An engine that has gone idle after its window counts as free in that same
  // cycle, although its reservation clears only at the next edge. Otherwise the
  // stop count sees one engine too few for a cycle.
  assign reserved = reserved_q;
  assign held = reserved_q && !(release_engine && !hand_over);
  assign owner = owner_q;
  assign incoming = incoming_q;
  assign incoming_owner = incoming_owner_q;
  assign free = is_idle && (!reserved_q || (release_engine && !hand_over));
  assign takeable = reserved_q && is_stopped && !incoming_q;
  assign settled = (free || takeable) && (&offer_history);

  // offerable for two cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_history <= {HistoryW{1'b0}};
    end else begin
      offer_history <= {offer_history[HistoryW-2:0], free || takeable};
    end
  end
  assign running = reserved_q && is_running;
  assign stop_pending = (stop_sent || stop_now) && is_running && !trunc_now;
  assign stop_closed = stop_barred;
  assign stop_drop = trunc_now && stop_sent;
  assign truncating = trunc_sent || owner_run_due;

  // Load abort for a new window past its truncation point, held until the
  // context manager answers. It falls when the engine starts, because the
  // start wins and the window is then truncated as a running one. The
  // stream's point can move back when its rank falls, so the request is
  // latched rather than taken from the point each cycle.
  wire owner_loading = reserved_q && !incoming_q && !started && is_idle;
  wire load_pending = owner_loading || incoming_q;
  wire load_abort_raise = (owner_loading && stream_abort_load[owner_q]) ||
      (incoming_q && stream_abort_load[incoming_owner_q]);
  reg load_abort_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_abort_held <= 1'b0;
    end else begin
      load_abort_held <= load_abort_req && !load_abort;
    end
  end

  assign load_abort_req = load_pending && (load_abort_raise || load_abort_held);
  assign leg_left = (leglen > leg_iter) ? (leglen - leg_iter) : {HB_LEGLEN_W{1'b0}};

endmodule
