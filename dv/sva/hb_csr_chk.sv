// Bound checker of hb_csr
module hb_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_ready_en,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        aw_full,
    input logic        w_full,
    input logic        ar_full,
    input logic [ 4:0] queue_push,
    input logic [ 4:0] queue_full,
    input logic [ 4:0] queue_pop,
    input logic        log_push,
    input logic        log_full,
    input logic        log_pop,
    input logic        log_overflow,
    input logic        log_overflow_flag,
    input logic [ 5:0] irq_status,
    input logic [ 5:0] irq_enable,
    input logic        irq,
    input logic [15:0] cfg_enabled,
    input logic [15:0] cfg_enable_pulse,
    input logic [15:0] cfg_disable_pulse,
    input logic        commit_valid,
    input logic        commit_ready,
    input logic [15:0] cfg_soft,
    input logic        mode_write,
    input logic [15:0] mode_value,
    input logic        wr_done,
    input logic        wr_done_err
);

  localparam int LOG_OVERFLOW_BIT = 5;

  default clocking cb @(posedge clk);
  endclocking

  // No port accepts a transfer in reset or before the ready enable. We check
  // from the second edge of a reset, because a reset held from time zero has
  // no falling edge.
  // verilog_format: off
  a_no_ready_in_reset :
  assert property (!rst_n && $past(!rst_n)
                   |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                       !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_no_ready_before_enable :
  assert property (!csr_ready_en && $past(!csr_ready_en)
                   |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  // verilog_format: on

  // responses held until taken
  a_b_held :
  assert property (disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
                       s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_held :
  assert property (disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
                       s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // one write and one read outstanding
  a_one_write_aw :
  assert property (disable iff (!rst_n) aw_full |-> !s_axil_awready);
  a_one_write_w :
  assert property (disable iff (!rst_n) w_full |-> !s_axil_wready);
  a_one_read :
  assert property (disable iff (!rst_n) ar_full |-> !s_axil_arready);
  a_b_after_aw_w :
  assert property (disable iff (!rst_n) s_axil_bvalid |-> aw_full && w_full);
  a_r_after_ar :
  assert property (disable iff (!rst_n) s_axil_rvalid |-> ar_full);
  a_b_legal_resp :
  assert property (disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_slverr_read_zero :
  assert property (disable iff (!rst_n) s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0);

  // overflow flagged on a drop
  for (genvar g_src = 0; g_src < 5; g_src++) begin : g_queue
    a_queue_no_silent_drop :
    assert property (disable iff (!rst_n) queue_push[g_src] && queue_full[g_src] && !queue_pop[g_src]
                         |-> log_overflow);
  end
  a_log_no_silent_drop :
  assert property (disable iff (!rst_n) log_push && log_full && !log_pop |-> log_overflow);
  a_overflow_flagged :
  assert property (disable iff (!rst_n) log_overflow |=> log_overflow_flag && irq_status[LOG_OVERFLOW_BIT]);

  // interrupt follows the enabled causes
  a_irq_level :
  assert property (disable iff (!rst_n) ##1 irq == |($past(irq_status) & $past(irq_enable)));

  // enable and disable pulses match the level
  a_enable_pulse :
  assert property (disable iff (!rst_n) |cfg_enable_pulse |-> (cfg_enable_pulse & ~cfg_enabled) == 16'd0);
  a_disable_pulse :
  assert property (disable iff (!rst_n) |cfg_disable_pulse |-> (cfg_disable_pulse & cfg_enabled) == 16'd0);
  a_pulses_one_hot :
  assert property (disable iff (!rst_n) $onehot0(cfg_enable_pulse | cfg_disable_pulse));
  a_commit_only_when_ready :
  assert property (disable iff (!rst_n) commit_valid |-> commit_ready);

  // Input mode: a write that flips the bit of an enabled stream is refused
  // with SLVERR and changes no bit, any other write is taken whole, and
  // nothing else moves the bits.
  logic mode_flips_enabled;
  assign mode_flips_enabled = |((mode_value ^ cfg_soft) & cfg_enabled);

  // verilog_format: off
  a_mode_refused_slverr :
  assert property (disable iff (!rst_n) mode_write && mode_flips_enabled |-> wr_done && wr_done_err);
  a_mode_refused_unchanged :
  assert property (disable iff (!rst_n) mode_write && mode_flips_enabled |=> $stable(cfg_soft));
  a_mode_taken :
  assert property (disable iff (!rst_n) mode_write && !mode_flips_enabled
                   |-> wr_done && !wr_done_err ##1 cfg_soft == $past(mode_value));
  a_mode_only_by_write :
  assert property (disable iff (!rst_n) !mode_write |=> $stable(cfg_soft));
  a_mode_enabled_kept :
  assert property (disable iff (!rst_n)
                   ##1 ((cfg_soft ^ $past(cfg_soft)) & $past(cfg_enabled)) == 16'd0);
  // verilog_format: on

endmodule

bind hb_csr hb_csr_chk u_hb_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ready_en(csr_ready_en),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .aw_full(u_axil.aw_full_q),
    .w_full(u_axil.w_full_q),
    .ar_full(u_axil.ar_full_q),
    .queue_push(u_errlog.errlog_src_valid),
    .queue_full({
      u_errlog.g_source[4].u_queue.full,
      u_errlog.g_source[3].u_queue.full,
      u_errlog.g_source[2].u_queue.full,
      u_errlog.g_source[1].u_queue.full,
      u_errlog.g_source[0].u_queue.full
    }),
    .queue_pop(u_errlog.queue_pop),
    .log_push(u_errlog.u_log.errq_push),
    .log_full(u_errlog.u_log.full),
    .log_pop(u_errlog.errlog_pop),
    .log_overflow(log_overflow),
    .log_overflow_flag(log_overflow_q),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq(irq),
    .cfg_enabled(cfg_enabled),
    .cfg_enable_pulse(cfg_enable_pulse),
    .cfg_disable_pulse(cfg_disable_pulse),
    .commit_valid(commit_valid),
    .commit_ready(commit_ready),
    .cfg_soft(cfg_soft),
    .mode_write(mode_request),
    .mode_value(acc_data_q[15:0]),
    .wr_done(wr_done),
    .wr_done_err(done_err)
);
