// One expansion buffer of the output reader. Packed word b is written into
// natural qubit and check order, four qubits or checks at a time: left quad b,
// right quad n/8 + b and check quad b, each only while it lies inside the code.
// A beat is then a fixed slice of one round.
module hb_cmt_frame (
    input wire clk,

    // packed word b
    input wire        frame_wr_valid,
    input wire [ 5:0] frame_wr_b,
    input wire [ 6:0] frame_wr_right,
    input wire        frame_wr_data_real,
    input wire        frame_wr_meas_real,
    input wire [47:0] frame_wr_word,

    // beat slice before masking
    input  wire [ 1:0] frame_sel_round,
    input  wire        frame_sel_meas,
    input  wire [ 2:0] frame_sel_word,
    output reg  [63:0] frame_slice
);
  `include "hb_defs.vh"

  localparam integer QUAD = 4;
  localparam integer QUAD_W = 7;
  localparam integer DATA_QUADS = HB_MAX_QUBITS / QUAD;
  localparam integer MEAS_QUADS = HB_MAX_CHECKS / QUAD;
  localparam integer RIGHT_POS = 4;
  localparam integer MEAS_POS = 8;
  localparam integer DATA_WORDS = 5;
  localparam integer MEAS_WORDS = 3;

  // round t of qubit q at t * 288 + q, of check c at t * 144 + c
  reg [HB_COMMIT_ROUNDS*HB_MAX_QUBITS-1:0] frame_data_q;
  reg [HB_COMMIT_ROUNDS*HB_MAX_CHECKS-1:0] frame_meas_q;

  genvar q;
  genvar t;
  genvar j;
  generate
    for (q = 0; q < DATA_QUADS; q = q + 1) begin : g_data
      localparam [QUAD_W-1:0] INDEX = q;
      wire left_hit = frame_wr_valid && frame_wr_data_real && ({1'b0, frame_wr_b} == INDEX);
      wire right_hit = frame_wr_valid && frame_wr_data_real && (frame_wr_right == INDEX);
      for (t = 0; t < HB_COMMIT_ROUNDS; t = t + 1) begin : g_round
        for (j = 0; j < QUAD; j = j + 1) begin : g_bit
          always @(posedge clk) begin
            if (left_hit) begin
              frame_data_q[t*HB_MAX_QUBITS+QUAD*q+j] <= frame_wr_word[HB_COMMIT_ROUNDS*j+t];
            end else if (right_hit) begin
              frame_data_q[t*HB_MAX_QUBITS+QUAD*q+j] <=
                  frame_wr_word[HB_COMMIT_ROUNDS*(RIGHT_POS+j)+t];
            end
          end
        end
      end
    end

    for (q = 0; q < MEAS_QUADS; q = q + 1) begin : g_meas
      localparam [QUAD_W-1:0] INDEX = q;
      wire meas_hit = frame_wr_valid && frame_wr_meas_real && ({1'b0, frame_wr_b} == INDEX);
      for (t = 0; t < HB_COMMIT_ROUNDS; t = t + 1) begin : g_round
        for (j = 0; j < QUAD; j = j + 1) begin : g_bit
          always @(posedge clk) begin
            if (meas_hit) begin
              frame_meas_q[t*HB_MAX_CHECKS+QUAD*q+j] <=
                  frame_wr_word[HB_COMMIT_ROUNDS*(MEAS_POS+j)+t];
            end
          end
        end
      end
    end
  endgenerate

  // beat slice
  wire [HB_MAX_QUBITS-1:0] data_round = frame_data_q[frame_sel_round*HB_MAX_QUBITS+:HB_MAX_QUBITS];
  wire [HB_MAX_CHECKS-1:0] meas_round = frame_meas_q[frame_sel_round*HB_MAX_CHECKS+:HB_MAX_CHECKS];
  wire [DATA_WORDS*HB_WORD_W-1:0] data_words = {
    {(DATA_WORDS * HB_WORD_W - HB_MAX_QUBITS) {1'b0}}, data_round
  };
  wire [MEAS_WORDS*HB_WORD_W-1:0] meas_words = {
    {(MEAS_WORDS * HB_WORD_W - HB_MAX_CHECKS) {1'b0}}, meas_round
  };

  always @(*) begin
    frame_slice = {HB_WORD_W{1'b0}};
    if (frame_sel_meas) begin
      if (frame_sel_word < MEAS_WORDS[2:0]) begin
        frame_slice = meas_words[frame_sel_word*HB_WORD_W+:HB_WORD_W];
      end
    end else if (frame_sel_word < DATA_WORDS[2:0]) begin
      frame_slice = data_words[frame_sel_word*HB_WORD_W+:HB_WORD_W];
    end
  end

endmodule
