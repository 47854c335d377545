// Dispatch offer of the scheduler. The tournament's pick is two cycles old, so
// a stream that has since become a candidate or moved up a class is compared
// with it on the present keys. The pick is offered while no such stream
// outranks it, and a lone stream that does is offered in its place. The offer
// goes to the lowest idle engine, or for a new window to the lowest engine
// being saved with nothing loading beside it, and it is registered and held
// until the context manager takes it. The stream and engine enables are
// one-hot and decided per stream, so no stream number is encoded and decoded
// on the way to the head registers.
module hb_sched_offer #(
    parameter integer STREAMS   = 16,
    parameter integer STREAM_W  = 4,
    parameter integer ENGINES   = 4,
    parameter integer ENGINE_W  = 2,
    parameter integer CLASS_W   = 2,
    parameter integer DEFICIT_W = 12,
    parameter integer SLACK_W   = 26,
    parameter integer WSEQ_W    = 16,
    parameter integer ROUNDS    = 8
) (
    input wire clk,
    input wire rst_n,

    // candidates
    input wire [          STREAMS-1:0] cand,
    input wire [  STREAMS*CLASS_W-1:0] cand_class,
    input wire [STREAMS*DEFICIT_W-1:0] cand_deficit,
    input wire [  STREAMS*SLACK_W-1:0] cand_slack,
    input wire [          STREAMS-1:0] head_preempted,
    input wire [   STREAMS*WSEQ_W-1:0] head_wseq,
    input wire [   STREAMS*ROUNDS-1:0] head_erase,
    input wire [          STREAMS-1:0] head_arriving,
    input wire                         replenish,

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
    output wire [ STREAMS-1:0] dispatch,
    output wire [ ENGINES-1:0] reserve,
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

  // pick on the present keys
  wire    [  STREAMS-1:0] pick_hot = {{(STREAMS - 1) {1'b0}}, 1'b1} << pick_stream;
  wire    [DEFICIT_W-1:0] deficit_now = cand_deficit[pick_stream*DEFICIT_W+:DEFICIT_W];
  wire    [  SLACK_W-1:0] slack_now = cand_slack[pick_stream*SLACK_W+:SLACK_W];
  wire                    preempted_pick = head_preempted[pick_stream];
  reg     [  CLASS_W-1:0] class_now;
  reg                     cand_pick;
  integer                 p;

  // The class and the candidate flag arrive late, so they are selected with
  // the registered pick as an AND-OR rather than a mux tree.
  always @(*) begin
    class_now = {CLASS_W{1'b0}};
    cand_pick = 1'b0;
    for (p = 0; p < STREAMS; p = p + 1) begin
      class_now = class_now | ({CLASS_W{pick_hot[p]}} & cand_class[p*CLASS_W+:CLASS_W]);
      cand_pick = cand_pick | (pick_hot[p] & cand[p]);
    end
  end

  // A stream that became a candidate or moved up a class in this cycle or the
  // last one is not yet in the pick. It is compared with the pick on the
  // tournament's keys of this cycle (class, then the order key of debt and
  // slack, then the lower stream). One such stream that outranks the pick
  // ranks above every other candidate, so it is offered in the pick's place,
  // and a train of arrivals a cycle or two apart cannot keep the engines
  // idle. Two or more of them hold the offer until the tournament has seen
  // them. We do not wait for top-ups, since they come in every cycle while
  // every stream is in debt.
  //
  // The debt key is the negated deficit of a stream in debt and zero
  // otherwise (an eligible stream has credit, so it is never in debt). We
  // therefore order the debts on the deficit registers themselves, and two
  // deficits below zero order their debts the other way round, on their low
  // bits alone. Everything below the class then comes from registers.
  reg     [        STREAMS-1:0] cand_q;
  reg     [STREAMS*CLASS_W-1:0] class_q;
  reg     [        STREAMS-1:0] rise;
  reg     [        STREAMS-1:0] rise_q;
  reg     [        STREAMS-1:0] order_below;
  reg     [        STREAMS-1:0] outranks;
  reg                           in_debt;
  reg                           debt_less;
  reg                           debt_same;
  reg                           slack_less;
  integer                       s;

  wire                          pick_in_debt = deficit_now[DEFICIT_W-1];

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      in_debt = cand_deficit[s*DEFICIT_W+DEFICIT_W-1];
      debt_less = in_debt ? (pick_in_debt &&
          (cand_deficit[s*DEFICIT_W+:DEFICIT_W-1] > deficit_now[DEFICIT_W-2:0])) : pick_in_debt;
      debt_same = in_debt ? (pick_in_debt &&
          (cand_deficit[s*DEFICIT_W+:DEFICIT_W-1] == deficit_now[DEFICIT_W-2:0])) : !pick_in_debt;
      slack_less = (cand_slack[s*SLACK_W+:SLACK_W] < slack_now) ||
          ((cand_slack[s*SLACK_W+:SLACK_W] == slack_now) && (s[STREAM_W-1:0] < pick_stream));
      order_below[s] = debt_less || (debt_same && slack_less);

      rise[s] = cand[s] &&
          (!cand_q[s] || (cand_class[s*CLASS_W+:CLASS_W] > class_q[s*CLASS_W+:CLASS_W]));
      outranks[s] = cand[s] && (rise[s] || rise_q[s]) &&
          ((cand_class[s*CLASS_W+:CLASS_W] > class_now) ||
           ((cand_class[s*CLASS_W+:CLASS_W] == class_now) && order_below[s]));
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

  // lone arrival above the pick. Whether two or more streams outrank the
  // pick is found by a tree of (any, two or more) pairs, so the candidate
  // bits, which arrive late, pass a few levels rather than a sixteen-input
  // compare for each stream.
  reg     [STREAMS-1:0] lone;
  reg     [STREAMS-1:0] tree_any;
  reg     [STREAMS-1:0] tree_many;
  reg                   many;
  integer               a;
  integer               width;

  always @(*) begin
    tree_any  = outranks;
    tree_many = {STREAMS{1'b0}};
    for (width = STREAMS / 2; width >= 1; width = width / 2) begin
      for (a = 0; a < width; a = a + 1) begin
        tree_many[a] = tree_many[2*a] || tree_many[2*a+1] ||
            (tree_any[2*a] && tree_any[2*a+1]);
        tree_any[a] = tree_any[2*a] || tree_any[2*a+1];
      end
    end
    many = tree_many[0];
    for (a = 0; a < STREAMS; a = a + 1) begin
      lone[a] = outranks[a] && !many;
    end
  end

  wire                   arrival_none = outranks == {STREAMS{1'b0}};

  // Engine choice. A resume waits for an idle engine, because its restore
  // cannot start before the release, so the lowest idle engine and the lowest
  // one being saved are found apart and the head's own preempted flag picks
  // between them.
  reg     [ ENGINES-1:0] free_first;
  reg     [ ENGINES-1:0] take_first;
  reg     [ENGINE_W-1:0] free_low;
  reg     [ENGINE_W-1:0] take_low;
  integer                e;

  always @(*) begin
    free_first = {ENGINES{1'b0}};
    take_first = {ENGINES{1'b0}};
    free_low   = {ENGINE_W{1'b0}};
    take_low   = {ENGINE_W{1'b0}};
    for (e = ENGINES - 1; e >= 0; e = e - 1) begin
      if (eng_free[e]) begin
        free_first = {{(ENGINES - 1) {1'b0}}, 1'b1} << e;
        free_low   = e[ENGINE_W-1:0];
      end
      if (eng_takeable[e]) begin
        take_first = {{(ENGINES - 1) {1'b0}}, 1'b1} << e;
        take_low   = e[ENGINE_W-1:0];
      end
    end
  end

  wire free_any = |eng_free;
  wire take_any = |eng_takeable;

  // A new head, a finished save or a top-up reaches the candidates one or two
  // cycles late, so an engine that went free in the last two cycles does not
  // take the older pick. One free for longer may, or a run of arrivals could
  // keep every engine idle.
  wire arrival_near = (|head_arriving) || replenish;
  wire free_settled = |(free_first & eng_settled);
  wire take_settled = |(take_first & eng_settled);

  // engine terms without and with an arrival near
  wire go_resume_quiet = free_any;
  wire go_new_quiet = free_any || take_any;
  wire go_resume_near = free_any && free_settled;
  wire go_new_near = go_resume_near || (!free_any && take_any && take_settled);

  // An offered resume always has an idle engine, so the engine granted with
  // an offer does not depend on the stream and is ready before it.
  wire [ENGINES-1:0] grant_hot = free_any ? free_first : take_first;
  wire [ENGINE_W-1:0] grant = free_any ? free_low : take_low;

  reg offer_valid_q;
  reg [STREAM_W-1:0] offer_stream_q;
  reg [ENGINE_W-1:0] offer_engine_q;
  reg [WSEQ_W-1:0] offer_wseq_q;
  reg [ROUNDS-1:0] offer_erase_q;
  reg offer_resume_q;

  // Per-stream dispatch enables. The arrival term comes from the announcement
  // and engine ports through every stream's queue, so the enables and the
  // fire are built for both of its values and it selects between them last.
  wire offer_open = pick_valid && cand_pick && (class_now >= pick_class) && disp_ready &&
      !offer_valid_q;
  wire pick_go_quiet = arrival_none && (preempted_pick ? go_resume_quiet : go_new_quiet);
  wire pick_go_near = arrival_none && (preempted_pick ? go_resume_near : go_new_near);
  wire [STREAMS-1:0] arrival_go_quiet = lone & ((head_preempted & {STREAMS{go_resume_quiet}}) |
      (~head_preempted & {STREAMS{go_new_quiet}}));
  wire [STREAMS-1:0] arrival_go_near = lone & ((head_preempted & {STREAMS{go_resume_near}}) |
      (~head_preempted & {STREAMS{go_new_near}}));
  wire [STREAMS-1:0] dispatch_quiet = {STREAMS{offer_open}} &
      ((pick_hot & {STREAMS{pick_go_quiet}}) | arrival_go_quiet);
  wire [STREAMS-1:0] dispatch_near = {STREAMS{offer_open}} &
      ((pick_hot & {STREAMS{pick_go_near}}) | arrival_go_near);
  wire fire_quiet = offer_open && (pick_go_quiet || (|arrival_go_quiet));
  wire fire_near = offer_open && (pick_go_near || (|arrival_go_near));
  wire [STREAMS-1:0] dispatch_hot = arrival_near ? dispatch_near : dispatch_quiet;
  wire offer_fire = arrival_near ? fire_near : fire_quiet;
  wire offer_taken = offer_valid_q && disp_ready;

  // Offered stream and head. With an offer at most one stream outranks the
  // pick, so its fields are ORed together and the pick's are added when none
  // does. Without an offer these values are not used.
  reg [STREAM_W-1:0] arrival_stream;
  reg [WSEQ_W-1:0] arrival_wseq;
  reg [ROUNDS-1:0] arrival_erase;
  integer n;

  always @(*) begin
    arrival_stream = {STREAM_W{1'b0}};
    arrival_wseq   = {WSEQ_W{1'b0}};
    arrival_erase  = {ROUNDS{1'b0}};
    for (n = 0; n < STREAMS; n = n + 1) begin
      arrival_stream = arrival_stream | ({STREAM_W{outranks[n]}} & n[STREAM_W-1:0]);
      arrival_wseq   = arrival_wseq | ({WSEQ_W{outranks[n]}} & head_wseq[n*WSEQ_W+:WSEQ_W]);
      arrival_erase  = arrival_erase | ({ROUNDS{outranks[n]}} & head_erase[n*ROUNDS+:ROUNDS]);
    end
  end

  wire [STREAM_W-1:0] next_stream = arrival_stream | ({STREAM_W{arrival_none}} & pick_stream);
  wire [WSEQ_W-1:0] wseq_next = arrival_wseq |
      ({WSEQ_W{arrival_none}} & head_wseq[pick_stream*WSEQ_W+:WSEQ_W]);
  wire [ROUNDS-1:0] erase_next = arrival_erase |
      ({ROUNDS{arrival_none}} & head_erase[pick_stream*ROUNDS+:ROUNDS]);
  wire resume_next = (|(outranks & head_preempted)) || (arrival_none && preempted_pick);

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
      offer_engine_q <= grant;
      offer_wseq_q   <= wseq_next;
      offer_erase_q  <= erase_next;
      offer_resume_q <= resume_next;
    end else if (offer_taken) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign fire = offer_fire;
  assign dispatch = dispatch_hot;
  assign reserve = {ENGINES{offer_fire}} & grant_hot;
  assign stream_next = next_stream;
  assign engine_next = grant;
  assign taken = offer_taken;
  assign offer_valid = offer_valid_q;
  assign offer_stream = offer_stream_q;
  assign offer_engine = offer_engine_q;
  assign offer_wseq = offer_wseq_q;
  assign offer_erase = offer_erase_q;
  assign offer_resume = offer_resume_q;

endmodule
