// Random enable and disable writes for the hb_csr_enable harness
module hb_csr_enable_fv_tb;
  localparam logic [15:0] STREAM_BASE = 16'h0100;
  localparam logic [15:0] STREAM_STRIDE = 16'h0020;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic awvalid;
  logic [15:0] awaddr;
  logic wvalid;
  logic [31:0] wdata;
  logic [15:0] stream_active;
  logic [31:0] class_status;
  int cycles;
  int seed;
  int writes;
  int enables;
  int disables;

  always #5 clk = ~clk;

  hb_csr_enable_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (awvalid),
      .s_axil_awaddr  (awaddr),
      .s_axil_wvalid  (wvalid),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (4'hF),
      .s_axil_bready  (1'b1),
      .s_axil_arvalid (1'b0),
      .s_axil_araddr  (16'd0),
      .s_axil_rready  (1'b1),
      .csr_ready_en   (1'b1),
      .stream_active  (stream_active),
      .stream_halted  (16'd0),
      .host_req_ready (1'b1),
      .host_rsp_valid (1'b0),
      .host_rsp_rdata (32'd0),
      .host_rsp_err   (1'b0),
      .commit_ready   (1'b1),
      .class_status   (class_status),
      .same_graph     (16'hFFFF),
      .class_valid    (4'hF),
      .engine_busy    (4'd0),
      .cnt_window_inc (16'd0),
      .cnt_iter_inc   (16'd0),
      .cnt_preempt_inc(16'd0),
      .cnt_miss_inc   (16'd0),
      .cnt_unconv_inc (16'd0),
      .ev_drop        (1'b0),
      .ev_sync_lost   (1'b0),
      .ev_integrity   (1'b0),
      .err_valid      (4'd0),
      .err_code       (20'd0),
      .err_stream     (16'd0),
      .err_detail     (64'd0)
  );

  logic aw_taken;
  logic w_taken;

  always @(posedge clk) begin
    aw_taken <= awvalid && u_fv.s_axil_awready;
    w_taken  <= wvalid && u_fv.s_axil_wready;
    if (rst_n) begin
      enables += $countones(u_fv.cfg_enable_pulse);
      disables += $countones(u_fv.cfg_disable_pulse);
    end
  end

  // Each write goes to the enable register of a random stream, now and then
  // to another register of the stream, and the address and data are held
  // until the slave takes them.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    stream_active = '0;
    class_status = '0;
    writes = 0;
    enables = 0;
    disables = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (!awvalid && !wvalid && $urandom_range(3) == 0) begin
        awaddr = STREAM_BASE + STREAM_STRIDE * 16'($urandom_range(15)) +
            (($urandom_range(7) == 0) ? 16'(4 * $urandom_range(7)) : 16'd0);
        wdata = 32'($urandom_range(1));
        awvalid = 1'b1;
        wvalid = 1'b1;
        writes++;
      end
      stream_active = ($urandom_range(3) == 0) ? 16'($urandom) : 16'd0;
      class_status = ($urandom_range(15) == 0) ? 32'($urandom) : 32'd0;
      @(negedge clk);
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
    end
    $display("hb_csr_enable_fv_tb: %0d cycles, %0d writes, %0d enables, %0d disables", cycles,
             writes, enables, disables);
    if (disables == 0) $fatal(1, "no stream was disabled");
    $finish;
  end

endmodule
