// Formal harness of hb_prior_conv over every binary32 input
module hb_prior_conv_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        conv_in_valid,
    input logic [31:0] conv_in_bits
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_prior_thresholds.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LATENCY = 3;
  // Values are compared exactly as integers in units of 2^-150, the
  // spacing of the smallest binary32 subnormal below 2^-126.
  localparam int FIXED_W = 152;

  logic       conv_out_valid;
  logic       conv_out_invalid;
  logic [8:0] conv_out_prior;

  hb_prior_conv u_conv (
      .clk             (clk),
      .rst_n           (rst_n),
      .conv_in_valid   (conv_in_valid),
      .conv_in_bits    (conv_in_bits),
      .conv_out_valid  (conv_out_valid),
      .conv_out_invalid(conv_out_invalid),
      .conv_out_prior  (conv_out_prior)
  );

  // exact value of a non-negative finite binary32 pattern
  function automatic logic [FIXED_W-1:0] fixed_value(input logic [30:0] magnitude);
    logic [7:0] exponent = magnitude[30:23];
    logic [22:0] fraction = magnitude[22:0];
    if (exponent == 8'd0) return FIXED_W'(fraction) << 1;
    return FIXED_W'({1'b1, fraction}) << exponent;
  endfunction

  // The reference takes the generated thresholds as given, and the random run
  // checks them against the logarithm.
  typedef logic [FIXED_W-1:0] threshold_values_t[HB_PRIOR_THRESHOLDS];

  function automatic threshold_values_t threshold_values();
    threshold_values_t values;
    for (int index = 0; index < HB_PRIOR_THRESHOLDS; index++)
      values[index] = fixed_value(HB_PRIOR_THRESHOLD_TABLE[32*index+:31]);
    return values;
  endfunction

  localparam threshold_values_t THRESHOLD_VALUES = threshold_values();

  // reference conversion: {invalid, prior}
  function automatic logic [9:0] prior_reference(input logic [31:0] bits);
    logic sign = bits[31];
    logic [7:0] exponent = bits[30:23];
    logic [22:0] fraction = bits[22:0];
    logic is_zero = (bits[30:0] == 31'd0);
    logic above_one = (exponent > 8'd127) || (exponent == 8'd127 && fraction != 23'd0);
    logic upper;
    logic [FIXED_W-1:0] value;
    logic [FIXED_W-1:0] distance;
    int count;
    if ((sign && !is_zero) || above_one) return {1'b1, 9'd0};
    if (is_zero) return {1'b0, 2'b10, 1'b0, 6'd0};
    if (exponent == 8'd127) return {1'b0, 2'b10, 1'b1, 6'd0};
    if (exponent == 8'd126 && fraction == 23'd0) return {1'b0, 9'd0};

    // distance from the nearer end, 1 - p above one half
    value = fixed_value(bits[30:0]);
    upper = (exponent == 8'd126);
    distance = upper ? (FIXED_W'(1) << 150) - value : value;
    count = 0;
    for (int index = 0; index < HB_PRIOR_THRESHOLDS; index++) begin
      if (distance <= THRESHOLD_VALUES[index]) count++;
    end
    if (count == 0) return {1'b0, 9'd0};
    return {1'b0, 2'b01, upper, 6'(count)};
  endfunction

  // inputs of the last three cycles
  logic [LATENCY-1:0] valid_pipe;
  logic [31:0] bits_pipe[LATENCY];
  logic [2:0] age;

  always_ff @(posedge clk) begin
    valid_pipe <= {valid_pipe[LATENCY-2:0], conv_in_valid && rst_n};
    bits_pipe[0] <= conv_in_bits;
    for (int stage = 1; stage < LATENCY; stage++) bits_pipe[stage] <= bits_pipe[stage-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 3'd0;
    else if (age != 3'(LATENCY)) age <= age + 3'd1;
  end

  logic [9:0] expected;
  assign expected = prior_reference(bits_pipe[LATENCY-1]);

`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);
`endif

  // The pipe holds three inputs taken out of reset once three cycles have
  // passed since the reset ended.
  logic settled;
  assign settled = rst_n && (age == 3'(LATENCY));

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (settled) begin
      assert (conv_out_valid == valid_pipe[LATENCY-1]);
      if (conv_out_valid) assert (conv_out_invalid == expected[9]);
      if (conv_out_valid && !expected[9]) assert (conv_out_prior == expected[8:0]);
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_latency :
  assert property (conv_in_valid |-> ##LATENCY conv_out_valid);
  a_no_extra_output :
  assert property (!conv_in_valid ##LATENCY 1'b1 |-> !conv_out_valid);
  a_invalid_flag :
  assert property (conv_in_valid ##LATENCY 1'b1 |->
      conv_out_invalid == prior_reference($past(conv_in_bits, LATENCY))[9]);
  a_prior :
  assert property (conv_in_valid && !prior_reference(conv_in_bits)[9] |-> ##LATENCY
      conv_out_prior == prior_reference($past(conv_in_bits, LATENCY))[8:0]);
`endif

endmodule
