// Random messages for the hb_cnu_node harness
module hb_cnu_node_fv_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load_s0;
  logic load_s1;
  logic [63:0] v2c;
  logic syn;
  logic [3:0] offset;
  int cycles;
  int seed;
  int updates;

  always #5 clk = ~clk;

  hb_cnu_node_fv u_fv (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_load_s0(load_s0),
      .node_load_s1(load_s1),
      .node_v2c    (v2c),
      .node_syn    (syn),
      .node_offset (offset)
  );

  always @(posedge clk) if (u_fv.through_now || u_fv.through_held) updates++;

  // Small magnitudes and repeated minima are drawn often, so that both
  // corrections and ties on the first minimum occur.
  function automatic logic [7:0] draw_message(input int mag_limit);
    int kind = $urandom_range(15);
    logic sign = 1'($urandom);
    if (kind == 0) return 8'd0;
    if (kind == 1) return {2'b00, sign, 5'($urandom)};
    if (kind == 2) return {2'b10, sign, 5'd0};
    if (kind == 3) return {2'b10, sign, 5'($urandom)};
    return {2'b01, sign, 5'($urandom_range(mag_limit))};
  endfunction

  initial begin
    int mag_limit;
    int table_value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    updates = 0;
    for (int z = 0; z < 64; z++) begin
      table_value = int'($floor(4.0 * $ln(1.0 + $exp(-real'(z) / 4.0)) + 0.5));
      if (u_fv.corr_g(z) != table_value)
        $fatal(1, "G(%0d) is %0d, the definition gives %0d", z, u_fv.corr_g(z), table_value);
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    mag_limit = 31;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 200 == 0) mag_limit = ($urandom_range(1) == 1) ? 31 : 6;
      for (int edge_index = 0; edge_index < 8; edge_index++)
        v2c[8*edge_index+:8] = draw_message(mag_limit);
      syn = 1'($urandom);
      offset = ($urandom_range(1) == 1) ? 4'($urandom_range(3)) : 4'($urandom);
      load_s0 = ($urandom_range(3) != 0);
      load_s1 = ($urandom_range(3) != 0);
      @(negedge clk);
    end
    $display("hb_cnu_node_fv_tb: %0d cycles, %0d updates compared", cycles, updates);
    if (updates == 0) $fatal(1, "no update was compared");
    $finish;
  end

endmodule
