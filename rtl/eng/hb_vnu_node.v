// One variable-node update: a single variable in a single round.
// The mixed prior is split as lam = (gamma*M_prev + (32-gamma)*L0 + 16) >>> 5 so
// that the product with M_prev can be formed before the C2V words and the type
// arrive. The last stage turns the full-width marginal into the V2C messages,
// the decision, the weight term and the marginal to store.
module hb_vnu_node #(
    parameter integer EDGES = 3
) (
    input  wire               clk,
    input  wire               node_load_s1,
    input  wire               node_load_s2,
    input  wire               node_load_s3,
    input  wire               node_load_s4,
    input  wire [        5:0] node_gamma_s1,
    input  wire [        7:0] node_mprev_s2,
    input  wire               node_first_s3,
    input  wire               node_init_s3,
    input  wire [        8:0] node_prior_s3,
    input  wire [8*EDGES-1:0] node_c2v_s3,
    output wire               node_invalid_s3,
    output wire               node_dec_s4,
    output wire [        6:0] node_weight_s4,
    output reg  [8*EDGES-1:0] node_v2c,
    output reg  [        7:0] node_marg
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // value widths in message LSBs
  localparam integer VALUE_W = HB_MAG_W + 1;
  localparam integer PRIOR_VALUE_W = HB_PRIOR_MAG_W + 1;
  localparam integer COMP_W = HB_GAMMA_W + 1;
  localparam integer PRODUCT_W = HB_GAMMA_W + HB_MARG_W;
  localparam integer MIX_W = PRODUCT_W + 1;
  localparam integer SUM_W = MIX_W - HB_GAMMA_FRAC;
  localparam integer MARG_FULL_W = 10;
  localparam integer V2C_FULL_W = MARG_FULL_W + 1;
  localparam integer WEIGHT_W = 7;
  localparam signed [MIX_W-1:0] ROUNDING = 1 << (HB_GAMMA_FRAC - 1);
  localparam [COMP_W-1:0] GAMMA_ONE = 1 << HB_GAMMA_FRAC;
  localparam integer V2C_LOW_VALUE = -HB_MAG_MAX;
  localparam signed [V2C_FULL_W-1:0] V2C_HIGH = HB_MAG_MAX[V2C_FULL_W-1:0];
  localparam signed [V2C_FULL_W-1:0] V2C_LOW = V2C_LOW_VALUE[V2C_FULL_W-1:0];
  localparam signed [MARG_FULL_W-1:0] MARG_HIGH = HB_MARG_MAX[MARG_FULL_W-1:0];
  localparam signed [MARG_FULL_W-1:0] MARG_LOW = HB_MARG_MIN[MARG_FULL_W-1:0];

  // stage 2: strength
  reg signed [HB_GAMMA_W-1:0] vnu_gamma_s2;

  always @(posedge clk) begin
    if (node_load_s1) begin
      vnu_gamma_s2 <= node_gamma_s1;
    end
  end

  // stage 3: gamma products
  reg signed [MIX_W-1:0] vnu_memory_s3;
  reg [COMP_W-1:0] vnu_keep_s3;

  always @(posedge clk) begin
    if (node_load_s2) begin
      vnu_memory_s3 <= vnu_gamma_s2 * $signed(node_mprev_s2) + ROUNDING;
      vnu_keep_s3   <= GAMMA_ONE - {vnu_gamma_s2[HB_GAMMA_W-1], vnu_gamma_s2};
    end
  end

  // prior
  wire [HB_EXN_W-1:0] prior_exn_s3 = node_prior_s3[HB_PRIOR_EXN_LSB+:HB_EXN_W];
  wire prior_sign_s3 = node_prior_s3[HB_PRIOR_SIGN];
  wire [HB_PRIOR_MAG_W-1:0] prior_mag_s3 = node_prior_s3[HB_PRIOR_MAG_W-1:0];
  // An invalid prior is treated as pinned so that no invalid tag leaves the node.
  wire prior_pinned_s3 = prior_exn_s3[1];
  wire prior_zero_s3 = prior_exn_s3 == HB_EXN_ZERO;
  wire signed [PRIOR_VALUE_W-1:0] prior_abs_s3 = {1'b0, prior_mag_s3};
  wire signed [PRIOR_VALUE_W-1:0] prior_value_s3 = prior_zero_s3 ? {PRIOR_VALUE_W{1'b0}} :
      prior_sign_s3 ? -prior_abs_s3 : prior_abs_s3;
  wire [WEIGHT_W-1:0] prior_weight_s3 = prior_pinned_s3 ? HB_PRIOR_INF_WEIGHT[WEIGHT_W-1:0] :
      prior_zero_s3 ? {WEIGHT_W{1'b0}} : {1'b0, prior_mag_s3};

  // mixed prior
  wire signed [COMP_W:0] vnu_keep_signed_s3 = {1'b0, vnu_keep_s3};
  /* verilator lint_off UNUSEDSIGNAL */
  // The low HB_GAMMA_FRAC bits are the remainder of the >>> 5 and are dropped.
  wire signed [MIX_W-1:0] vnu_mix_s3 = vnu_memory_s3 + vnu_keep_signed_s3 * prior_value_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] vnu_mixed_s3 = vnu_mix_s3[MIX_W-1:HB_GAMMA_FRAC];
  wire signed [SUM_W-1:0] vnu_lam_s3 = node_first_s3 ?
      {{(SUM_W - PRIOR_VALUE_W) {prior_value_s3[PRIOR_VALUE_W-1]}}, prior_value_s3} : vnu_mixed_s3;

  // C2V values, infinity as 31
  integer in_edge;
  reg signed [VALUE_W*EDGES-1:0] vnu_value_s3;
  reg signed [MARG_FULL_W-1:0] vnu_c2v_sum_s3;
  reg vnu_c2v_invalid_s3;
  reg [HB_MSG_W-1:0] c2v_msg;
  reg signed [VALUE_W-1:0] c2v_value;

  always @(*) begin
    vnu_c2v_sum_s3 = {MARG_FULL_W{1'b0}};
    vnu_c2v_invalid_s3 = 1'b0;
    for (in_edge = 0; in_edge < EDGES; in_edge = in_edge + 1) begin
      c2v_msg = node_c2v_s3[HB_MSG_W*in_edge+:HB_MSG_W];
      case (c2v_msg[HB_MSG_EXN_LSB+:HB_EXN_W])
        HB_EXN_NORMAL: c2v_value = {1'b0, c2v_msg[HB_MAG_W-1:0]};
        HB_EXN_INF: c2v_value = HB_MAG_MAX[VALUE_W-1:0];
        default: c2v_value = {VALUE_W{1'b0}};
      endcase
      if (c2v_msg[HB_MSG_SIGN]) begin
        c2v_value = -c2v_value;
      end
      if (node_init_s3) begin
        c2v_value = {VALUE_W{1'b0}};
      end else if (c2v_msg[HB_MSG_EXN_LSB+:HB_EXN_W] == HB_EXN_INVALID) begin
        vnu_c2v_invalid_s3 = 1'b1;
      end
      vnu_value_s3[VALUE_W*in_edge+:VALUE_W] = c2v_value;
      vnu_c2v_sum_s3 = vnu_c2v_sum_s3 +
          {{(MARG_FULL_W - VALUE_W) {c2v_value[VALUE_W-1]}}, c2v_value};
    end
  end

  assign node_invalid_s3 = vnu_c2v_invalid_s3 | (prior_exn_s3 == HB_EXN_INVALID);

  // stage 4: full-width marginal
  reg signed [MARG_FULL_W-1:0] vnu_marg_s4;
  reg [VALUE_W*EDGES-1:0] vnu_value_s4;
  reg vnu_pinned_s4;
  reg vnu_pin_sign_s4;
  reg [WEIGHT_W-1:0] vnu_weight_s4;

  always @(posedge clk) begin
    if (node_load_s3) begin
      vnu_marg_s4 <= {{(MARG_FULL_W - SUM_W) {vnu_lam_s3[SUM_W-1]}}, vnu_lam_s3} + vnu_c2v_sum_s3;
      vnu_value_s4 <= vnu_value_s3;
      vnu_pinned_s4 <= prior_pinned_s3;
      vnu_pin_sign_s4 <= prior_sign_s3;
      vnu_weight_s4 <= prior_weight_s3;
    end
  end

  // decision and weight term
  assign node_dec_s4 = vnu_pinned_s4 ? vnu_pin_sign_s4 : vnu_marg_s4[MARG_FULL_W-1];
  assign node_weight_s4 = node_dec_s4 ? vnu_weight_s4 : {WEIGHT_W{1'b0}};

  // V2C messages
  integer out_edge;
  reg [HB_MSG_W*EDGES-1:0] vnu_v2c_s4;
  reg signed [V2C_FULL_W-1:0] v2c_full;
  reg [HB_MAG_W-1:0] v2c_mag;

  always @(*) begin
    for (out_edge = 0; out_edge < EDGES; out_edge = out_edge + 1) begin
      v2c_full = {vnu_marg_s4[MARG_FULL_W-1], vnu_marg_s4} - {
        {(V2C_FULL_W - VALUE_W) {vnu_value_s4[VALUE_W*out_edge+VALUE_W-1]}},
        vnu_value_s4[VALUE_W*out_edge+:VALUE_W]
      };
      if (v2c_full[V2C_FULL_W-1]) begin
        v2c_mag = (v2c_full < V2C_LOW) ? HB_MAG_MAX[HB_MAG_W-1:0] : -v2c_full[HB_MAG_W-1:0];
      end else begin
        v2c_mag = (v2c_full > V2C_HIGH) ? HB_MAG_MAX[HB_MAG_W-1:0] : v2c_full[HB_MAG_W-1:0];
      end
      if (vnu_pinned_s4) begin
        vnu_v2c_s4[HB_MSG_W*out_edge+:HB_MSG_W] = {HB_EXN_INF, vnu_pin_sign_s4, {HB_MAG_W{1'b0}}};
      end else if (v2c_mag == {HB_MAG_W{1'b0}}) begin
        vnu_v2c_s4[HB_MSG_W*out_edge+:HB_MSG_W] = HB_MSG_ZERO;
      end else begin
        vnu_v2c_s4[HB_MSG_W*out_edge+:HB_MSG_W] = {HB_EXN_NORMAL, v2c_full[V2C_FULL_W-1], v2c_mag};
      end
    end
  end

  // marginal to store
  reg [HB_MARG_W-1:0] vnu_store_s4;

  always @(*) begin
    if (vnu_pinned_s4) begin
      vnu_store_s4 = vnu_pin_sign_s4 ? HB_MARG_MIN[HB_MARG_W-1:0] : HB_MARG_MAX[HB_MARG_W-1:0];
    end else if (vnu_marg_s4 < MARG_LOW) begin
      vnu_store_s4 = HB_MARG_MIN[HB_MARG_W-1:0];
    end else if (vnu_marg_s4 > MARG_HIGH) begin
      vnu_store_s4 = HB_MARG_MAX[HB_MARG_W-1:0];
    end else begin
      vnu_store_s4 = vnu_marg_s4[HB_MARG_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (node_load_s4) begin
      node_v2c  <= vnu_v2c_s4;
      node_marg <= vnu_store_s4;
    end
  end

endmodule
