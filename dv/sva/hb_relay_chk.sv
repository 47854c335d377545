// Bound checker of hb_relay
module hb_relay_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rly_start,
    input logic        rly_resume,
    input logic [ 1:0] rly_state,
    input logic        rly_done,
    input logic [ 7:0] rly_cap,
    input logic        phase_start,
    input logic [ 1:0] phase_kind,
    input logic        phase_done,
    input logic [ 1:0] vnu_mode,
    input logic        vnu_marg_swap,
    input logic        par_valid,
    input logic [47:0] par_en,
    input logic        rly_pass_active,
    input logic        rly_pass_parity,
    input logic        rly_scan_go,
    input logic        rly_scan_busy,
    input logic        rly_scan_sel,
    input logic [ 2:0] rly_seq,
    input logic [ 1:0] rly_beside,
    input logic [ 1:0] rly_reason,
    input logic [ 7:0] rly_iter,
    input logic [ 1:0] rly_region_even,
    input logic [ 1:0] rly_region_odd,
    input logic [ 1:0] rly_region_sol,
    input logic [ 1:0] rly_region_unc
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] SeqLast = 3'd4;
  localparam logic [1:0] BesideLast = 2'd2;
  localparam logic [1:0] ReasonLast = 2'd2;
  localparam int LegSpanW = 8;

  // phase in flight and last kind
  logic chk_busy;
  logic chk_seen;
  logic [1:0] chk_last_kind;
  logic [1:0] chk_last_mode;

  // one-cycle history
  logic chk_start_q;
  logic chk_resume_q;
  logic chk_wrote_end_q;
  logic chk_running_q;

  // cycles since the last phase end, start or resume
  logic [LegSpanW-1:0] chk_leg_span;

  wire chk_start_check = phase_start && phase_kind == HB_PHASE_CHECK;
  wire chk_start_var = phase_start && phase_kind == HB_PHASE_VAR;
  wire chk_start_first = phase_start && phase_kind == HB_PHASE_INIT
                         && vnu_mode == HB_VMODE_FIRST_INIT;
  wire chk_start_later = phase_start && phase_kind == HB_PHASE_INIT
                         && vnu_mode == HB_VMODE_LATER_INIT;
  wire chk_last_first = chk_last_kind == HB_PHASE_INIT && chk_last_mode == HB_VMODE_FIRST_INIT;
  wire chk_last_wrote = chk_last_kind == HB_PHASE_VAR || chk_last_first;
  wire chk_wrote_end = phase_done && chk_busy && chk_last_wrote;
  wire chk_running = rly_state == HB_ESTATE_RUNNING;
  wire chk_launch_pulse = rly_state == HB_ESTATE_IDLE && (rly_start || rly_resume);
  wire chk_init_end = phase_done && chk_busy && chk_last_kind == HB_PHASE_INIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy        <= 1'b0;
      chk_seen        <= 1'b0;
      chk_last_kind   <= HB_PHASE_INIT;
      chk_last_mode   <= HB_VMODE_FIRST_INIT;
      chk_start_q     <= 1'b0;
      chk_resume_q    <= 1'b0;
      chk_wrote_end_q <= 1'b0;
      chk_running_q   <= 1'b0;
    end else begin
      if (phase_start) begin
        chk_busy      <= 1'b1;
        chk_seen      <= 1'b1;
        chk_last_kind <= phase_kind;
        chk_last_mode <= vnu_mode;
      end else if (phase_done) begin
        chk_busy <= 1'b0;
      end
      chk_start_q     <= rly_start;
      chk_resume_q    <= rly_resume;
      chk_wrote_end_q <= chk_wrote_end;
      chk_running_q   <= chk_running;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_leg_span <= '0;
    end else if (chk_launch_pulse || phase_done) begin
      chk_leg_span <= LegSpanW'(1);
    end else if (chk_leg_span != '1) begin
      chk_leg_span <= chk_leg_span + 1'b1;
    end
  end

  // phase handshake
  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) phase_start |-> !chk_busy);
  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_done |-> chk_busy);
  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n) phase_start |-> chk_running);
  a_quiet_when_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_running |-> !chk_busy && !rly_scan_busy);
  a_phase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_busy |-> phase_kind == chk_last_kind && vnu_mode == chk_last_mode);

  // phase order
  a_check_after_variable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_start_check |-> chk_seen && chk_last_kind != HB_PHASE_CHECK);
  a_var_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_start_var |-> chk_seen && chk_last_kind == HB_PHASE_CHECK);
  a_first_init_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) chk_start_first |-> chk_start_q);
  a_later_init_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_start_later |-> chk_resume_q || chk_last_kind != HB_PHASE_INIT);
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start |-> phase_kind != 2'd3 && vnu_mode != 2'd3);

  // marginal swaps
  a_swap_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wrote_end |=> vnu_marg_swap);
  a_swap_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_marg_swap |-> chk_wrote_end_q);
  a_swap_before_later_init :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_marg_swap |-> !chk_start_later);

  // leg cost
  // The scheduler charges HB_LEG_COST for every initial pass, so a pass may
  // end no later than that after the start or resume pulse, or after the
  // phase it follows, which is the leg's last pass or a dropped check phase.
  a_leg_within_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_init_end |-> chk_leg_span <= LegSpanW'(HB_LEG_COST));

  // scans
  a_scan_starts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rly_scan_go |-> !rly_scan_busy);
  a_scan_at_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n) rly_scan_go |-> chk_wrote_end);
  a_scan_before_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_valid && (|par_en) && rly_pass_active |->
      !(rly_scan_busy && rly_scan_sel == rly_pass_parity));
  a_parity_held_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      rly_scan_busy |-> rly_pass_parity == rly_scan_sel);

  // region roles stay a permutation
  a_regions_permute :
  assert property (@(posedge clk) disable iff (!rst_n)
      rly_region_even != rly_region_odd && rly_region_even != rly_region_sol
      && rly_region_even != rly_region_unc && rly_region_odd != rly_region_sol
      && rly_region_odd != rly_region_unc && rly_region_sol != rly_region_unc);

  // counters and encodings
  a_iter_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_running && rly_cap != 8'd0 |-> rly_iter <= rly_cap);
  a_seq_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rly_seq <= SeqLast && rly_beside <= BesideLast && rly_reason <= ReasonLast);
  a_seq_idle_when_ended :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_running |-> rly_seq == 3'd0);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) rly_done |=> !rly_done);
  a_done_leaves_running :
  assert property (@(posedge clk) disable iff (!rst_n) rly_done |-> !chk_running && chk_running_q);

endmodule

bind hb_relay hb_relay_chk u_relay_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rly_start      (rly_start),
    .rly_resume     (rly_resume),
    .rly_state      (rly_state),
    .rly_done       (rly_done),
    .rly_cap        (rly_cap),
    .phase_start    (phase_start),
    .phase_kind     (phase_kind),
    .phase_done     (phase_done),
    .vnu_mode       (vnu_mode),
    .vnu_marg_swap  (vnu_marg_swap),
    .par_valid      (par_valid),
    .par_en         (par_en),
    .rly_pass_active(rly_pass_active),
    .rly_pass_parity(rly_pass_parity),
    .rly_scan_go    (rly_scan_go),
    .rly_scan_busy  (rly_scan_busy),
    .rly_scan_sel   (u_parity.rly_scan_sel),
    .rly_seq        (u_seq.rly_seq),
    .rly_beside     (u_seq.rly_beside),
    .rly_reason     (u_seq.rly_reason),
    .rly_iter       (u_seq.rly_iter),
    .rly_region_even(u_dec.rly_region_even),
    .rly_region_odd (u_dec.rly_region_odd),
    .rly_region_sol (u_dec.rly_region_sol),
    .rly_region_unc (u_dec.rly_region_unc)
);
