// Scheduler view of one engine: the reservation made at dispatch, the owner
// stream, the iterations left in the current leg and the stop, truncate and
// abort requests sent to it. An engine that is being saved can take a second
// reservation, for a window that loads beside the save and owns the engine
// once the save has released it. Every request is decoded from the engine
// state of this cycle, so none reaches an engine that is not running.
module hb_sched_engine (
    input wire clk,
    input wire rst_n,

    // engine status
    input wire [1:0] estate,
    input wire       iter_tick,
    input wire       leg_tick,
    input wire [6:0] leglen,
    input wire       load_abort,

    // reservation at dispatch
    input wire       reserve,
    input wire [3:0] reserve_stream,

    // owner stream status
    input wire [15:0] stream_retire,
    input wire [15:0] stream_late,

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
  reg [1:0] offer_history;
  reg [HB_STREAM_W-1:0] owner_q;
  reg [HB_STREAM_W-1:0] incoming_owner_q;
  reg [HB_LEGLEN_W-1:0] leg_iter;

  wire is_idle = estate == HB_ESTATE_IDLE;
  wire is_running = estate == HB_ESTATE_RUNNING;
  wire is_stopped = estate == HB_ESTATE_STOPPED;
  wire owner_retire = stream_retire[owner_q];
  wire owner_late = stream_late[owner_q];

  // A load abort during a save belongs to the window loading beside it.
  wire incoming_abort = incoming_q && load_abort;
  wire release_engine = reserved_q && ((started && is_idle) || (load_abort && !incoming_q));
  wire hand_over = release_engine && incoming_q && !incoming_abort;

  assign abort_now = reserved_q && is_running && owner_retire && !abort_sent;
  assign trunc_now = reserved_q && is_running && owner_late && !owner_retire && !trunc_sent;
  assign stop_now  = reserved_q && is_running && stop_issue && !stop_sent;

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
      reserved_q <= 1'b1;
      started    <= 1'b0;
      abort_sent <= 1'b0;
      trunc_sent <= 1'b0;
      stop_sent  <= 1'b0;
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
      end
    end
  end

  // Iterations in the current leg. The count restarts when the engine starts
  // or resumes and at every later leg, as the relay's own leg count does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      leg_iter  <= {HB_LEGLEN_W{1'b0}};
    end else begin
      running_q <= is_running;
      if ((is_running && !running_q) || leg_tick) begin
        leg_iter <= {HB_LEGLEN_W{1'b0}};
      end else if (iter_tick) begin
        leg_iter <= leg_iter + 1'b1;
      end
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
      offer_history <= 2'b00;
    end else begin
      offer_history <= {offer_history[0], free || takeable};
    end
  end
  assign running = reserved_q && is_running;
  assign stop_pending = (stop_sent || stop_issue) && is_running;
  assign truncating = trunc_sent || owner_late;
  assign leg_left = (leglen > leg_iter) ? (leglen - leg_iter) : {HB_LEGLEN_W{1'b0}};

endmodule
