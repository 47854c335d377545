// Measurement priors of a soft window. The code memory holds one 4-bit code
// per measurement variable in the engine numbering (row b, lane l, round t),
// and the wide port writes it a round at a time, so every write is a column
// write. We register the code row of the issued cycle, then look each code up
// in the window's soft table and apply the erasure rule, so the priors are
// registered by the time the C2V words reach the node array.
module hb_vnu_soft (
    input wire clk,

    // window parameters
    input wire         soft_window,
    input wire [143:0] soft_table,
    input wire [  7:0] soft_erase,

    // code rows from the wide context port
    input wire         code_wr_valid,
    input wire [  2:0] code_wr_round,
    input wire [575:0] code_wr_data,

    // issue pipeline
    input wire       soft_issue_s1,
    input wire [5:0] soft_b_s1,
    input wire       soft_issue_s2,

    output wire [287:0] soft_prior_s3
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MEAS_VARS = HB_MEAS_LANES * HB_ROUNDS;
  localparam integer CODE_ROW_W = HB_CODE_W * MEAS_VARS;

  // code memory
  // The codes carry no reset. A hard window never loads the row register, and
  // a soft window is started only after all eight rounds are written (checked
  // in hb_eng_chk).
  wire [CODE_ROW_W*HB_VAR_CYCLES-1:0] code_rows;

  genvar b;
  genvar lane;
  genvar round;
  generate
    for (b = 0; b < HB_VAR_CYCLES; b = b + 1) begin : g_row
      for (lane = 0; lane < HB_MEAS_LANES; lane = lane + 1) begin : g_lane
        localparam integer CHECK = HB_MEAS_LANES * b + lane;
        for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_round
          reg [HB_CODE_W-1:0] code_q;

          always @(posedge clk) begin
            if (code_wr_valid && code_wr_round == round) begin
              code_q <= code_wr_data[HB_CODE_W*CHECK+:HB_CODE_W];
            end
          end

          assign code_rows[CODE_ROW_W*b+HB_CODE_W*(HB_ROUNDS*lane+round)+:HB_CODE_W] = code_q;
        end
      end
    end
  endgenerate

  // row select and register
  integer row;
  reg [CODE_ROW_W-1:0] soft_code_s1;
  reg [CODE_ROW_W-1:0] soft_code_s2;

  always @(*) begin
    soft_code_s1 = {CODE_ROW_W{1'b0}};
    for (row = 0; row < HB_VAR_CYCLES; row = row + 1) begin
      soft_code_s1 = soft_code_s1 |
          (code_rows[CODE_ROW_W*row+:CODE_ROW_W] & {CODE_ROW_W{soft_b_s1 == row[HB_VCYC_W-1:0]}});
    end
  end

  always @(posedge clk) begin
    if (soft_issue_s1 && soft_window) begin
      soft_code_s2 <= soft_code_s1;
    end
  end

  // table lookup and erasure
  genvar var_index;
  generate
    for (var_index = 0; var_index < MEAS_VARS; var_index = var_index + 1) begin : g_var
      localparam integer ROUND = var_index % HB_ROUNDS;
      wire [HB_CODE_W-1:0] var_code_s2 = soft_code_s2[HB_CODE_W*var_index+:HB_CODE_W];
      wire [HB_PRIOR_W-1:0] var_entry_s2 = soft_table[HB_PRIOR_W*var_code_s2+:HB_PRIOR_W];
      wire var_finite_s2 = ~var_entry_s2[HB_PRIOR_EXN_LSB+1];
      reg [HB_PRIOR_W-1:0] var_prior_s3;

      always @(posedge clk) begin
        if (soft_issue_s2 && soft_window) begin
          var_prior_s3 <= (soft_erase[ROUND] && var_finite_s2) ? {HB_PRIOR_W{1'b0}} : var_entry_s2;
        end
      end

      assign soft_prior_s3[HB_PRIOR_W*var_index+:HB_PRIOR_W] = var_prior_s3;
    end
  endgenerate

endmodule
