// Gamma table index of every variable in one variable cycle
module hb_gamma_hash (
    input  wire [  5:0] hash_b,
    input  wire [ 15:0] hash_key,
    output wire [383:0] hash_index
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NIBBLE_W = 4;
  localparam integer VAR_W = 12;
  localparam integer ROUND_W = 3;
  localparam integer BASE_W = VAR_W - ROUND_W;

  function [NIBBLE_W-1:0] sbox;
    input [NIBBLE_W-1:0] value;
    begin
      case (value)
        4'h0: sbox = 4'hC;
        4'h1: sbox = 4'h5;
        4'h2: sbox = 4'h6;
        4'h3: sbox = 4'hB;
        4'h4: sbox = 4'h9;
        4'h5: sbox = 4'h0;
        4'h6: sbox = 4'hA;
        4'h7: sbox = 4'hD;
        4'h8: sbox = 4'h3;
        4'h9: sbox = 4'hE;
        4'hA: sbox = 4'hF;
        4'hB: sbox = 4'h8;
        4'hC: sbox = 4'h4;
        4'hD: sbox = 4'h7;
        4'hE: sbox = 4'h1;
        default: sbox = 4'h2;
      endcase
    end
  endfunction

  // 12b as 8b + 4b
  wire [BASE_W-1:0] hash_base = {hash_b, 3'b000} + {1'b0, hash_b, 2'b00};

  // The index is a stateless hash of the variable number v = (12b + j) * 8 + t
  // and the leg key, so a resumed window draws the same strengths.
  genvar position;
  genvar round;
  generate
    for (position = 0; position < HB_POSITIONS; position = position + 1) begin : g_position
      localparam [BASE_W-1:0] POSITION = position;
      wire [BASE_W-1:0] variable_base = hash_base + POSITION;

      for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_round
        localparam [ROUND_W-1:0] ROUND = round;
        wire [VAR_W-1:0] variable = {variable_base, ROUND};
        wire [VAR_W-1:0] mixed = variable ^ hash_key[VAR_W-1:0];
        wire [NIBBLE_W-1:0] low_image = sbox(mixed[3:0]);
        wire [NIBBLE_W-1:0] middle_image = sbox(mixed[7:4]);
        wire [NIBBLE_W-1:0] high_image = sbox(mixed[11:8]);
        assign hash_index[HB_GAMMA_IDX_W*(HB_ROUNDS*position+round)+:HB_GAMMA_IDX_W] =
            low_image ^ middle_image ^ high_image ^ hash_key[15:12];
      end
    end
  endgenerate

endmodule
