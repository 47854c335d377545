// Formal harness of hb_sched_select
module hb_sched_select_fv (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] cand,
    input logic [ 31:0] cand_class,
    input logic [415:0] cand_slack,
    input logic [191:0] cand_debt
);
  `include "hb_sched_rules.svh"

  localparam int STREAMS = 16;
  localparam int SLACK_W = 26;
  localparam int DEBT_W = 12;
  localparam int LATENCY = 2;

  logic       pick_valid;
  logic [3:0] pick_stream;
  logic [1:0] pick_class;

  hb_sched_select u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .cand       (cand),
      .cand_class (cand_class),
      .cand_slack (cand_slack),
      .cand_debt  (cand_debt),
      .pick_valid (pick_valid),
      .pick_stream(pick_stream),
      .pick_class (pick_class)
  );

  // candidates as the pick saw them
  logic [ 15:0] cand_d1, cand_d2;
  logic [ 31:0] class_d1, class_d2;
  logic [415:0] slack_d1, slack_d2;
  logic [191:0] debt_d1, debt_d2;

  always_ff @(posedge clk) begin
    cand_d1  <= cand;
    cand_d2  <= cand_d1;
    class_d1 <= cand_class;
    class_d2 <= class_d1;
    slack_d1 <= cand_slack;
    slack_d2 <= slack_d1;
    debt_d1  <= cand_debt;
    debt_d2  <= debt_d1;
  end

  function automatic logic goes_first(input logic [31:0] classes, input logic [191:0] debts,
                                      input logic [415:0] slacks, input int stream_a,
                                      input int stream_b);
    return sched_goes_first(
        classes[2*stream_a+:2], debts[DEBT_W*stream_a+:DEBT_W],
        slacks[SLACK_W*stream_a+:SLACK_W], 4'(stream_a), classes[2*stream_b+:2],
        debts[DEBT_W*stream_b+:DEBT_W], slacks[SLACK_W*stream_b+:SLACK_W], 4'(stream_b));
  endfunction

  // no candidate of two cycles ago goes before the pick
  function automatic logic pick_is_first(input logic [15:0] cands, input logic [31:0] classes,
                                         input logic [191:0] debts, input logic [415:0] slacks,
                                         input logic [3:0] stream);
    logic first = cands[stream];
    for (int other = 0; other < STREAMS; other++) begin
      if (cands[other] && other != int'(stream) &&
          goes_first(classes, debts, slacks, other, int'(stream)))
        first = 1'b0;
    end
    return first;
  endfunction

  // cycles since reset, which only this harness has
  logic [1:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 2'd0;
    else if (age != 2'(LATENCY)) age <= age + 2'd1;
  end

  // The scheduler gives classes 0 to 2 only, and a debt only in the lowest
  // class.
  function automatic logic inputs_in_contract(input logic [31:0] classes,
                                              input logic [191:0] debts);
    logic ok = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (classes[2*stream+:2] == 2'd3) ok = 1'b0;
      if (classes[2*stream+:2] != SCHED_CLASS_OTHER && debts[DEBT_W*stream+:DEBT_W] != '0)
        ok = 1'b0;
    end
    return ok;
  endfunction

`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);
  always_comb assume (inputs_in_contract(cand_class, cand_debt));
`endif

  logic settled;
  assign settled = rst_n && (age == 2'(LATENCY));

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (settled && inputs_in_contract(class_d2, debt_d2)) begin
      assert (pick_valid == (cand_d2 != '0));
      if (pick_valid) begin
        assert (pick_class == class_d2[2*pick_stream+:2]);
        assert (pick_is_first(cand_d2, class_d2, debt_d2, slack_d2, pick_stream));
      end
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  m_inputs_in_contract :
  assume property (inputs_in_contract(cand_class, cand_debt));
  a_pick_when_any :
  assert property (settled |-> pick_valid == ($past(cand, LATENCY) != '0));
  a_pick_class :
  assert property (settled && pick_valid |->
      pick_class == $past(cand_class, LATENCY)[2*pick_stream+:2]);
  a_pick_first :
  assert property (settled && pick_valid |-> pick_is_first(
      $past(cand, LATENCY), $past(cand_class, LATENCY), $past(cand_debt, LATENCY),
      $past(cand_slack, LATENCY), pick_stream));
`endif

endmodule
