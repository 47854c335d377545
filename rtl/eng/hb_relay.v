// Leg sequencer and decision memory of one engine
module hb_relay (
    input wire clk,
    input wire rst_n,

    // control pulses and status
    input  wire        rly_start,
    input  wire        rly_resume,
    input  wire        rly_stop_req,
    input  wire        rly_trunc_req,
    input  wire        rly_abort_req,
    input  wire        rly_release,
    output wire [ 1:0] rly_state,
    output wire        rly_iter_tick,
    output wire        rly_leg_tick,
    output wire        rly_done,
    output wire [23:0] rly_result,

    // window and class parameters
    input wire [ 7:0] rly_cap,
    input wire [ 2:0] rly_solutions,
    input wire [ 6:0] rly_leg_length,
    input wire [31:0] rly_seed,
    input wire [15:0] rly_wseq,

    // phase control
    output wire        phase_start,
    output wire [ 1:0] phase_kind,
    input  wire        phase_done,
    output wire [ 1:0] vnu_mode,
    output wire        vnu_leg_zero,
    output wire [31:0] vnu_leg_key,
    output wire        vnu_marg_swap,

    // syndrome for the check nodes
    input  wire        cnu_in_valid,
    input  wire [ 4:0] cnu_in_addr,
    output wire [47:0] cnu_syn,

    // decisions and parity
    input wire         vnu_out_valid,
    input wire [  5:0] vnu_out_b,
    input wire [ 95:0] vnu_out_dec,
    input wire [ 12:0] vnu_out_weight,
    input wire         vnu_out_any,
    input wire         par_valid,
    input wire [ 47:0] par_en,
    input wire [239:0] par_addr,
    input wire [383:0] par_bits,
    input wire         integrity_err,

    // access port
    input  wire        acc_wr_valid,
    input  wire        load_wr_valid,
    input  wire [10:0] acc_wr_addr,
    input  wire [63:0] acc_wdata,
    input  wire        acc_rd_valid,
    input  wire [10:0] acc_rd_addr,
    output wire [63:0] acc_rdata,

    // wide context port
    input  wire        cx_rd_valid,
    input  wire        cx_wr_valid,
    input  wire        cx_unc,
    input  wire [ 5:0] cx_b,
    input  wire [95:0] cx_wdata,
    output wire [95:0] cx_rdata
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SynSelW = 5;

  wire rly_pass_active;
  wire rly_pass_parity;
  wire rly_scan_go;
  wire rly_scan_busy;
  wire rly_scan_done;
  wire [10:0] rly_scan_unsat;
  wire rly_promote_sol;
  wire rly_promote_unc;
  wire rly_have_sol;
  wire rly_acc_rd_open;
  wire rly_acc_wr_open;
  wire [63:0] rly_state_rdata;
  wire [63:0] rly_dec_rdata;

  // syndrome words, also taken while stopped
  wire rly_syn_hit = acc_wr_addr[HB_EACC_ADDR_W-1:SynSelW] == HB_EA_SYN[HB_EACC_ADDR_W-1:SynSelW]
                     && acc_wr_addr[SynSelW-1:0] < HB_CHECK_CYCLES[SynSelW-1:0];
  wire rly_syn_wr = load_wr_valid & rly_syn_hit;

  hb_relay_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .rly_start      (rly_start),
      .rly_resume     (rly_resume),
      .rly_stop_req   (rly_stop_req),
      .rly_trunc_req  (rly_trunc_req),
      .rly_abort_req  (rly_abort_req),
      .rly_release    (rly_release),
      .rly_state      (rly_state),
      .rly_iter_tick  (rly_iter_tick),
      .rly_leg_tick   (rly_leg_tick),
      .rly_done       (rly_done),
      .rly_result     (rly_result),
      .rly_cap        (rly_cap),
      .rly_solutions  (rly_solutions),
      .rly_leg_length (rly_leg_length),
      .rly_seed       (rly_seed),
      .rly_wseq       (rly_wseq),
      .phase_start    (phase_start),
      .phase_kind     (phase_kind),
      .phase_done     (phase_done),
      .vnu_mode       (vnu_mode),
      .vnu_leg_zero   (vnu_leg_zero),
      .vnu_leg_key    (vnu_leg_key),
      .vnu_marg_swap  (vnu_marg_swap),
      .vnu_out_valid  (vnu_out_valid),
      .vnu_out_weight (vnu_out_weight),
      .vnu_out_any    (vnu_out_any),
      .integrity_err  (integrity_err),
      .rly_pass_active(rly_pass_active),
      .rly_pass_parity(rly_pass_parity),
      .rly_scan_go    (rly_scan_go),
      .rly_scan_busy  (rly_scan_busy),
      .rly_scan_done  (rly_scan_done),
      .rly_scan_unsat (rly_scan_unsat),
      .rly_promote_sol(rly_promote_sol),
      .rly_promote_unc(rly_promote_unc),
      .rly_have_sol   (rly_have_sol),
      .rly_acc_rd_open(rly_acc_rd_open),
      .rly_acc_wr_open(rly_acc_wr_open),
      .acc_wr_valid   (acc_wr_valid),
      .acc_wr_addr    (acc_wr_addr),
      .acc_wdata      (acc_wdata),
      .acc_rd_valid   (acc_rd_valid),
      .acc_rd_addr    (acc_rd_addr),
      .rly_state_rdata(rly_state_rdata)
  );

  hb_relay_parity u_parity (
      .clk            (clk),
      .rst_n          (rst_n),
      .rly_syn_wr     (rly_syn_wr),
      .rly_syn_addr   (acc_wr_addr[SynSelW-1:0]),
      .rly_syn_data   (acc_wdata[HB_SYN_BITS_W-1:0]),
      .cnu_in_valid   (cnu_in_valid),
      .cnu_in_addr    (cnu_in_addr),
      .cnu_syn        (cnu_syn),
      .rly_pass_active(rly_pass_active),
      .rly_pass_parity(rly_pass_parity),
      .par_valid      (par_valid),
      .par_en         (par_en),
      .par_addr       (par_addr),
      .par_bits       (par_bits),
      .rly_scan_go    (rly_scan_go),
      .rly_scan_parity(rly_pass_parity),
      .rly_scan_busy  (rly_scan_busy),
      .rly_scan_done  (rly_scan_done),
      .rly_scan_unsat (rly_scan_unsat)
  );

  hb_relay_dec u_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rly_pass_active(rly_pass_active),
      .rly_pass_parity(rly_pass_parity),
      .vnu_out_valid  (vnu_out_valid),
      .vnu_out_b      (vnu_out_b),
      .vnu_out_dec    (vnu_out_dec),
      .rly_promote_sol(rly_promote_sol),
      .rly_promote_unc(rly_promote_unc),
      .rly_have_sol   (rly_have_sol),
      .rly_acc_rd_open(rly_acc_rd_open),
      .rly_acc_wr_open(rly_acc_wr_open),
      .acc_rd_valid   (acc_rd_valid),
      .acc_rd_addr    (acc_rd_addr),
      .rly_dec_rdata  (rly_dec_rdata),
      .cx_rd_valid    (cx_rd_valid),
      .cx_wr_valid    (cx_wr_valid),
      .cx_unc         (cx_unc),
      .cx_b           (cx_b),
      .cx_wdata       (cx_wdata),
      .cx_rdata       (cx_rdata)
  );

  assign acc_rdata = rly_state_rdata | rly_dec_rdata;

endmodule
