// Converts a binary32 error probability into the 9-bit prior in three stages.
// Stage 1 classifies the value and, above one half, forms 1 - p, which is
// exact in binary32. Stage 2 compares the magnitude against the 63 rounded
// thresholds as bit patterns, and stage 3 counts the thresholds not exceeded.
module hb_prior_conv (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        conv_in_valid,
    input  wire [31:0] conv_in_bits,
    output wire        conv_out_valid,
    output wire        conv_out_invalid,
    output wire [ 8:0] conv_out_prior
);
  `include "hb_defs.vh"
  `include "hb_prior_thresholds.vh"

  localparam integer FLOAT_W = 32;
  localparam integer MAG_W = 31;
  localparam integer FRAC_W = 23;
  localparam integer EXP_W = 8;
  localparam integer SIGNIF_W = 24;
  localparam [EXP_W-1:0] EXP_HALF = 8'd126;
  localparam [EXP_W-1:0] EXP_SPECIAL = 8'd255;
  localparam [EXP_W-1:0] EXP_BASE = 8'd103;
  localparam [MAG_W-1:0] MAG_ONE = 31'h3F80_0000;
  localparam [SIGNIF_W-1:0] SIGNIF_ONE = 24'h80_0000;
  localparam integer COUNT_W = 6;

  // stage 1: classify and fold
  wire in_sign = conv_in_bits[FLOAT_W-1];
  wire [MAG_W-1:0] in_mag = conv_in_bits[MAG_W-1:0];
  wire [EXP_W-1:0] in_exp = conv_in_bits[MAG_W-1:FRAC_W];
  wire [FRAC_W-1:0] in_frac = conv_in_bits[FRAC_W-1:0];

  wire in_zero = (in_mag == {MAG_W{1'b0}});
  wire in_invalid = (in_sign && !in_zero) || (in_exp == EXP_SPECIAL) || (in_mag > MAG_ONE);
  wire in_one = !in_sign && (in_mag == MAG_ONE);
  wire in_upper = (in_exp == EXP_HALF);

  // 1 - p = (2^23 - frac) * 2^-24 for p in [0.5, 1)
  wire [SIGNIF_W-1:0] rest = SIGNIF_ONE - {1'b0, in_frac};

  reg [4:0] rest_msb;
  integer bit_index;
  always @(*) begin
    rest_msb = 5'd0;
    for (bit_index = 0; bit_index < SIGNIF_W; bit_index = bit_index + 1) begin
      if (rest[bit_index]) rest_msb = bit_index[4:0];
    end
  end

  wire [FRAC_W-1:0] rest_frac = rest[FRAC_W-1:0] << (5'd23 - rest_msb);
  wire [ EXP_W-1:0] rest_exp = EXP_BASE + {3'd0, rest_msb};
  wire [ MAG_W-1:0] fold_mag = in_upper ? {rest_exp, rest_frac} : in_mag;

  reg               valid_s1;
  reg               invalid_s1;
  reg               infinite_s1;
  reg               negative_s1;
  reg  [ MAG_W-1:0] mag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1    <= 1'b0;
      invalid_s1  <= 1'b0;
      infinite_s1 <= 1'b0;
      negative_s1 <= 1'b0;
      mag_s1      <= {MAG_W{1'b0}};
    end else begin
      valid_s1 <= conv_in_valid;
      if (conv_in_valid) begin
        invalid_s1  <= in_invalid;
        infinite_s1 <= in_zero || in_one;
        negative_s1 <= in_one || in_upper;
        mag_s1      <= fold_mag;
      end
    end
  end

  // stage 2: threshold compares
  reg [HB_PRIOR_THRESHOLDS-1:0] below;
  integer threshold_index;
  always @(*) begin
    for (
        threshold_index = 0;
        threshold_index < HB_PRIOR_THRESHOLDS;
        threshold_index = threshold_index + 1
    ) begin
      below[threshold_index] = (mag_s1 <= HB_PRIOR_THRESHOLD_TABLE[FLOAT_W*threshold_index+:MAG_W]);
    end
  end

  reg                           valid_s2;
  reg                           invalid_s2;
  reg                           infinite_s2;
  reg                           negative_s2;
  reg [HB_PRIOR_THRESHOLDS-1:0] below_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2    <= 1'b0;
      invalid_s2  <= 1'b0;
      infinite_s2 <= 1'b0;
      negative_s2 <= 1'b0;
      below_s2    <= {HB_PRIOR_THRESHOLDS{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        invalid_s2  <= invalid_s1;
        infinite_s2 <= infinite_s1;
        negative_s2 <= negative_s1;
        below_s2    <= below;
      end
    end
  end

  // stage 3: count and encode
  reg [COUNT_W-1:0] count;
  integer count_index;
  always @(*) begin
    count = {COUNT_W{1'b0}};
    for (count_index = 0; count_index < HB_PRIOR_THRESHOLDS; count_index = count_index + 1) begin
      count = count + {{(COUNT_W - 1) {1'b0}}, below_s2[count_index]};
    end
  end

  reg [HB_PRIOR_W-1:0] prior;
  always @(*) begin
    if (infinite_s2) prior = {HB_EXN_INF, negative_s2, {HB_PRIOR_MAG_W{1'b0}}};
    else if (count == {COUNT_W{1'b0}}) prior = {HB_PRIOR_W{1'b0}};
    else prior = {HB_EXN_NORMAL, negative_s2, count};
  end

  reg                  valid_s3;
  reg                  invalid_s3;
  reg [HB_PRIOR_W-1:0] prior_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3   <= 1'b0;
      invalid_s3 <= 1'b0;
      prior_s3   <= {HB_PRIOR_W{1'b0}};
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        invalid_s3 <= invalid_s2;
        prior_s3   <= prior;
      end
    end
  end

  assign conv_out_valid   = valid_s3;
  assign conv_out_invalid = invalid_s3;
  assign conv_out_prior   = prior_s3;

endmodule
