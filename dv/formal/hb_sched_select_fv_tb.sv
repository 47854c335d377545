// Random candidates for the hb_sched_select harness, with many ties
module hb_sched_select_fv_tb;
  localparam int STREAMS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [15:0] cand;
  logic [31:0] cand_class;
  logic [415:0] cand_slack;
  logic [191:0] cand_debt;
  int cycles;
  int seed;
  int picks;
  int lowest_class_picks;

  always #5 clk = ~clk;

  hb_sched_select_fv u_fv (
      .clk       (clk),
      .rst_n     (rst_n),
      .cand      (cand),
      .cand_class(cand_class),
      .cand_slack(cand_slack),
      .cand_debt (cand_debt)
  );

  always @(posedge clk) begin
    if (u_fv.settled && u_fv.pick_valid) begin
      picks++;
      if (u_fv.pick_class == 2'd0) lowest_class_picks++;
    end
  end

  initial begin
    int spread;
    int top_class;
    logic [1:0] class_value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    picks = 0;
    lowest_class_picks = 0;
    cand = '0;
    cand_class = '0;
    cand_slack = '0;
    cand_debt = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      // narrow spreads make deadline and debt ties common
      spread = ($urandom_range(1) == 1) ? 3 : 32'h3FF_FFFF;
      top_class = $urandom_range(2);
      for (int stream = 0; stream < STREAMS; stream++) begin
        class_value = 2'($urandom_range(top_class));
        cand[stream] = ($urandom_range(3) != 0);
        cand_class[2*stream+:2] = class_value;
        cand_slack[26*stream+:26] = 26'($urandom_range(spread));
        cand_debt[12*stream+:12] = (class_value == 2'd0) ?
            12'($urandom_range((spread == 3) ? 3 : 2048)) : 12'd0;
      end
      @(negedge clk);
    end
    $display("hb_sched_select_fv_tb: %0d cycles, %0d picks, %0d of them in the lowest class",
             cycles, picks, lowest_class_picks);
    if (picks == 0 || lowest_class_picks == 0) $fatal(1, "no pick in every class");
    $finish;
  end

endmodule
