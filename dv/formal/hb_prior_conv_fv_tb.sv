// Random binary32 inputs for the hb_prior_conv harness
module hb_prior_conv_fv_tb;
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_prior_thresholds.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic [31:0] in_bits;
  int cycles;
  int seed;
  int outputs;
  int log_checks;

  always #5 clk = ~clk;

  hb_prior_conv_fv u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .conv_in_valid(in_valid),
      .conv_in_bits (in_bits)
  );

  always @(posedge clk) if (rst_n && u_fv.conv_out_valid) outputs++;

  // binary32 through double, since the simulator has no shortreal
  function automatic real single_value(input logic [31:0] bits);
    int exponent = int'(bits[30:23]);
    real fraction = real'(bits[22:0]) / 8388608.0;
    real magnitude = (exponent == 0) ? fraction * 2.0 ** (-126) :
        (1.0 + fraction) * 2.0 ** (exponent - 127);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  // nearest binary32 at or below a double in [2^-126, 1)
  function automatic logic [31:0] single_bits(input real value);
    logic [63:0] double_bits = $realtobits(value);
    int exponent = int'(double_bits[62:52]) - 1023 + 127;
    return {1'b0, 8'(exponent), double_bits[51:29]};
  endfunction

  // 4 |ln((1 - p) / p)| rounded half away from zero, limited to 63
  function automatic int log_count(input real p, output logic near_tie);
    real scaled = 4.0 * $ln((1.0 - p) / p);
    real frac;
    int k;
    if (scaled < 0.0) scaled = -scaled;
    k = int'($floor(scaled + 0.5));
    frac = scaled - $floor(scaled);
    near_tie = (frac > 0.5 - 1.0e-9) && (frac < 0.5 + 1.0e-9);
    return (k > 63) ? 63 : k;
  endfunction

  function automatic logic [31:0] draw_bits();
    int kind = $urandom_range(99);
    logic [31:0] bits;
    if (kind < 35) begin
      bits = {1'b0, 8'(100 + $urandom_range(25)), 23'($urandom)};
    end else if (kind < 60) begin
      bits = {1'b0, 8'd126, 23'($urandom)};
    end else if (kind < 75) begin
      // a threshold or its mirror above one half, and their neighbours
      int index = $urandom_range(HB_PRIOR_THRESHOLDS - 1);
      logic [31:0] edge_bits = HB_PRIOR_THRESHOLD_TABLE[32*index+:32];
      if ($urandom_range(1) == 1)
        edge_bits = single_bits(1.0 - single_value(edge_bits));
      bits = edge_bits + 32'($urandom_range(2)) - 32'd1;
    end else if (kind < 87) begin
      case ($urandom_range(9))
        0: bits = 32'h0000_0000;
        1: bits = 32'h8000_0000;
        2: bits = 32'h3F00_0000;
        3: bits = 32'h3F80_0000;
        4: bits = 32'h3F80_0001;
        5: bits = 32'h7F80_0000;
        6: bits = 32'h7FC0_0000;
        7: bits = 32'hBF00_0000;
        8: bits = {9'd0, 23'($urandom)};
        default: bits = 32'hFF80_0000;
      endcase
    end else begin
      bits = $urandom;
    end
    return bits;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    outputs = 0;
    log_checks = 0;
    in_valid = 1'b0;
    in_bits = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      logic [9:0] expected;
      logic near_tie;
      real p;
      int k;
      in_valid = ($urandom_range(9) < 7);
      in_bits = draw_bits();

      // the reference against the logarithm
      expected = u_fv.prior_reference(in_bits);
      p = single_value(in_bits);
      if (!expected[9] && expected[8:7] != 2'b10 && p != 0.5) begin
        k = log_count(p, near_tie);
        if (!near_tie) begin
          log_checks++;
          if (int'(expected[5:0]) != k || (k == 0) != (expected[8:7] == 2'b00) ||
              (k != 0 && expected[6] != (p > 0.5)))
            $fatal(1, "reference gives %h for p = %h, the logarithm gives %0d", expected,
                   in_bits, k);
        end
      end
      @(negedge clk);
    end
    $display("hb_prior_conv_fv_tb: %0d cycles, %0d conversions, %0d checked against ln", cycles,
             outputs, log_checks);
    if (outputs == 0 || log_checks == 0) $fatal(1, "nothing was converted");
    $finish;
  end

endmodule
