// Dispatch offer of the scheduler. The tournament's pick is two cycles old, so
// a stream that has since become a candidate or moved up a class is compared
// with it on the present keys. The pick is offered while no such stream
// outranks it, and a lone stream that does is offered in its place. The offer
// goes to the lowest idle engine, or for a new window to the lowest engine
// being saved with nothing loading beside it, and it is registered and held
// until the context manager takes it.
module hb_sched_offer #(
    parameter integer STREAMS  = 16,
    parameter integer STREAM_W = 4,
    parameter integer ENGINES  = 4,
    parameter integer ENGINE_W = 2,
    parameter integer CLASS_W  = 2,
    parameter integer WSEQ_W   = 16,
    parameter integer ROUNDS   = 8,
    parameter integer ORDER_W  = 38
) (
    input wire clk,
    input wire rst_n,

    // candidates
    input wire [        STREAMS-1:0] cand,
    input wire [STREAMS*CLASS_W-1:0] cand_class,
    input wire [STREAMS*ORDER_W-1:0] cand_order,
    input wire [        STREAMS-1:0] head_preempted,
    input wire [ STREAMS*WSEQ_W-1:0] head_wseq,
    input wire [ STREAMS*ROUNDS-1:0] head_erase,
    input wire [        STREAMS-1:0] head_arriving,
    input wire                       replenish,

    // tournament pick
    input wire                pick_valid,
    input wire [STREAM_W-1:0] pick_stream,
    input wire [ CLASS_W-1:0] pick_class,

    // engines
    input wire [ENGINES-1:0] eng_free,
    input wire [ENGINES-1:0] eng_takeable,
    input wire [ENGINES-1:0] eng_settled,

    // offer to the context manager
    input  wire                disp_ready,
    output wire                fire,
    output wire [STREAM_W-1:0] stream_next,
    output wire [ENGINE_W-1:0] engine_next,
    output wire                taken,
    output wire                offer_valid,
    output wire [STREAM_W-1:0] offer_stream,
    output wire [ENGINE_W-1:0] offer_engine,
    output wire [  WSEQ_W-1:0] offer_wseq,
    output wire [  ROUNDS-1:0] offer_erase,
    output wire                offer_resume
);

  // A stream that became a candidate or moved up a class in this cycle or the
  // last one is not yet in the pick. It is compared with the pick on the
  // tournament's keys of this cycle (class, then the order key of debt and
  // slack, then the lower stream). One such stream that outranks the pick
  // ranks above every other candidate, so it is offered in the pick's place,
  // and a train of arrivals a cycle or two apart cannot keep the engines
  // idle. Two or more of them hold the offer until the tournament has seen
  // them. We do not wait for top-ups, since they come in every cycle while
  // every stream is in debt.
  reg     [        STREAMS-1:0] cand_q;
  reg     [STREAMS*CLASS_W-1:0] class_q;
  reg     [        STREAMS-1:0] rise;
  reg     [        STREAMS-1:0] rise_q;
  reg     [        STREAMS-1:0] outranks;
  integer                       s;

  wire    [        CLASS_W-1:0] class_now = cand_class[pick_stream*CLASS_W+:CLASS_W];
  wire    [        ORDER_W-1:0] order_now = cand_order[pick_stream*ORDER_W+:ORDER_W];

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      rise[s] = cand[s] &&
          (!cand_q[s] || (cand_class[s*CLASS_W+:CLASS_W] > class_q[s*CLASS_W+:CLASS_W]));
      outranks[s] = cand[s] && (rise[s] || rise_q[s]) &&
          ((cand_class[s*CLASS_W+:CLASS_W] > class_now) ||
           ((cand_class[s*CLASS_W+:CLASS_W] == class_now) &&
            ((cand_order[s*ORDER_W+:ORDER_W] < order_now) ||
             ((cand_order[s*ORDER_W+:ORDER_W] == order_now) && (s[STREAM_W-1:0] < pick_stream)))));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q  <= {STREAMS{1'b0}};
      class_q <= {(STREAMS * CLASS_W) {1'b0}};
      rise_q  <= {STREAMS{1'b0}};
    end else begin
      cand_q  <= cand;
      class_q <= cand_class;
      rise_q  <= rise;
    end
  end

  // lone arrival above the pick
  reg [STREAM_W-1:0] arrival_stream;
  integer a;

  always @(*) begin
    arrival_stream = {STREAM_W{1'b0}};
    for (a = 0; a < STREAMS; a = a + 1) begin
      if (outranks[a]) begin
        arrival_stream = a[STREAM_W-1:0];
      end
    end
  end

  wire arrival_none = outranks == {STREAMS{1'b0}};
  wire arrival_one = !arrival_none && ((outranks & (outranks - 1'b1)) == {STREAMS{1'b0}});
  wire pick_current = arrival_none || arrival_one;
  wire [STREAM_W-1:0] next_stream = arrival_one ? arrival_stream : pick_stream;

  // A resume waits for an idle engine, because its restore cannot start
  // before the release.
  reg [ENGINE_W-1:0] engine_pick;
  integer e;

  wire [ENGINES-1:0] beside = head_preempted[next_stream] ? {ENGINES{1'b0}} : eng_takeable;

  always @(*) begin
    engine_pick = {ENGINE_W{1'b0}};
    for (e = ENGINES - 1; e >= 0; e = e - 1) begin
      if (beside[e]) begin
        engine_pick = e[ENGINE_W-1:0];
      end
    end
    for (e = ENGINES - 1; e >= 0; e = e - 1) begin
      if (eng_free[e]) begin
        engine_pick = e[ENGINE_W-1:0];
      end
    end
  end

  // A new head, a finished save or a top-up reaches the candidates one or two
  // cycles late, so an engine that went free in the last two cycles does not
  // take the older pick. One free for longer may, or a run of arrivals could
  // keep every engine idle.
  wire arrival_hold = ((|head_arriving) || replenish) && !eng_settled[engine_pick];

  reg offer_valid_q;
  reg [STREAM_W-1:0] offer_stream_q;
  reg [ENGINE_W-1:0] offer_engine_q;
  reg [WSEQ_W-1:0] offer_wseq_q;
  reg [ROUNDS-1:0] offer_erase_q;
  reg offer_resume_q;

  wire offer_fire = pick_valid && pick_current && !arrival_hold && cand[pick_stream] &&
      (class_now >= pick_class) && (|(eng_free | beside)) && disp_ready && !offer_valid_q;
  wire offer_taken = offer_valid_q && disp_ready;

  // registered offer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b0;
      offer_stream_q <= {STREAM_W{1'b0}};
      offer_engine_q <= {ENGINE_W{1'b0}};
      offer_wseq_q   <= {WSEQ_W{1'b0}};
      offer_erase_q  <= {ROUNDS{1'b0}};
      offer_resume_q <= 1'b0;
    end else if (offer_fire) begin
      offer_valid_q  <= 1'b1;
      offer_stream_q <= next_stream;
      offer_engine_q <= engine_pick;
      offer_wseq_q   <= head_wseq[next_stream*WSEQ_W+:WSEQ_W];
      offer_erase_q  <= head_erase[next_stream*ROUNDS+:ROUNDS];
      offer_resume_q <= head_preempted[next_stream];
    end else if (offer_taken) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign fire = offer_fire;
  assign stream_next = next_stream;
  assign engine_next = engine_pick;
  assign taken = offer_taken;
  assign offer_valid = offer_valid_q;
  assign offer_stream = offer_stream_q;
  assign offer_engine = offer_engine_q;
  assign offer_wseq = offer_wseq_q;
  assign offer_erase = offer_erase_q;
  assign offer_resume = offer_resume_q;

endmodule
