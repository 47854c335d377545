// Leg sequencer and stop rules. It runs the engine state machine and issues the
// phases of every leg: an initial pass, then check and variable phases. The
// scan of each decision pass runs beside the phase that follows it, and the
// stop rules are applied when the scan ends. A phase that runs beside a scan
// which ends the leg or the window is allowed to finish and is then dropped.
module hb_relay_seq (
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

    // pass weight
    input wire        vnu_out_valid,
    input wire [12:0] vnu_out_weight,
    input wire        vnu_out_any,
    input wire        integrity_err,

    // decision pass, scan and promotion
    output wire        rly_pass_active,
    output wire        rly_pass_parity,
    output wire        rly_scan_go,
    input  wire        rly_scan_busy,
    input  wire        rly_scan_done,
    input  wire [10:0] rly_scan_unsat,
    output wire        rly_promote_sol,
    output wire        rly_promote_unc,
    output wire        rly_have_sol,
    output wire        rly_acc_rd_open,
    output wire        rly_acc_wr_open,

    // access port: relay state words
    input  wire        acc_wr_valid,
    input  wire [10:0] acc_wr_addr,
    input  wire [63:0] acc_wdata,
    input  wire        acc_rd_valid,
    input  wire [10:0] acc_rd_addr,
    output wire [63:0] rly_state_rdata
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // sequencer states
  localparam integer SeqW = 3;
  localparam [SeqW-1:0] SeqIdle = 3'd0;
  localparam [SeqW-1:0] SeqPhase = 3'd1;
  localparam [SeqW-1:0] SeqHold = 3'd2;
  localparam [SeqW-1:0] SeqGap = 3'd3;
  localparam [SeqW-1:0] SeqFinal = 3'd4;

  // what runs beside a scan
  localparam integer BesideW = 2;
  localparam [BesideW-1:0] BesideNone = 2'd0;
  localparam [BesideW-1:0] BesideCheck = 2'd1;
  localparam [BesideW-1:0] BesideInit = 2'd2;

  // why a final scan runs alone
  localparam integer ReasonW = 2;
  localparam [ReasonW-1:0] ReasonCap = 2'd0;
  localparam [ReasonW-1:0] ReasonTrunc = 2'd1;
  localparam [ReasonW-1:0] ReasonStop = 2'd2;

  // leg key
  localparam integer KeyW = 32;
  localparam integer LegNumW = 8;
  localparam [7:0] LegKeyTag = 8'hA5;
  localparam integer KeyRounds = 3;

  // relay state words
  localparam integer StateSelW = 2;
  localparam integer StIterLsb = 0;
  localparam integer StLegsLsb = 8;
  localparam integer StSolLsb = 16;
  localparam integer StLegIterLsb = 24;
  localparam integer StKeptBit = 32;
  localparam [StateSelW-1:0] StWordCounts = 2'd0;
  localparam [StateSelW-1:0] StWordSol = 2'd1;
  localparam [StateSelW-1:0] StWordUnc = 2'd2;

  // engine and sequencer state
  reg [HB_ESTATE_W-1:0] rly_state_r;
  reg [SeqW-1:0] rly_seq;
  reg [HB_PHASE_W-1:0] rly_kind;
  reg [HB_VMODE_W-1:0] rly_mode;
  reg [BesideW-1:0] rly_beside;
  reg [ReasonW-1:0] rly_reason;
  reg rly_abandon;
  reg rly_leg_over;
  reg rly_parity;

  // pending requests
  reg rly_stop_r;
  reg rly_trunc_r;
  reg rly_abort_r;
  reg rly_integrity_r;

  // phase outputs and pulses
  reg rly_phase_start_r;
  reg rly_leg_zero_r;
  reg [KeyW-1:0] rly_leg_key_r;
  reg rly_swap_r;
  reg rly_iter_tick_r;
  reg rly_leg_tick_r;
  reg rly_done_r;

  // pass in flight
  reg [HB_WEIGHT_W-1:0] rly_pass_weight;
  reg rly_pass_any;

  // window counters and kept decisions
  reg [HB_ITER_W-1:0] rly_iter;
  reg [LegNumW-1:0] rly_legs;
  reg [HB_LEGLEN_W-1:0] rly_leg_iter;
  reg [HB_SOL_W-1:0] rly_sol_count;
  reg rly_have_sol_r;
  reg [HB_WEIGHT_W-1:0] rly_best_weight;
  reg rly_have_unc;
  reg [HB_UNSAT_W-1:0] rly_best_unsat;

  // result flags
  reg rly_res_zero;
  reg rly_res_integrity;
  reg rly_res_trunc;

  wire rly_idle = rly_state_r == HB_ESTATE_IDLE;
  wire rly_running = rly_state_r == HB_ESTATE_RUNNING;
  wire rly_halted = rly_state_r == HB_ESTATE_DONE || rly_state_r == HB_ESTATE_STOPPED;

  wire rly_stop_pend = rly_stop_r | rly_stop_req;
  wire rly_trunc_pend = rly_trunc_r | rly_trunc_req;
  wire rly_abort_pend = rly_abort_r | rly_abort_req;
  // An integrity error ends the window when the phase in flight ends, so the
  // engine never reports DONE with hb_emem still writing.
  wire rly_integrity = rly_integrity_r | integrity_err;

  wire rly_kind_check = rly_kind == HB_PHASE_CHECK;
  wire rly_kind_var = rly_kind == HB_PHASE_VAR;
  wire rly_mode_later = rly_mode == HB_VMODE_LATER_INIT;
  wire rly_is_pass = ~rly_kind_check & ~rly_mode_later;

  wire rly_phase_end = rly_seq == SeqPhase && phase_done;

  // stop rules at scan end
  wire rly_rule_clean = rly_scan_unsat == {HB_UNSAT_W{1'b0}};
  wire rly_rule_zero = rly_rule_clean & ~rly_pass_any;
  wire rly_rule_lighter = ~rly_have_sol_r | (rly_pass_weight < rly_best_weight);
  wire [HB_SOL_W:0] rly_sol_after = {1'b0, rly_sol_count} + 1'b1;
  wire rly_rule_enough = rly_sol_after >= {1'b0, rly_solutions};
  wire rly_rule_end_window = rly_rule_zero | (rly_rule_clean & rly_rule_enough);
  wire rly_rule_end_leg = rly_rule_clean & ~rly_rule_end_window;
  wire rly_rule_fewer = ~rly_have_unc | (rly_scan_unsat < rly_best_unsat);

  assign rly_promote_sol = rly_scan_done & rly_rule_clean & (rly_rule_zero | rly_rule_lighter);
  assign rly_promote_unc = rly_scan_done & ~rly_rule_clean & rly_rule_fewer;

  wire rly_side_end_window = rly_scan_done & rly_beside != BesideNone & rly_rule_end_window;
  wire rly_side_end_leg = rly_scan_done & rly_beside == BesideCheck & rly_rule_end_leg;
  // A later initial pass dropped because the window ended never counts as a leg.
  wire rly_drop_leg = rly_scan_done & rly_beside == BesideInit & rly_rule_end_window;

  // end of a decision pass
  // A later initial pass right after a pass starts one cycle late, after
  // vnu_marg_swap, because hb_vnu reads the read copy in the issue cycle.
  wire rly_pass_end = rly_phase_end & rly_is_pass;
  wire [HB_ITER_W-1:0] rly_iter_after = rly_iter + {{(HB_ITER_W - 1) {1'b0}}, rly_kind_var};
  wire [HB_LEGLEN_W-1:0] rly_leg_iter_after = rly_leg_iter
                                              + {{(HB_LEGLEN_W - 1) {1'b0}}, rly_kind_var};
  wire rly_cap_hit = rly_iter_after >= rly_cap;
  wire rly_len_hit = rly_leg_iter_after != {HB_LEGLEN_W{1'b0}}
                     && rly_leg_iter_after >= rly_leg_length;

  wire rly_pe_integrity = rly_pass_end & rly_integrity;
  wire rly_pe_abort = rly_pass_end & ~rly_integrity & rly_abort_pend;
  wire rly_pe_scan = rly_pass_end & ~rly_integrity & ~rly_abort_pend;
  wire rly_pe_alone = rly_cap_hit | rly_trunc_pend | (rly_len_hit & rly_stop_pend);
  wire rly_pe_final = rly_pe_scan & rly_pe_alone;
  wire rly_pe_gap = rly_pe_scan & ~rly_pe_alone & rly_len_hit;
  wire rly_pe_check = rly_pe_scan & ~rly_pe_alone & ~rly_len_hit;
  wire [ReasonW-1:0] rly_pe_reason = rly_cap_hit ? ReasonCap
                                   : rly_trunc_pend ? ReasonTrunc : ReasonStop;

  // end of a check phase or later initial pass
  // The scan ends one cycle before a check phase does, so we only reach
  // SeqHold if a phase ends earlier than its pipeline allows.
  wire rly_other_end = rly_phase_end & ~rly_is_pass;
  wire rly_od = (rly_other_end | rly_seq == SeqHold) & ~rly_scan_busy;
  wire rly_od_hold = rly_other_end & rly_scan_busy;
  wire rly_od_integrity = rly_od & rly_integrity;
  wire rly_od_abort = rly_od & ~rly_integrity & rly_abort_pend;
  wire rly_od_go = rly_od & ~rly_integrity & ~rly_abort_pend;
  wire rly_od_dropped = rly_od_go & rly_abandon;
  wire rly_od_next = rly_od_go & ~rly_abandon;
  wire rly_od_boundary = rly_od_next & rly_kind_check & rly_leg_over;
  wire rly_od_var = rly_od_next & rly_kind_check & ~rly_leg_over;
  wire rly_od_bnd_trunc = rly_od_boundary & rly_trunc_pend;
  wire rly_od_bnd_stop = rly_od_boundary & ~rly_trunc_pend & rly_stop_pend;
  wire rly_od_bnd_leg = rly_od_boundary & ~rly_trunc_pend & ~rly_stop_pend;
  wire rly_od_init_trunc = rly_od_next & ~rly_kind_check & rly_trunc_pend;
  wire rly_od_check = rly_od_next & ~rly_kind_check & ~rly_trunc_pend;

  // lone final scan
  wire rly_fv = rly_seq == SeqFinal && rly_scan_done;
  wire rly_fv_abort = rly_fv & rly_abort_pend;
  wire rly_fv_cap = rly_reason == ReasonCap;
  wire rly_fv_trunc_now = rly_reason == ReasonTrunc || rly_trunc_pend;
  wire rly_fv_done = rly_fv & ~rly_abort_pend
                     & (rly_rule_end_window | rly_fv_cap | rly_fv_trunc_now);
  wire rly_fv_stop = rly_fv & ~rly_abort_pend & ~rly_fv_done;
  wire rly_fv_trunc = rly_fv_done & ~rly_rule_end_window & ~rly_fv_cap;

  // window end
  wire rly_to_done = rly_pe_integrity | rly_od_integrity | rly_od_dropped | rly_od_bnd_trunc
                     | rly_od_init_trunc | rly_fv_done;
  wire rly_to_stopped = rly_od_bnd_stop | rly_fv_stop;
  wire rly_to_idle = rly_pe_abort | rly_od_abort | rly_fv_abort;
  wire rly_finish = rly_to_done | rly_to_stopped | rly_to_idle;
  wire rly_set_trunc = rly_od_bnd_trunc | rly_od_init_trunc | rly_fv_trunc;
  wire rly_set_integrity = rly_pe_integrity | rly_od_integrity;

  // phase launch
  wire rly_go_start = rly_idle & rly_start;
  wire rly_go_resume = rly_idle & rly_resume & ~rly_start;
  wire rly_launch_first = rly_go_start;
  wire rly_launch_later = rly_go_resume | rly_seq == SeqGap | rly_od_bnd_leg;
  wire rly_launch_check = rly_pe_check | rly_od_check;
  wire rly_launch_var = rly_od_var;
  wire rly_launch_init = rly_launch_first | rly_launch_later;
  wire rly_launch_pass = rly_launch_first | rly_launch_var;
  wire rly_launch = rly_launch_init | rly_launch_check | rly_launch_var;

  // leg key, three xorshift rounds
  function automatic [KeyW-1:0] leg_key;
    input [KeyW-1:0] seed;
    input [HB_WSEQ_W-1:0] wseq;
    input [LegNumW-1:0] leg;
    reg [KeyW-1:0] key;
    integer key_round;
    begin
      key = seed ^ {wseq, leg, LegKeyTag};
      for (key_round = 0; key_round < KeyRounds; key_round = key_round + 1) begin
        key = key ^ (key << 13);
        key = key ^ (key >> 17);
        key = key ^ (key << 5);
      end
      leg_key = key;
    end
  endfunction

  wire [LegNumW-1:0] rly_leg_num = rly_launch_first ? {LegNumW{1'b0}} : rly_legs;
  wire [KeyW-1:0] rly_leg_key_next = leg_key(rly_seed, rly_wseq, rly_leg_num);

  // engine state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_state_r <= HB_ESTATE_IDLE;
    end else if (rly_go_start | rly_go_resume) begin
      rly_state_r <= HB_ESTATE_RUNNING;
    end else if (rly_to_done) begin
      rly_state_r <= HB_ESTATE_DONE;
    end else if (rly_to_stopped) begin
      rly_state_r <= HB_ESTATE_STOPPED;
    end else if (rly_to_idle || (rly_halted && rly_release)) begin
      rly_state_r <= HB_ESTATE_IDLE;
    end
  end

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_seq <= SeqIdle;
    end else if (rly_finish) begin
      rly_seq <= SeqIdle;
    end else if (rly_launch) begin
      rly_seq <= SeqPhase;
    end else if (rly_pe_gap) begin
      rly_seq <= SeqGap;
    end else if (rly_pe_final) begin
      rly_seq <= SeqFinal;
    end else if (rly_od_hold) begin
      rly_seq <= SeqHold;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_kind       <= HB_PHASE_INIT;
      rly_mode       <= HB_VMODE_FIRST_INIT;
      rly_leg_zero_r <= 1'b1;
      rly_leg_key_r  <= {KeyW{1'b0}};
      rly_parity     <= 1'b0;
    end else begin
      if (rly_launch_init) begin
        rly_kind       <= HB_PHASE_INIT;
        rly_leg_zero_r <= rly_leg_num == {LegNumW{1'b0}};
        rly_leg_key_r  <= rly_leg_key_next;
      end else if (rly_launch_check) begin
        rly_kind <= HB_PHASE_CHECK;
      end else if (rly_launch_var) begin
        rly_kind <= HB_PHASE_VAR;
      end
      if (rly_launch_first) begin
        rly_mode <= HB_VMODE_FIRST_INIT;
      end else if (rly_launch_later) begin
        rly_mode <= HB_VMODE_LATER_INIT;
      end else if (rly_launch_var) begin
        rly_mode <= HB_VMODE_ITERATE;
      end
      if (rly_launch_pass) begin
        rly_parity <= ~rly_parity;
      end
    end
  end

  // scan context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_beside   <= BesideNone;
      rly_reason   <= ReasonCap;
      rly_abandon  <= 1'b0;
      rly_leg_over <= 1'b0;
    end else begin
      if (rly_pe_check) begin
        rly_beside <= BesideCheck;
      end else if (rly_pe_gap) begin
        rly_beside <= BesideInit;
      end else if (rly_pe_final) begin
        rly_beside <= BesideNone;
        rly_reason <= rly_pe_reason;
      end
      if (rly_scan_done) begin
        rly_abandon  <= rly_side_end_window;
        rly_leg_over <= rly_side_end_leg;
      end else if (rly_launch) begin
        rly_abandon  <= 1'b0;
        rly_leg_over <= 1'b0;
      end
    end
  end

  // requests, held to window end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_stop_r      <= 1'b0;
      rly_trunc_r     <= 1'b0;
      rly_abort_r     <= 1'b0;
      rly_integrity_r <= 1'b0;
    end else if (!rly_running || rly_finish) begin
      rly_stop_r      <= 1'b0;
      rly_trunc_r     <= 1'b0;
      rly_abort_r     <= 1'b0;
      rly_integrity_r <= 1'b0;
    end else begin
      rly_stop_r      <= rly_stop_pend;
      rly_trunc_r     <= rly_trunc_pend;
      rly_abort_r     <= rly_abort_pend;
      rly_integrity_r <= rly_integrity;
    end
  end

  // pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_phase_start_r <= 1'b0;
      rly_swap_r        <= 1'b0;
      rly_iter_tick_r   <= 1'b0;
      rly_leg_tick_r    <= 1'b0;
      rly_done_r        <= 1'b0;
    end else begin
      rly_phase_start_r <= rly_launch;
      rly_swap_r        <= rly_pass_end;
      rly_iter_tick_r   <= rly_pass_end & rly_kind_var;
      rly_leg_tick_r    <= rly_launch_later;
      rly_done_r        <= rly_to_done;
    end
  end

  // pass weight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_pass_weight <= {HB_WEIGHT_W{1'b0}};
      rly_pass_any    <= 1'b0;
    end else if (rly_launch_pass) begin
      rly_pass_weight <= {HB_WEIGHT_W{1'b0}};
      rly_pass_any    <= 1'b0;
    end else if (vnu_out_valid && rly_pass_active) begin
      rly_pass_weight <= rly_pass_weight
          + {{(HB_WEIGHT_W - HB_PASS_WEIGHT_W) {1'b0}}, vnu_out_weight};
      rly_pass_any <= rly_pass_any | vnu_out_any;
    end
  end

  // relay state word access
  wire rly_st_wr_hit = acc_wr_addr[HB_EACC_ADDR_W-1:StateSelW]
                       == HB_EA_STATE[HB_EACC_ADDR_W-1:StateSelW];
  wire rly_st_rd_hit = acc_rd_addr[HB_EACC_ADDR_W-1:StateSelW]
                       == HB_EA_STATE[HB_EACC_ADDR_W-1:StateSelW];
  wire [StateSelW-1:0] rly_st_wr_sel = acc_wr_addr[StateSelW-1:0];
  wire [StateSelW-1:0] rly_st_rd_sel = acc_rd_addr[StateSelW-1:0];
  wire rly_st_wr = acc_wr_valid & rly_idle & rly_st_wr_hit & ~rly_go_start;
  wire rly_st_wr_counts = rly_st_wr && rly_st_wr_sel == StWordCounts;
  wire rly_st_wr_sol = rly_st_wr && rly_st_wr_sel == StWordSol;
  wire rly_st_wr_unc = rly_st_wr && rly_st_wr_sel == StWordUnc;
  wire rly_st_rd = acc_rd_valid & ~rly_running & rly_st_rd_hit;

  // window counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_iter      <= {HB_ITER_W{1'b0}};
      rly_legs      <= {LegNumW{1'b0}};
      rly_leg_iter  <= {HB_LEGLEN_W{1'b0}};
      rly_sol_count <= {HB_SOL_W{1'b0}};
    end else if (rly_go_start) begin
      rly_iter      <= {HB_ITER_W{1'b0}};
      rly_legs      <= {{(LegNumW - 1) {1'b0}}, 1'b1};
      rly_leg_iter  <= {HB_LEGLEN_W{1'b0}};
      rly_sol_count <= {HB_SOL_W{1'b0}};
    end else if (rly_st_wr_counts) begin
      rly_iter      <= acc_wdata[StIterLsb+:HB_ITER_W];
      rly_legs      <= acc_wdata[StLegsLsb+:LegNumW];
      rly_leg_iter  <= acc_wdata[StLegIterLsb+:HB_LEGLEN_W];
      rly_sol_count <= acc_wdata[StSolLsb+:HB_SOL_W];
    end else begin
      if (rly_pass_end && rly_kind_var) begin
        rly_iter <= rly_iter_after;
      end
      if (rly_launch_init) begin
        rly_leg_iter <= {HB_LEGLEN_W{1'b0}};
      end else if (rly_pass_end && rly_kind_var) begin
        rly_leg_iter <= rly_leg_iter_after;
      end
      if (rly_launch_later) begin
        rly_legs <= rly_legs + 1'b1;
      end else if (rly_drop_leg) begin
        rly_legs <= rly_legs - 1'b1;
      end
      if (rly_scan_done && rly_rule_clean) begin
        rly_sol_count <= rly_sol_after[HB_SOL_W-1:0];
      end
    end
  end

  // kept decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_have_sol_r  <= 1'b0;
      rly_best_weight <= {HB_WEIGHT_W{1'b0}};
      rly_have_unc    <= 1'b0;
      rly_best_unsat  <= {HB_UNSAT_W{1'b0}};
    end else if (rly_go_start) begin
      rly_have_sol_r  <= 1'b0;
      rly_best_weight <= {HB_WEIGHT_W{1'b0}};
      rly_have_unc    <= 1'b0;
      rly_best_unsat  <= {HB_UNSAT_W{1'b0}};
    end else begin
      if (rly_st_wr_sol) begin
        rly_have_sol_r  <= acc_wdata[StKeptBit];
        rly_best_weight <= acc_wdata[HB_WEIGHT_W-1:0];
      end else if (rly_promote_sol) begin
        rly_have_sol_r  <= 1'b1;
        rly_best_weight <= rly_pass_weight;
      end
      if (rly_st_wr_unc) begin
        rly_have_unc   <= acc_wdata[StKeptBit];
        rly_best_unsat <= acc_wdata[HB_UNSAT_W-1:0];
      end else if (rly_promote_unc) begin
        rly_have_unc   <= 1'b1;
        rly_best_unsat <= rly_scan_unsat;
      end
    end
  end

  // result flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_res_zero      <= 1'b0;
      rly_res_integrity <= 1'b0;
      rly_res_trunc     <= 1'b0;
    end else if (rly_go_start || rly_go_resume) begin
      rly_res_zero      <= 1'b0;
      rly_res_integrity <= 1'b0;
      rly_res_trunc     <= 1'b0;
    end else begin
      if (rly_scan_done && rly_rule_zero) begin
        rly_res_zero <= 1'b1;
      end
      if (rly_set_integrity) begin
        rly_res_integrity <= 1'b1;
      end
      if (rly_set_trunc) begin
        rly_res_trunc <= 1'b1;
      end
    end
  end

  // state word read
  reg                 rly_st_rd_s1;
  reg                 rly_st_rd_s2;
  reg [StateSelW-1:0] rly_st_sel_s1;
  reg [StateSelW-1:0] rly_st_sel_s2;
  reg [HB_WORD_W-1:0] rly_st_data_s3;
  reg [HB_WORD_W-1:0] rly_st_word;

  always @(*) begin
    rly_st_word = {HB_WORD_W{1'b0}};
    case (rly_st_sel_s2)
      StWordCounts: begin
        rly_st_word[StIterLsb+:HB_ITER_W]      = rly_iter;
        rly_st_word[StLegsLsb+:LegNumW]        = rly_legs;
        rly_st_word[StSolLsb+:HB_SOL_W]        = rly_sol_count;
        rly_st_word[StLegIterLsb+:HB_LEGLEN_W] = rly_leg_iter;
      end
      StWordSol: begin
        rly_st_word[HB_WEIGHT_W-1:0] = rly_best_weight;
        rly_st_word[StKeptBit]       = rly_have_sol_r;
      end
      StWordUnc: begin
        rly_st_word[HB_UNSAT_W-1:0] = rly_best_unsat;
        rly_st_word[StKeptBit]      = rly_have_unc;
      end
      default: begin
        rly_st_word = {HB_WORD_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_st_rd_s1   <= 1'b0;
      rly_st_rd_s2   <= 1'b0;
      rly_st_sel_s1  <= {StateSelW{1'b0}};
      rly_st_sel_s2  <= {StateSelW{1'b0}};
      rly_st_data_s3 <= {HB_WORD_W{1'b0}};
    end else begin
      rly_st_rd_s1   <= rly_st_rd;
      rly_st_rd_s2   <= rly_st_rd_s1;
      rly_st_sel_s1  <= rly_st_rd_sel;
      rly_st_sel_s2  <= rly_st_sel_s1;
      rly_st_data_s3 <= rly_st_rd_s2 ? rly_st_word : {HB_WORD_W{1'b0}};
    end
  end

  // outputs
  assign rly_state = rly_state_r;
  assign rly_iter_tick = rly_iter_tick_r;
  assign rly_leg_tick = rly_leg_tick_r;
  assign rly_done = rly_done_r;
  assign rly_result = {
    {(HB_RESULT_W - HB_RES_TRUNC_BIT - 1) {1'b0}},
    rly_res_trunc,
    rly_res_integrity,
    rly_res_zero,
    ~rly_have_sol_r & ~rly_res_integrity,
    rly_sol_count,
    rly_legs[HB_LEG_W-1:0],
    rly_iter
  };

  assign phase_start = rly_phase_start_r;
  assign phase_kind = rly_kind;
  assign vnu_mode = rly_mode;
  assign vnu_leg_zero = rly_leg_zero_r;
  assign vnu_leg_key = rly_leg_key_r;
  assign vnu_marg_swap = rly_swap_r;

  assign rly_pass_active = rly_seq == SeqPhase && rly_is_pass;
  assign rly_pass_parity = rly_parity;
  assign rly_scan_go = rly_pe_scan;
  assign rly_have_sol = rly_have_sol_r;
  assign rly_acc_rd_open = ~rly_running;
  assign rly_acc_wr_open = rly_idle;
  assign rly_state_rdata = rly_st_data_s3;

endmodule
