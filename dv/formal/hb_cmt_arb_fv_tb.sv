// Random lanes for the hb_cmt_arb harness
module hb_cmt_arb_fv_tb;
  localparam int LANES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES-1:0] lane_req;
  logic [LANES-1:0] lane_discard;
  logic [LANES-1:0] lane_dropped;
  logic [15:0] cfg_enabled;
  logic [15:0] stream_late;
  logic [19:0] lane_stream;
  int cycles;
  int seed;
  int commits;
  int longest_wait;

  always #5 clk = ~clk;

  hb_cmt_arb_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_req       (lane_req),
      .lane_discard   (lane_discard),
      .lane_dropped   (lane_dropped),
      .lane_carry_done(5'd0),
      .lane_stream    (lane_stream),
      .lane_epoch     (40'd0),
      .lane_wseq      (80'd0),
      .lane_erase     (40'd0),
      .lane_result    (120'd0),
      .lane_carry     (720'd0),
      .lane_n         (45'd0),
      .lane_m         (40'd0),
      .lane_slot      (10'd0),
      .cfg_enabled    (cfg_enabled),
      .cfg_epoch      (128'd0),
      .stream_late    (stream_late)
  );

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && u_fv.lane_done[lane]) begin
        commits++;
        if (u_fv.lane_wait[lane] > longest_wait) longest_wait = u_fv.lane_wait[lane];
      end
    end
  end

  // A lane asks at random once idle, holds until its commit cycle and then
  // stays idle for at least one cycle.
  initial begin
    int ask_rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    lane_req = '0;
    lane_discard = '0;
    lane_dropped = '0;
    lane_stream = '0;
    cfg_enabled = '0;
    stream_late = '0;
    commits = 0;
    longest_wait = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ask_rate = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 500 == 0) ask_rate = 10 + $urandom_range(90);
      for (int lane = 0; lane < LANES; lane++) begin
        if (u_fv.past_done[lane]) lane_req[lane] = 1'b0;
        else if (!lane_req[lane] && $urandom_range(99) < ask_rate) lane_req[lane] = 1'b1;
        lane_discard[lane] = ($urandom_range(7) == 0);
        lane_dropped[lane] = ($urandom_range(7) == 0);
        lane_stream[4*lane+:4] = 4'($urandom);
      end
      cfg_enabled = 16'($urandom);
      stream_late = 16'($urandom);
      @(negedge clk);
    end
    $display("hb_cmt_arb_fv_tb: %0d cycles, %0d commit cycles, longest wait %0d cycles", cycles,
             commits, longest_wait);
    if (commits == 0) $fatal(1, "no commit cycle");
    $finish;
  end

endmodule
