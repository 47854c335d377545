// Frame assembly buffer of the commit unit. Committed decision words arrive
// in engine order (variable cycle b, half h) and their rounds 0 to 3 are
// written into natural qubit and check order, four qubits or checks at a time.
// Frame beats and the carry are then cut from fixed slices and masked to n
// and m, so nothing left over from an earlier frame can leak out.
module hb_cmt_frame (
    input wire clk,

    // committed decision word k = 2b + h
    input wire        cmt_cap_valid_s1,
    input wire [ 6:0] cmt_cap_index_s1,
    input wire [63:0] cmt_cap_data_s1,

    // class sizes of the frame
    input wire [8:0] cmt_frame_n,
    input wire [7:0] cmt_frame_m,

    // beat selection
    input  wire [  1:0] cmt_sel_round,
    input  wire         cmt_sel_meas,
    input  wire [  2:0] cmt_sel_word,
    output wire [ 63:0] cmt_beat_data,
    output wire [143:0] cmt_carry
);
  `include "hb_defs.vh"

  localparam integer QUADS_DATA = HB_MAX_QUBITS / 4;
  localparam integer QUADS_MEAS = HB_MAX_CHECKS / 4;
  localparam integer QUAD_W = 7;
  localparam integer DATA_WORDS = 5;

  // round t of qubit q at t * 288 + q, of check c at t * 144 + c
  reg     [HB_COMMIT_ROUNDS*HB_MAX_QUBITS-1:0] cmt_data_q;
  reg     [HB_COMMIT_ROUNDS*HB_MAX_CHECKS-1:0] cmt_meas_q;

  // word position in the engine numbering
  wire    [                     HB_VCYC_W-1:0] cycle = cmt_cap_index_s1[6:1];
  wire                                         half = cmt_cap_index_s1[0];
  wire    [                     HB_VCYC_W-1:0] half_n_quads = cmt_frame_n[8:3];
  wire    [                     HB_VCYC_W-1:0] m_quads = cmt_frame_m[7:2];
  wire                                         data_real = (cycle < half_n_quads);
  wire                                         meas_real = (cycle < m_quads);
  wire    [                        QUAD_W-1:0] left_quad = {1'b0, cycle};
  wire    [                        QUAD_W-1:0] right_quad = {1'b0, half_n_quads} + {1'b0, cycle};

  // byte p of the word holds position 6h + p, round t in bit t
  integer                                      q;
  integer                                      c;
  integer                                      t;
  integer                                      j;

  always @(posedge clk) begin
    if (cmt_cap_valid_s1) begin
      for (q = 0; q < QUADS_DATA; q = q + 1) begin
        for (t = 0; t < HB_COMMIT_ROUNDS; t = t + 1) begin
          if (data_real && !half && (left_quad == q[QUAD_W-1:0])) begin
            for (j = 0; j < 4; j = j + 1) begin
              cmt_data_q[t*HB_MAX_QUBITS+4*q+j] <= cmt_cap_data_s1[8*j+t];
            end
          end
          if (data_real && !half && (right_quad == q[QUAD_W-1:0])) begin
            for (j = 0; j < 2; j = j + 1) begin
              cmt_data_q[t*HB_MAX_QUBITS+4*q+j] <= cmt_cap_data_s1[8*(4+j)+t];
            end
          end
          if (data_real && half && (right_quad == q[QUAD_W-1:0])) begin
            for (j = 0; j < 2; j = j + 1) begin
              cmt_data_q[t*HB_MAX_QUBITS+4*q+2+j] <= cmt_cap_data_s1[8*j+t];
            end
          end
        end
      end
      for (c = 0; c < QUADS_MEAS; c = c + 1) begin
        for (t = 0; t < HB_COMMIT_ROUNDS; t = t + 1) begin
          if (meas_real && half && (cycle == c[HB_VCYC_W-1:0])) begin
            for (j = 0; j < 4; j = j + 1) begin
              cmt_meas_q[t*HB_MAX_CHECKS+4*c+j] <= cmt_cap_data_s1[8*(2+j)+t];
            end
          end
        end
      end
    end
  end

  // beat slice
  wire [HB_MAX_QUBITS-1:0] data_round = cmt_data_q[cmt_sel_round*HB_MAX_QUBITS+:HB_MAX_QUBITS];
  wire [HB_MAX_CHECKS-1:0] meas_round = cmt_meas_q[cmt_sel_round*HB_MAX_CHECKS+:HB_MAX_CHECKS];
  reg  [    HB_WORD_W-1:0] slice;

  always @(*) begin
    slice = {HB_WORD_W{1'b0}};
    if (cmt_sel_meas) begin
      case (cmt_sel_word)
        3'd0: slice = meas_round[0+:HB_WORD_W];
        3'd1: slice = meas_round[HB_WORD_W+:HB_WORD_W];
        3'd2:
        slice = {{(3 * HB_WORD_W - HB_MAX_CHECKS) {1'b0}}, meas_round[HB_MAX_CHECKS-1:2*HB_WORD_W]};
        default: slice = {HB_WORD_W{1'b0}};
      endcase
    end else begin
      case (cmt_sel_word)
        3'd0: slice = data_round[0+:HB_WORD_W];
        3'd1: slice = data_round[HB_WORD_W+:HB_WORD_W];
        3'd2: slice = data_round[2*HB_WORD_W+:HB_WORD_W];
        3'd3: slice = data_round[3*HB_WORD_W+:HB_WORD_W];
        3'd4: begin
          slice = {
            {(DATA_WORDS * HB_WORD_W - HB_MAX_QUBITS) {1'b0}},
            data_round[HB_MAX_QUBITS-1:4*HB_WORD_W]
          };
        end
        default: slice = {HB_WORD_W{1'b0}};
      endcase
    end
  end

  // bits at or above n (data) or m (measurement) are zero
  wire [9:0] limit = cmt_sel_meas ? {2'b00, cmt_frame_m} : {1'b0, cmt_frame_n};
  wire signed [10:0] slice_bits = $signed({1'b0, limit}) - $signed({2'b00, cmt_sel_word, 6'd0});
  reg [HB_WORD_W-1:0] slice_mask;

  always @(*) begin
    if (slice_bits <= 11'sd0) begin
      slice_mask = {HB_WORD_W{1'b0}};
    end else if (slice_bits >= 11'sd64) begin
      slice_mask = {HB_WORD_W{1'b1}};
    end else begin
      slice_mask = ~({HB_WORD_W{1'b1}} << slice_bits[5:0]);
    end
  end

  assign cmt_beat_data = slice & slice_mask;

  // carry from the round 3 measurements
  wire [HB_MAX_CHECKS-1:0] carry_mask;

  genvar g;
  generate
    for (g = 0; g < HB_MAX_CHECKS; g = g + 1) begin : g_carry
      assign carry_mask[g] = (g < cmt_frame_m);
    end
  endgenerate

  assign cmt_carry = cmt_meas_q[(HB_COMMIT_ROUNDS-1)*HB_MAX_CHECKS+:HB_MAX_CHECKS] & carry_mask;

endmodule
