// Formal harness of the stream enable registers of hb_csr
module hb_csr_enable_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bready,
    input logic         s_axil_arvalid,
    input logic [ 15:0] s_axil_araddr,
    input logic         s_axil_rready,
    input logic         csr_ready_en,
    input logic [ 15:0] stream_active,
    input logic [ 15:0] stream_halted,
    input logic         host_req_ready,
    input logic         host_rsp_valid,
    input logic [ 31:0] host_rsp_rdata,
    input logic         host_rsp_err,
    input logic         commit_ready,
    input logic [ 31:0] class_status,
    input logic [ 15:0] same_graph,
    input logic [  3:0] class_valid,
    input logic [  3:0] engine_busy,
    input logic [ 15:0] cnt_window_inc,
    input logic [ 15:0] cnt_iter_inc,
    input logic [ 15:0] cnt_preempt_inc,
    input logic [ 15:0] cnt_miss_inc,
    input logic [ 15:0] cnt_unconv_inc,
    input logic         ev_drop,
    input logic         ev_sync_lost,
    input logic         ev_integrity,
    input logic [  3:0] err_valid,
    input logic [ 19:0] err_code,
    input logic [ 15:0] err_stream,
    input logic [ 63:0] err_detail
);

  logic         s_axil_awready;
  logic         s_axil_wready;
  logic         s_axil_bvalid;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arready;
  logic         s_axil_rvalid;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         irq;
  logic [ 15:0] cfg_enabled;
  logic [ 15:0] cfg_enable_pulse;
  logic [ 15:0] cfg_disable_pulse;
  logic [127:0] cfg_epoch;
  logic [ 31:0] cfg_class;
  logic [ 63:0] cfg_weight;
  logic [127:0] cfg_cap;
  logic [ 47:0] cfg_solutions;
  logic [383:0] cfg_period;
  logic [511:0] cfg_seed;
  logic         host_req_valid;
  logic         host_req_write;
  logic [ 15:0] host_req_addr;
  logic [ 31:0] host_req_wdata;
  logic         commit_valid;
  logic [  1:0] commit_class;

  hb_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .csr_ready_en     (csr_ready_en),
      .cfg_enabled      (cfg_enabled),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_epoch        (cfg_epoch),
      .cfg_class        (cfg_class),
      .cfg_weight       (cfg_weight),
      .cfg_cap          (cfg_cap),
      .cfg_solutions    (cfg_solutions),
      .cfg_period       (cfg_period),
      .cfg_seed         (cfg_seed),
      .stream_active    (stream_active),
      .stream_halted    (stream_halted),
      .host_req_valid   (host_req_valid),
      .host_req_ready   (host_req_ready),
      .host_req_write   (host_req_write),
      .host_req_addr    (host_req_addr),
      .host_req_wdata   (host_req_wdata),
      .host_rsp_valid   (host_rsp_valid),
      .host_rsp_rdata   (host_rsp_rdata),
      .host_rsp_err     (host_rsp_err),
      .commit_valid     (commit_valid),
      .commit_class     (commit_class),
      .commit_ready     (commit_ready),
      .class_status     (class_status),
      .same_graph       (same_graph),
      .class_valid      (class_valid),
      .engine_busy      (engine_busy),
      .cnt_window_inc   (cnt_window_inc),
      .cnt_iter_inc     (cnt_iter_inc),
      .cnt_preempt_inc  (cnt_preempt_inc),
      .cnt_miss_inc     (cnt_miss_inc),
      .cnt_unconv_inc   (cnt_unconv_inc),
      .ev_drop          (ev_drop),
      .ev_sync_lost     (ev_sync_lost),
      .ev_integrity     (ev_integrity),
      .err_valid        (err_valid),
      .err_code         (err_code),
      .err_stream       (err_stream),
      .err_detail       (err_detail)
  );

  // A save in hb_ctx stops on the enable or on the disable pulse, so the
  // pulse adds a stop only if it can come while the stream still reads
  // enabled.
`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);

  // properties, immediate form
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < 16; s++) begin
        assert (!cfg_disable_pulse[s] || !cfg_enabled[s]);
        cover (cfg_disable_pulse[s]);
      end
    end
  end
`else
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar g_stream = 0; g_stream < 16; g_stream++) begin : g_stream_chk
    a_pulse_after_enable :
    assert property (cfg_disable_pulse[g_stream] |-> !cfg_enabled[g_stream]);
    a_pulse_of_enabled_stream :
    assert property (cfg_disable_pulse[g_stream] |-> $past(cfg_enabled[g_stream]));
    c_disable :
    cover property (cfg_disable_pulse[g_stream]);
  end
`endif

endmodule
