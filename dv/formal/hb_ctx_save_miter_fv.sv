// Equivalence of a changed hb_ctx_save with the tree's, behind the register file
module hb_ctx_save_miter_fv (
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
    input logic [ 63:0] err_detail,
    input logic         sv_stopped,
    input logic [ 63:0] sv_rec_win0,
    input logic [ 31:0] sv_rec_seed,
    input logic [ 23:0] sv_eng_result,
    input logic         sv_rd_data_valid,
    input logic [ 63:0] sv_rd_data,
    input logic         sv_cx_rd_data_valid,
    input logic [767:0] sv_cx_rd_data,
    input logic         sv_grant,
    input logic         sv_grant_ok,
    input logic         sv_rep_ack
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

  // The saves see the register file's enables, disable pulses and epochs,
  // which tie the pulse to a cleared enable. Every other input is free.
  logic         sv_port_open_gold;
  logic         sv_rd_valid_gold;
  logic [ 10:0] sv_rd_addr_gold;
  logic         sv_cx_rd_valid_gold;
  logic [  7:0] sv_cx_rd_row_gold;
  logic         sv_bid_valid_gold;
  logic [ 11:0] sv_bid_mask_gold;
  logic [  3:0] sv_bid_stream_gold;
  logic         sv_exe_valid_gold;
  logic [ 11:0] sv_exe_mask_gold;
  logic [  5:0] sv_exe_offset_gold;
  logic [  3:0] sv_exe_stream_gold;
  logic [767:0] sv_exe_wdata_gold;
  logic         sv_rep_valid_gold;
  logic         sv_rep_done_gold;
  logic         sv_rep_drop_gold;
  logic         sv_rep_err_gold;
  logic [  3:0] sv_rep_stream_gold;
  logic [  7:0] sv_rep_epoch_gold;
  logic [ 15:0] sv_rep_detail_gold;
  logic         sv_busy_gold;
  logic         sv_port_open_gate;
  logic         sv_rd_valid_gate;
  logic [ 10:0] sv_rd_addr_gate;
  logic         sv_cx_rd_valid_gate;
  logic [  7:0] sv_cx_rd_row_gate;
  logic         sv_bid_valid_gate;
  logic [ 11:0] sv_bid_mask_gate;
  logic [  3:0] sv_bid_stream_gate;
  logic         sv_exe_valid_gate;
  logic [ 11:0] sv_exe_mask_gate;
  logic [  5:0] sv_exe_offset_gate;
  logic [  3:0] sv_exe_stream_gate;
  logic [767:0] sv_exe_wdata_gate;
  logic         sv_rep_valid_gate;
  logic         sv_rep_done_gate;
  logic         sv_rep_drop_gate;
  logic         sv_rep_err_gate;
  logic [  3:0] sv_rep_stream_gate;
  logic [  7:0] sv_rep_epoch_gate;
  logic [ 15:0] sv_rep_detail_gate;
  logic         sv_busy_gate;

  hb_ctx_save u_gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enabled        (cfg_enabled),
      .cfg_disable_pulse  (cfg_disable_pulse),
      .cfg_epoch          (cfg_epoch),
      .sv_stopped         (sv_stopped),
      .sv_rec_win0        (sv_rec_win0),
      .sv_rec_seed        (sv_rec_seed),
      .sv_eng_result      (sv_eng_result),
      .sv_rd_data_valid   (sv_rd_data_valid),
      .sv_rd_data         (sv_rd_data),
      .sv_cx_rd_data_valid(sv_cx_rd_data_valid),
      .sv_cx_rd_data      (sv_cx_rd_data),
      .sv_grant           (sv_grant),
      .sv_grant_ok        (sv_grant_ok),
      .sv_rep_ack         (sv_rep_ack),
      .sv_port_open       (sv_port_open_gold),
      .sv_rd_valid        (sv_rd_valid_gold),
      .sv_rd_addr         (sv_rd_addr_gold),
      .sv_cx_rd_valid     (sv_cx_rd_valid_gold),
      .sv_cx_rd_row       (sv_cx_rd_row_gold),
      .sv_bid_valid       (sv_bid_valid_gold),
      .sv_bid_mask        (sv_bid_mask_gold),
      .sv_bid_stream      (sv_bid_stream_gold),
      .sv_exe_valid       (sv_exe_valid_gold),
      .sv_exe_mask        (sv_exe_mask_gold),
      .sv_exe_offset      (sv_exe_offset_gold),
      .sv_exe_stream      (sv_exe_stream_gold),
      .sv_exe_wdata       (sv_exe_wdata_gold),
      .sv_rep_valid       (sv_rep_valid_gold),
      .sv_rep_done        (sv_rep_done_gold),
      .sv_rep_drop        (sv_rep_drop_gold),
      .sv_rep_err         (sv_rep_err_gold),
      .sv_rep_stream      (sv_rep_stream_gold),
      .sv_rep_epoch       (sv_rep_epoch_gold),
      .sv_rep_detail      (sv_rep_detail_gold),
      .sv_busy            (sv_busy_gold)
  );

  hb_ctx_save_gate u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enabled        (cfg_enabled),
      .cfg_disable_pulse  (cfg_disable_pulse),
      .cfg_epoch          (cfg_epoch),
      .sv_stopped         (sv_stopped),
      .sv_rec_win0        (sv_rec_win0),
      .sv_rec_seed        (sv_rec_seed),
      .sv_eng_result      (sv_eng_result),
      .sv_rd_data_valid   (sv_rd_data_valid),
      .sv_rd_data         (sv_rd_data),
      .sv_cx_rd_data_valid(sv_cx_rd_data_valid),
      .sv_cx_rd_data      (sv_cx_rd_data),
      .sv_grant           (sv_grant),
      .sv_grant_ok        (sv_grant_ok),
      .sv_rep_ack         (sv_rep_ack),
      .sv_port_open       (sv_port_open_gate),
      .sv_rd_valid        (sv_rd_valid_gate),
      .sv_rd_addr         (sv_rd_addr_gate),
      .sv_cx_rd_valid     (sv_cx_rd_valid_gate),
      .sv_cx_rd_row       (sv_cx_rd_row_gate),
      .sv_bid_valid       (sv_bid_valid_gate),
      .sv_bid_mask        (sv_bid_mask_gate),
      .sv_bid_stream      (sv_bid_stream_gate),
      .sv_exe_valid       (sv_exe_valid_gate),
      .sv_exe_mask        (sv_exe_mask_gate),
      .sv_exe_offset      (sv_exe_offset_gate),
      .sv_exe_stream      (sv_exe_stream_gate),
      .sv_exe_wdata       (sv_exe_wdata_gate),
      .sv_rep_valid       (sv_rep_valid_gate),
      .sv_rep_done        (sv_rep_done_gate),
      .sv_rep_drop        (sv_rep_drop_gate),
      .sv_rep_err         (sv_rep_err_gate),
      .sv_rep_stream      (sv_rep_stream_gate),
      .sv_rep_epoch       (sv_rep_epoch_gate),
      .sv_rep_detail      (sv_rep_detail_gate),
      .sv_busy            (sv_busy_gate)
  );

  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);

  // every output of the save
  always_comb begin
    if (rst_n) begin
      a_sv_port_open : assert (sv_port_open_gold == sv_port_open_gate);
      a_sv_rd_valid : assert (sv_rd_valid_gold == sv_rd_valid_gate);
      a_sv_rd_addr : assert (sv_rd_addr_gold == sv_rd_addr_gate);
      a_sv_cx_rd_valid : assert (sv_cx_rd_valid_gold == sv_cx_rd_valid_gate);
      a_sv_cx_rd_row : assert (sv_cx_rd_row_gold == sv_cx_rd_row_gate);
      a_sv_bid_valid : assert (sv_bid_valid_gold == sv_bid_valid_gate);
      a_sv_bid_mask : assert (sv_bid_mask_gold == sv_bid_mask_gate);
      a_sv_bid_stream : assert (sv_bid_stream_gold == sv_bid_stream_gate);
      a_sv_exe_valid : assert (sv_exe_valid_gold == sv_exe_valid_gate);
      a_sv_exe_mask : assert (sv_exe_mask_gold == sv_exe_mask_gate);
      a_sv_exe_offset : assert (sv_exe_offset_gold == sv_exe_offset_gate);
      a_sv_exe_stream : assert (sv_exe_stream_gold == sv_exe_stream_gate);
      a_sv_exe_wdata : assert (sv_exe_wdata_gold == sv_exe_wdata_gate);
      a_sv_rep_valid : assert (sv_rep_valid_gold == sv_rep_valid_gate);
      a_sv_rep_done : assert (sv_rep_done_gold == sv_rep_done_gate);
      a_sv_rep_drop : assert (sv_rep_drop_gold == sv_rep_drop_gate);
      a_sv_rep_err : assert (sv_rep_err_gold == sv_rep_err_gate);
      a_sv_rep_stream : assert (sv_rep_stream_gold == sv_rep_stream_gate);
      a_sv_rep_epoch : assert (sv_rep_epoch_gold == sv_rep_epoch_gate);
      a_sv_rep_detail : assert (sv_rep_detail_gold == sv_rep_detail_gate);
      a_sv_busy : assert (sv_busy_gold == sv_busy_gate);
    end
  end

  // Supporting invariants for the induction: the register file's rule, and
  // both saves in the same state. They name the saves' registers.
  always_comb begin
    h_pulse_disabled : assert ((cfg_disable_pulse & cfg_enabled) == '0);
    h_sv_state : assert (u_gold.sv_state == u_gate.sv_state);
    h_sv_win0 : assert (u_gold.sv_win0 == u_gate.sv_win0);
    h_sv_seed : assert (u_gold.sv_seed == u_gate.sv_seed);
    h_sv_result : assert (u_gold.sv_result == u_gate.sv_result);
    h_sv_discard : assert (u_gold.sv_discard == u_gate.sv_discard);
    h_sv_tag_err : assert (u_gold.sv_tag_err == u_gate.sv_tag_err);
    h_st_issued : assert (u_gold.st_issued == u_gate.st_issued);
    h_st_received : assert (u_gold.st_received == u_gate.st_received);
    h_st_word : assert (u_gold.st_word == u_gate.st_word);
    h_st_rd_valid : assert (u_gold.st_rd_valid == u_gate.st_rd_valid);
    h_st_rd_addr : assert (u_gold.st_rd_addr == u_gate.st_rd_addr);
    h_item : assert (u_gold.item == u_gate.item);
    h_item_row : assert (u_gold.item_row == u_gate.item_row);
    h_item_group : assert (u_gold.item_group == u_gate.item_group);
    h_item_pos : assert (u_gold.item_pos == u_gate.item_pos);
    h_pipe_valid : assert (u_gold.pipe_valid == u_gate.pipe_valid);
    h_pipe_kind : assert (u_gold.pipe_kind == u_gate.pipe_kind);
    h_pipe_row : assert (u_gold.pipe_row == u_gate.pipe_row);
    h_pipe_group : assert (u_gold.pipe_group == u_gate.pipe_group);
    h_pipe_pos : assert (u_gold.pipe_pos == u_gate.pipe_pos);
  end

endmodule
