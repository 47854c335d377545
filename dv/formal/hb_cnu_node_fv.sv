// Formal harness of hb_cnu_node against a reference update
module hb_cnu_node_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        node_load_s0,
    input logic        node_load_s1,
    input logic [63:0] node_v2c,
    input logic        node_syn,
    input logic [ 3:0] node_offset
);

  localparam int EDGES = 8;
  localparam int MSG_W = 8;
  localparam int MAG_MAX = 31;
  localparam int NONE = -1;

  logic [63:0] node_c2v;

  hb_cnu_node u_node (
      .clk         (clk),
      .node_load_s0(node_load_s0),
      .node_load_s1(node_load_s1),
      .node_v2c    (node_v2c),
      .node_syn    (node_syn),
      .node_offset (node_offset),
      .node_c2v    (node_c2v)
  );

  // Gaussian-log correction G(z) = floor(4 ln(1 + exp(-z / 4)) + 1/2)
  function automatic int corr_g(input int z);
    if (z == 0) return 3;
    if (z <= 3) return 2;
    if (z <= 8) return 1;
    return 0;
  endfunction

  // reference check-node update
  function automatic logic [63:0] cnu_reference(input logic [63:0] v2c, input logic syn,
                                                input logic [3:0] offset);
    logic total;
    int min1;
    int min2;
    int first;
    int corr;
    int base;
    int value;
    logic [63:0] c2v;
    total = syn;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      total ^= v2c[MSG_W*edge_index+5];
    end

    // two smallest finite magnitudes, the first at the lowest index
    min1  = NONE;
    first = NONE;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      logic [1:0] exn = v2c[MSG_W*edge_index+6+:2];
      int mag = (exn == 2'b01) ? int'(v2c[MSG_W*edge_index+:5]) : 0;
      if (exn[1] == 1'b0 && (min1 == NONE || mag < min1)) begin
        min1  = mag;
        first = edge_index;
      end
    end
    min2 = NONE;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      logic [1:0] exn = v2c[MSG_W*edge_index+6+:2];
      int mag = (exn == 2'b01) ? int'(v2c[MSG_W*edge_index+:5]) : 0;
      if (exn[1] == 1'b0 && edge_index != first && (min2 == NONE || mag < min2)) min2 = mag;
    end

    corr = (min1 != NONE && min2 != NONE) ? corr_g(min1 + min2) - corr_g(min2 - min1) : 0;

    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      logic sign = total ^ v2c[MSG_W*edge_index+5];
      base = (edge_index == first) ? min2 : min1;
      if (base == NONE) begin
        c2v[MSG_W*edge_index+:MSG_W] = {2'b10, sign, 5'd0};
      end else begin
        value = base + corr - int'(offset);
        if (value < 0) value = 0;
        if (value > MAG_MAX) value = MAG_MAX;
        c2v[MSG_W*edge_index+:MSG_W] = (value == 0) ? 8'd0 : {2'b01, sign, 5'(value)};
      end
    end
    return c2v;
  endfunction

  function automatic logic has_invalid(input logic [63:0] v2c);
    logic found = 1'b0;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      if (v2c[MSG_W*edge_index+6+:2] == 2'b11) found = 1'b1;
    end
    return found;
  endfunction

  // inputs of the last three cycles
  logic [63:0] v2c_d1, v2c_d2, v2c_d3;
  logic syn_d1, syn_d2;
  logic [3:0] offset_d1, offset_d2;
  logic load_s0_d1, load_s0_d2, load_s0_d3;
  logic load_s1_d1, load_s1_d2;
  logic [63:0] c2v_d1;

  always_ff @(posedge clk) begin
    v2c_d1 <= node_v2c;
    v2c_d2 <= v2c_d1;
    v2c_d3 <= v2c_d2;
    syn_d1 <= node_syn;
    syn_d2 <= syn_d1;
    offset_d1 <= node_offset;
    offset_d2 <= offset_d1;
    load_s0_d1 <= node_load_s0;
    load_s0_d2 <= load_s0_d1;
    load_s0_d3 <= load_s0_d2;
    load_s1_d1 <= node_load_s1;
    load_s1_d2 <= load_s1_d1;
    c2v_d1 <= node_c2v;
  end

  // A message that loads both stages back to back, and one that waits a
  // cycle between them. Outputs are undefined for an input with the invalid
  // tag, so the comparison leaves those out.
  logic through_now;
  logic through_held;
  logic first_stage_held;

  assign through_now  = load_s0_d2 && load_s1_d1 && !has_invalid(v2c_d2);
  assign through_held = load_s0_d3 && !load_s0_d2 && load_s1_d1 && !has_invalid(v2c_d3);

  // The proof takes the held case in two steps: the first stage keeps its
  // value without a load, and a fresh value gives the reference result. The
  // simulation compares the held case with the reference directly.
  assign first_stage_held = !load_s0_d2 && load_s1_d2 && load_s1_d1 && (offset_d2 == offset_d1);

  // Cycles since the start, which fill the input history. The node has no
  // reset, so the proof counts from its first state and the simulation from
  // the end of the testbench's reset.
`ifdef FORMAL
  logic [1:0] age = 2'd0;
  always_ff @(posedge clk) if (age != 2'd3) age <= age + 2'd1;
`else
  logic [1:0] age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 2'd0;
    else if (age != 2'd3) age <= age + 2'd1;
  end
`endif

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (age >= 2'd2 && through_now)
      assert (node_c2v == cnu_reference(v2c_d2, syn_d2, offset_d1));
    if (age >= 2'd2 && first_stage_held) assert (node_c2v == c2v_d1);
    if (age >= 2'd1 && !load_s1_d1) assert (node_c2v == c2v_d1);
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking

  a_update :
  assert property (!has_invalid(node_v2c) ##0 node_load_s0 ##1 node_load_s1 |=>
      node_c2v == cnu_reference($past(node_v2c, 2), $past(node_syn, 2), $past(node_offset)));
  a_update_held :
  assert property (!has_invalid(node_v2c) ##0 node_load_s0 ##1 !node_load_s0 ##1 node_load_s1 |=>
      node_c2v == cnu_reference($past(node_v2c, 3), $past(node_syn, 3), $past(node_offset)));
  a_first_stage_held :
  assert property (node_load_s1 && !node_load_s0 ##1 node_load_s1 && $stable(node_offset) |=>
      $stable(node_c2v));
  a_output_held :
  assert property (!node_load_s1 |=> $stable(node_c2v));
`endif

endmodule
