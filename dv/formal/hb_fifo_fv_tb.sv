// Random stimulus for the hb_fifo harness at depths 4 and 3
module hb_fifo_fv_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] push;
  logic [1:0] pop;
  logic [1:0] track;
  logic [7:0] wdata[2];
  int cycles;
  int seed;
  int tracked_out[2];

  always #5 clk = ~clk;

  hb_fifo_fv #(
      .DEPTH (4),
      .ADDR_W(2)
  ) u_depth4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .fifo_push    (push[0]),
      .fifo_wdata   (wdata[0]),
      .fifo_pop     (pop[0]),
      .track_request(track[0])
  );

  hb_fifo_fv #(
      .DEPTH (3),
      .ADDR_W(2)
  ) u_depth3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .fifo_push    (push[1]),
      .fifo_wdata   (wdata[1]),
      .fifo_pop     (pop[1]),
      .track_request(track[1])
  );

  always @(posedge clk) begin
    if (u_depth4.track_out) tracked_out[0]++;
    if (u_depth3.track_out) tracked_out[1]++;
  end

  // Push and pop rates drift, so that runs of full and empty both occur.
  initial begin
    int bias;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    push = '0;
    pop = '0;
    track = '0;
    wdata[0] = '0;
    wdata[1] = '0;
    tracked_out = '{0, 0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bias = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 1000 == 0) bias = 20 + $urandom_range(60);
      for (int unit = 0; unit < 2; unit++) begin
        push[unit] = ($urandom_range(99) < bias);
        pop[unit] = ($urandom_range(99) >= bias);
        track[unit] = ($urandom_range(3) == 0);
        wdata[unit] = 8'($urandom);
      end
      @(negedge clk);
    end
    $display("hb_fifo_fv_tb: %0d cycles, tracked words out %0d at depth 4 and %0d at depth 3",
             cycles, tracked_out[0], tracked_out[1]);
    if (tracked_out[0] == 0 || tracked_out[1] == 0) $fatal(1, "no tracked word left a FIFO");
    $finish;
  end

endmodule
