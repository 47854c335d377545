// One check-node update: a single check in a single round.
// The first stage forms the sign total and the two smallest finite magnitudes
// with the index of the first, using a three-level merge tree. The second
// stage applies the Gaussian-log correction and the offset to both minima,
// saturates them and writes every edge back canonically.
module hb_cnu_node (
    input  wire        clk,
    input  wire        node_load_s0,
    input  wire        node_load_s1,
    input  wire [63:0] node_v2c,
    input  wire        node_syn,
    input  wire [ 3:0] node_offset,
    output reg  [63:0] node_c2v
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  `include "hb_corr_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EDGES = HB_SLOTS;
  localparam integer INDEX_W = 3;
  // A magnitude key is 6 bits wide so that 32 can stand for "no finite input".
  localparam integer KEY_W = HB_MAG_W + 1;
  localparam [KEY_W-1:0] KEY_NONE = {1'b1, {HB_MAG_W{1'b0}}};
  localparam integer PAIRS = EDGES / 2;
  localparam integer QUADS = EDGES / 4;

  // edge keys and signs
  integer key_edge;
  reg [KEY_W*EDGES-1:0] cnu_key_s0;
  reg [EDGES-1:0] cnu_sign_s0;
  reg cnu_total_s0;

  always @(*) begin
    cnu_total_s0 = node_syn;
    for (key_edge = 0; key_edge < EDGES; key_edge = key_edge + 1) begin
      cnu_sign_s0[key_edge] = node_v2c[HB_MSG_W*key_edge+HB_MSG_SIGN];
      cnu_total_s0 = cnu_total_s0 ^ cnu_sign_s0[key_edge];
      case (node_v2c[HB_MSG_W*key_edge+HB_MSG_EXN_LSB+:HB_EXN_W])
        HB_EXN_ZERO: cnu_key_s0[KEY_W*key_edge+:KEY_W] = {KEY_W{1'b0}};
        HB_EXN_NORMAL:
        cnu_key_s0[KEY_W*key_edge+:KEY_W] = {1'b0, node_v2c[HB_MSG_W*key_edge+:HB_MAG_W]};
        default: cnu_key_s0[KEY_W*key_edge+:KEY_W] = KEY_NONE;
      endcase
    end
  end

  // merge tree, lower indices left
  wire [KEY_W*PAIRS-1:0] pair_min1_s0;
  wire [KEY_W*PAIRS-1:0] pair_min2_s0;
  wire [PAIRS-1:0] pair_index_s0;
  wire [KEY_W*QUADS-1:0] quad_min1_s0;
  wire [KEY_W*QUADS-1:0] quad_min2_s0;
  wire [2*QUADS-1:0] quad_index_s0;
  wire [KEY_W-1:0] cnu_min1_s0;
  wire [KEY_W-1:0] cnu_min2_s0;
  wire [INDEX_W-1:0] cnu_index_s0;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [KEY_W-1:0] left_key = cnu_key_s0[KEY_W*(2*pair)+:KEY_W];
      wire [KEY_W-1:0] right_key = cnu_key_s0[KEY_W*(2*pair+1)+:KEY_W];
      wire right_wins = right_key < left_key;
      assign pair_min1_s0[KEY_W*pair+:KEY_W] = right_wins ? right_key : left_key;
      assign pair_min2_s0[KEY_W*pair+:KEY_W] = right_wins ? left_key : right_key;
      assign pair_index_s0[pair] = right_wins;
    end

    for (pair = 0; pair < QUADS; pair = pair + 1) begin : g_quad
      wire [KEY_W-1:0] left_min1 = pair_min1_s0[KEY_W*(2*pair)+:KEY_W];
      wire [KEY_W-1:0] left_min2 = pair_min2_s0[KEY_W*(2*pair)+:KEY_W];
      wire [KEY_W-1:0] right_min1 = pair_min1_s0[KEY_W*(2*pair+1)+:KEY_W];
      wire [KEY_W-1:0] right_min2 = pair_min2_s0[KEY_W*(2*pair+1)+:KEY_W];
      wire right_wins = right_min1 < left_min1;
      wire [KEY_W-1:0] left_second = (left_min2 < right_min1) ? left_min2 : right_min1;
      wire [KEY_W-1:0] right_second = (right_min2 < left_min1) ? right_min2 : left_min1;
      assign quad_min1_s0[KEY_W*pair+:KEY_W] = right_wins ? right_min1 : left_min1;
      assign quad_min2_s0[KEY_W*pair+:KEY_W] = right_wins ? right_second : left_second;
      assign quad_index_s0[2*pair+:2] = right_wins ?
          {1'b1, pair_index_s0[2*pair+1]} : {1'b0, pair_index_s0[2*pair]};
    end
  endgenerate

  wire [KEY_W-1:0] lower_min1_s0 = quad_min1_s0[0+:KEY_W];
  wire [KEY_W-1:0] lower_min2_s0 = quad_min2_s0[0+:KEY_W];
  wire [KEY_W-1:0] upper_min1_s0 = quad_min1_s0[KEY_W+:KEY_W];
  wire [KEY_W-1:0] upper_min2_s0 = quad_min2_s0[KEY_W+:KEY_W];
  wire upper_wins_s0 = upper_min1_s0 < lower_min1_s0;
  wire [KEY_W-1:0] lower_second_s0 = (lower_min2_s0 < upper_min1_s0) ?
      lower_min2_s0 : upper_min1_s0;
  wire [KEY_W-1:0] upper_second_s0 = (upper_min2_s0 < lower_min1_s0) ?
      upper_min2_s0 : lower_min1_s0;

  assign cnu_min1_s0  = upper_wins_s0 ? upper_min1_s0 : lower_min1_s0;
  assign cnu_min2_s0  = upper_wins_s0 ? upper_second_s0 : lower_second_s0;
  assign cnu_index_s0 = upper_wins_s0 ? {1'b1, quad_index_s0[3:2]} : {1'b0, quad_index_s0[1:0]};

  // stage 1 registers
  reg [  KEY_W-1:0] cnu_min1_s1;
  reg [  KEY_W-1:0] cnu_min2_s1;
  reg [INDEX_W-1:0] cnu_index_s1;
  reg [  EDGES-1:0] cnu_out_sign_s1;

  always @(posedge clk) begin
    if (node_load_s0) begin
      cnu_min1_s1 <= cnu_min1_s0;
      cnu_min2_s1 <= cnu_min2_s0;
      cnu_index_s1 <= cnu_index_s0;
      cnu_out_sign_s1 <= cnu_sign_s0 ^ {EDGES{cnu_total_s0}};
    end
  end

  // correction, zero without two minima
  wire cnu_has_min1_s1 = ~cnu_min1_s1[HB_MAG_W];
  wire cnu_has_min2_s1 = ~cnu_min2_s1[HB_MAG_W];
  wire [HB_MAG_W-1:0] cnu_mag1_s1 = cnu_min1_s1[HB_MAG_W-1:0];
  wire [HB_MAG_W-1:0] cnu_mag2_s1 = cnu_min2_s1[HB_MAG_W-1:0];
  wire [HB_CORR_INDEX_W-1:0] cnu_sum_index_s1 = {1'b0, cnu_mag2_s1} + {1'b0, cnu_mag1_s1};
  wire [HB_CORR_INDEX_W-1:0] cnu_diff_index_s1 = {1'b0, cnu_mag2_s1} - {1'b0, cnu_mag1_s1};
  wire [HB_CORR_W-1:0] cnu_corr_sum_s1 = HB_CORR_TABLE[HB_CORR_W*cnu_sum_index_s1+:HB_CORR_W];
  wire [HB_CORR_W-1:0] cnu_corr_diff_s1 = HB_CORR_TABLE[HB_CORR_W*cnu_diff_index_s1+:HB_CORR_W];
  wire [HB_CORR_W-1:0] cnu_corr_s1 = cnu_has_min2_s1 ? (cnu_corr_diff_s1 - cnu_corr_sum_s1) :
      {HB_CORR_W{1'b0}};

  // Both results are at most 31 because the correction and offset only subtract,
  // so only the lower clamp is needed.
  localparam integer DIFF_W = HB_MAG_W + 2;
  wire [DIFF_W-1:0] cnu_less_s1 = {{(DIFF_W - HB_CORR_W) {1'b0}}, cnu_corr_s1} +
      {{(DIFF_W - HB_OFFSET_W) {1'b0}}, node_offset};
  wire [DIFF_W-1:0] cnu_diff1_s1 = {{(DIFF_W - HB_MAG_W) {1'b0}}, cnu_mag1_s1} - cnu_less_s1;
  wire [DIFF_W-1:0] cnu_diff2_s1 = {{(DIFF_W - HB_MAG_W) {1'b0}}, cnu_mag2_s1} - cnu_less_s1;
  wire [HB_MAG_W-1:0] cnu_out1_s1 = cnu_diff1_s1[DIFF_W-1] ? {HB_MAG_W{1'b0}} :
      cnu_diff1_s1[HB_MAG_W-1:0];
  wire [HB_MAG_W-1:0] cnu_out2_s1 = cnu_diff2_s1[DIFF_W-1] ? {HB_MAG_W{1'b0}} :
      cnu_diff2_s1[HB_MAG_W-1:0];

  // canonical outputs
  integer out_edge;
  reg [HB_MSG_W*EDGES-1:0] cnu_c2v_s1;
  reg edge_is_min_s1;
  reg edge_has_base_s1;
  reg [HB_MAG_W-1:0] edge_mag_s1;

  always @(*) begin
    for (out_edge = 0; out_edge < EDGES; out_edge = out_edge + 1) begin
      edge_is_min_s1 = cnu_index_s1 == out_edge[INDEX_W-1:0];
      edge_has_base_s1 = edge_is_min_s1 ? cnu_has_min2_s1 : cnu_has_min1_s1;
      edge_mag_s1 = edge_is_min_s1 ? cnu_out2_s1 : cnu_out1_s1;
      if (!edge_has_base_s1) begin
        cnu_c2v_s1[HB_MSG_W*out_edge+:HB_MSG_W] = {
          HB_EXN_INF, cnu_out_sign_s1[out_edge], {HB_MAG_W{1'b0}}
        };
      end else if (edge_mag_s1 == {HB_MAG_W{1'b0}}) begin
        cnu_c2v_s1[HB_MSG_W*out_edge+:HB_MSG_W] = HB_MSG_ZERO;
      end else begin
        cnu_c2v_s1[HB_MSG_W*out_edge+:HB_MSG_W] = {
          HB_EXN_NORMAL, cnu_out_sign_s1[out_edge], edge_mag_s1
        };
      end
    end
  end

  always @(posedge clk) begin
    if (node_load_s1) begin
      node_c2v <= cnu_c2v_s1;
    end
  end

endmodule
