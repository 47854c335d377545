// Soft lookup cover points, sampled at the code register of hb_vnu_soft
module hb_vnu_soft_cov (
    input logic         clk,
    input logic         soft_window,
    input logic         soft_issue_s2,
    input logic [127:0] soft_code_s2
);

  localparam int CodeW = 4;
  localparam int Codes = 16;
  localparam int MeasVars = 32;

  int unsigned code_value;

  // codes of checks at or above m read as 0, so code 0 is the easy one
  covergroup cg_vnu_soft_code;
    cp_code: coverpoint code_value {
      bins code_0 = {0};
      bins code_1 = {1};
      bins code_2 = {2};
      bins code_3 = {3};
      bins code_4 = {4};
      bins code_5 = {5};
      bins code_6 = {6};
      bins code_7 = {7};
      bins code_8 = {8};
      bins code_9 = {9};
      bins code_10 = {10};
      bins code_11 = {11};
      bins code_12 = {12};
      bins code_13 = {13};
      bins code_14 = {14};
      bins code_15 = {15};
    }
  endgroup

  cg_vnu_soft_code cov_code = new();

  // each code value present in a looked-up row, once per cycle
  always @(posedge clk) begin
    if (soft_issue_s2 && soft_window) begin
      logic [Codes-1:0] seen;
      seen = '0;
      for (int var_index = 0; var_index < MeasVars; var_index++) begin
        seen[soft_code_s2[CodeW*var_index+:CodeW]] = 1'b1;
      end
      for (int code = 0; code < Codes; code++) begin
        if (seen[code]) begin
          code_value = code;
          cov_code.sample();
        end
      end
    end
  end

endmodule
