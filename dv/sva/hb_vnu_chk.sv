// Bound checker of hb_vnu
module hb_vnu_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] vnu_mode,
    input logic          vnu_leg_zero,
    input logic [  31:0] vnu_leg_key,
    input logic          vnu_marg_swap,
    input logic          var_issue_valid,
    input logic [   5:0] var_issue_b,
    input logic          vnu_in_valid,
    input logic [   5:0] vnu_in_b,
    input logic          vnu_out_valid,
    input logic [   5:0] vnu_out_b,
    input logic [1535:0] vnu_out_data_v2c,
    input logic [ 511:0] vnu_out_meas_v2c,
    input logic [  95:0] vnu_out_dec,
    input logic [  12:0] vnu_out_weight,
    input logic          vnu_out_any,
    input logic          vnu_integrity_err,
    input logic          cx_rd_valid,
    input logic          cx_wr_valid,
    input logic [   5:0] cx_b,
    input logic [ 767:0] cx_rdata,
    // internal
    input logic          vnu_read_copy,
    input logic          vnu_marg_write_s5,
    input logic          vnu_write_copy_s5,
    // soft window
    input logic          vnu_soft,
    input logic [ 143:0] vnu_soft_table,
    input logic [   7:0] vnu_erase,
    input logic          code_wr_valid,
    input logic [   2:0] code_wr_round,
    input logic [ 575:0] code_wr_data,
    input logic [  35:0] meas_type_prior,
    input logic [ 287:0] meas_prior
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PASS_LAT = HB_VAR_RD_LAT + HB_VNU_LAT;

  function automatic logic word_canonical(input logic [HB_WORD_W-1:0] word);
    logic ok = 1'b1;
    for (int round = 0; round < HB_ROUNDS; round++) begin
      logic [HB_MSG_W-1:0] value = word[HB_MSG_W*round+:HB_MSG_W];
      case (value[HB_MSG_EXN_LSB+:HB_EXN_W])
        HB_EXN_ZERO: if (value != HB_MSG_ZERO) ok = 1'b0;
        HB_EXN_NORMAL: if (value[HB_MAG_W-1:0] == '0) ok = 1'b0;
        HB_EXN_INF: if (value[HB_MAG_W-1:0] != '0) ok = 1'b0;
        default: ok = 1'b0;
      endcase
    end
    return ok;
  endfunction

  function automatic logic outputs_canonical(input logic [HB_DPORT_BUS_W-1:0] data,
                                             input logic [HB_MEAS_BUS_W-1:0] meas);
    logic ok = 1'b1;
    for (int word = 0; word < HB_DATA_PORTS; word++) begin
      if (!word_canonical(data[HB_WORD_W*word+:HB_WORD_W])) ok = 1'b0;
    end
    for (int word = 0; word < 2 * HB_MEAS_LANES; word++) begin
      if (!word_canonical(meas[HB_WORD_W*word+:HB_WORD_W])) ok = 1'b0;
    end
    return ok;
  endfunction

  wire cx_access = cx_rd_valid || cx_wr_valid;

  // A variable cycle is in flight from its issue to its output. Mode and key
  // may still change in the cycle after an issue that starts a pass, so they
  // must hold only from two cycles after an issue on.
  logic [PASS_LAT-1:0] issue_history;

  always_ff @(posedge clk) begin
    if (!rst_n) issue_history <= '0;
    else issue_history <= {issue_history[PASS_LAT-2:0], var_issue_valid};
  end

  wire [31:0] flip_weight_max = HB_PRIOR_INF_WEIGHT * $countones(vnu_out_dec);
  wire pass_busy = var_issue_valid || (|issue_history);
  wire pass_settled = |issue_history[PASS_LAT-1:1];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // alignment and latency
  a_in_follows_issue :
  assert property (var_issue_valid |-> ##HB_VAR_RD_LAT vnu_in_valid);
  a_in_has_issue :
  assert property (vnu_in_valid |-> $past(
      var_issue_valid, HB_VAR_RD_LAT
  ) && vnu_in_b == $past(
      var_issue_b, HB_VAR_RD_LAT
  ));
  a_out_follows_in :
  assert property (vnu_in_valid |-> ##HB_VNU_LAT vnu_out_valid);
  a_out_has_in :
  assert property (vnu_out_valid |-> $past(
      vnu_in_valid, HB_VNU_LAT
  ) && vnu_out_b == $past(
      vnu_in_b, HB_VNU_LAT
  ));
  a_issue_range :
  assert property (var_issue_valid |-> int'(var_issue_b) < HB_VAR_CYCLES);

  // pass control
  a_mode_stable :
  assert property (pass_settled |-> $stable(vnu_mode));
  a_key_stable :
  assert property (pass_settled |-> $stable(vnu_leg_key) && $stable(vnu_leg_zero));
  a_mode_legal :
  assert property (pass_busy |-> vnu_mode != 2'd3);
  a_swap_between_phases :
  assert property (vnu_marg_swap |-> !pass_busy);

  // marginal copies
  a_copies_distinct :
  assert property (vnu_marg_write_s5 && (var_issue_valid || cx_access) |->
      vnu_write_copy_s5 != vnu_read_copy);
  a_access_idle :
  assert property (cx_access |-> !pass_busy);
  a_access_range :
  assert property (cx_access |-> int'(cx_b) < HB_VAR_CYCLES);
  a_access_one_way :
  assert property (!(cx_rd_valid && cx_wr_valid));

  // outputs
  a_canonical_out :
  assert property (vnu_out_valid |-> outputs_canonical(vnu_out_data_v2c, vnu_out_meas_v2c));
  a_any_flip :
  assert property (vnu_out_valid |-> vnu_out_any == (|vnu_out_dec));
  a_weight_bound :
  assert property (vnu_out_valid |-> int'(vnu_out_weight) <= flip_weight_max);
  a_integrity_with_output :
  assert property (vnu_integrity_err |-> vnu_out_valid);
  a_cx_rdata_zero :
  assert property (!$past(cx_rd_valid, HB_ECX_RD_LAT) |-> cx_rdata == '0);

  // Measurement priors, from a shadow of the code memory kept here: the type
  // prior, or in a soft window the table entry of the variable's code when
  // the type prior is finite, then the erasure rule.
  function automatic logic prior_finite(input logic [HB_PRIOR_W-1:0] prior);
    return !prior[HB_PRIOR_EXN_LSB+1];
  endfunction

  logic [HB_CODE_W-1:0] shadow_code[HB_MAX_CHECKS][HB_ROUNDS];

  always_ff @(posedge clk) begin
    if (code_wr_valid) begin
      for (int check = 0; check < HB_MAX_CHECKS; check++) begin
        shadow_code[check][code_wr_round] <= code_wr_data[HB_CODE_W*check+:HB_CODE_W];
      end
    end
  end

  function automatic logic meas_priors_ok(input logic [HB_VCYC_W-1:0] b);
    logic ok = 1'b1;
    for (int lane = 0; lane < HB_MEAS_LANES; lane++) begin
      for (int round = 0; round < HB_ROUNDS; round++) begin
        logic [HB_PRIOR_W-1:0] expected = meas_type_prior[HB_PRIOR_W*lane+:HB_PRIOR_W];
        if (vnu_soft && prior_finite(expected)) begin
          expected = vnu_soft_table[HB_PRIOR_W*shadow_code[HB_MEAS_LANES*b+lane][round]+:HB_PRIOR_W];
        end
        if (vnu_erase[round] && prior_finite(expected)) expected = '0;
        if (meas_prior[HB_PRIOR_W*(HB_ROUNDS*lane+round)+:HB_PRIOR_W] !== expected) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_meas_prior :
  assert property (vnu_in_valid |-> meas_priors_ok(vnu_in_b));
  a_code_write_outside_pass :
  assert property (code_wr_valid |-> !pass_busy);
  a_soft_held :
  assert property (pass_busy && $past(
      pass_busy
  ) |-> $stable(
      vnu_soft
  ) && $stable(
      vnu_soft_table
  ) && $stable(
      vnu_erase
  ));

  a_control_known :
  assert property (!$isunknown({vnu_out_valid, vnu_integrity_err, cx_rdata}));
  a_outputs_known :
  assert property (vnu_out_valid |-> !$isunknown(
      {vnu_out_b, vnu_out_dec, vnu_out_weight, vnu_out_any}
  ));

endmodule

bind hb_vnu hb_vnu_chk u_vnu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .vnu_mode(vnu_mode),
    .vnu_leg_zero(vnu_leg_zero),
    .vnu_leg_key(vnu_leg_key),
    .vnu_marg_swap(vnu_marg_swap),
    .var_issue_valid(var_issue_valid),
    .var_issue_b(var_issue_b),
    .vnu_in_valid(vnu_in_valid),
    .vnu_in_b(vnu_in_b),
    .vnu_out_valid(vnu_out_valid),
    .vnu_out_b(vnu_out_b),
    .vnu_out_data_v2c(vnu_out_data_v2c),
    .vnu_out_meas_v2c(vnu_out_meas_v2c),
    .vnu_out_dec(vnu_out_dec),
    .vnu_out_weight(vnu_out_weight),
    .vnu_out_any(vnu_out_any),
    .vnu_integrity_err(vnu_integrity_err),
    .cx_rd_valid(cx_rd_valid),
    .cx_wr_valid(cx_wr_valid),
    .cx_b(cx_b),
    .cx_rdata(cx_rdata),
    .vnu_read_copy(vnu_read_copy),
    .vnu_marg_write_s5(vnu_marg_write_s5),
    .vnu_write_copy_s5(vnu_write_copy_s5),
    .vnu_soft(vnu_soft),
    .vnu_soft_table(vnu_soft_table),
    .vnu_erase(vnu_erase),
    .code_wr_valid(code_wr_valid),
    .code_wr_round(code_wr_round),
    .code_wr_data(code_wr_data),
    .meas_type_prior({
      g_lane[11].lane_prior_s3,
      g_lane[10].lane_prior_s3,
      g_lane[9].lane_prior_s3,
      g_lane[8].lane_prior_s3
    }),
    .meas_prior({
      g_lane[11].g_round[7].node_prior_s3,
      g_lane[11].g_round[6].node_prior_s3,
      g_lane[11].g_round[5].node_prior_s3,
      g_lane[11].g_round[4].node_prior_s3,
      g_lane[11].g_round[3].node_prior_s3,
      g_lane[11].g_round[2].node_prior_s3,
      g_lane[11].g_round[1].node_prior_s3,
      g_lane[11].g_round[0].node_prior_s3,
      g_lane[10].g_round[7].node_prior_s3,
      g_lane[10].g_round[6].node_prior_s3,
      g_lane[10].g_round[5].node_prior_s3,
      g_lane[10].g_round[4].node_prior_s3,
      g_lane[10].g_round[3].node_prior_s3,
      g_lane[10].g_round[2].node_prior_s3,
      g_lane[10].g_round[1].node_prior_s3,
      g_lane[10].g_round[0].node_prior_s3,
      g_lane[9].g_round[7].node_prior_s3,
      g_lane[9].g_round[6].node_prior_s3,
      g_lane[9].g_round[5].node_prior_s3,
      g_lane[9].g_round[4].node_prior_s3,
      g_lane[9].g_round[3].node_prior_s3,
      g_lane[9].g_round[2].node_prior_s3,
      g_lane[9].g_round[1].node_prior_s3,
      g_lane[9].g_round[0].node_prior_s3,
      g_lane[8].g_round[7].node_prior_s3,
      g_lane[8].g_round[6].node_prior_s3,
      g_lane[8].g_round[5].node_prior_s3,
      g_lane[8].g_round[4].node_prior_s3,
      g_lane[8].g_round[3].node_prior_s3,
      g_lane[8].g_round[2].node_prior_s3,
      g_lane[8].g_round[1].node_prior_s3,
      g_lane[8].g_round[0].node_prior_s3
    })
);
