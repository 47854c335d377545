// Frame slots of one commit lane. The lane's packed words pass one register
// stage into its slot at word 1 + b, and round 3 of the measurement positions
// is caught on the way as the carry. Slots are used in a ring: the lane writes
// the slot after the newest committed frame, and a window that leaves without
// a frame leaves the ring as it was, so its slot is simply written again.
module hb_cmt_slot (
    input wire clk,
    input wire rst_n,

    // lane's packed words
    input wire        slot_restart,
    input wire        slot_arrive,
    input wire [47:0] slot_data,

    // output-buffer bank
    output wire        slot_wr_valid,
    output wire [ 7:0] slot_wr_addr,
    output wire [47:0] slot_wr_data,
    output wire        slot_captured_all,

    // ring of slots
    input  wire         lane_framed,
    input  wire         lane_frame_read,
    output wire         slot_free,
    output wire [  1:0] slot_index,
    output wire [143:0] slot_carry
);
  `include "hb_defs.vh"

  localparam integer WORD_W = 6;
  localparam integer SLOT_W = 2;
  localparam integer LEVEL_W = 3;
  localparam integer QUAD = 4;
  localparam integer MEAS_POS = 8;
  localparam integer CARRY_ROUND = HB_COMMIT_ROUNDS - 1;
  localparam [WORD_W-1:0] LAST_WORD = 6'd36;

  // slots of the bank
  reg [ SLOT_W-1:0] slot_wr_index;
  reg [LEVEL_W-1:0] slot_used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_index <= {SLOT_W{1'b0}};
      slot_used     <= {LEVEL_W{1'b0}};
    end else begin
      if (lane_framed) begin
        slot_wr_index <= slot_wr_index + 1'b1;
      end
      slot_used <= slot_used + {2'd0, lane_framed} - {2'd0, lane_frame_read};
    end
  end

  // captured word
  reg [WORD_W-1:0] slot_arrive_word;
  reg slot_cap_valid_s1;
  reg [WORD_W-1:0] slot_cap_word_s1;
  reg [HB_PACKED_W-1:0] slot_cap_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_arrive_word  <= {WORD_W{1'b0}};
      slot_cap_valid_s1 <= 1'b0;
      slot_cap_word_s1  <= {WORD_W{1'b0}};
    end else begin
      slot_cap_valid_s1 <= slot_arrive;
      if (slot_restart) begin
        slot_arrive_word <= 6'd1;
      end else if (slot_arrive) begin
        slot_arrive_word <= slot_arrive_word + 1'b1;
      end
      if (slot_arrive) begin
        slot_cap_word_s1 <= slot_arrive_word;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_arrive) begin
      slot_cap_data_s1 <= slot_data;
    end
  end

  // Carry from round 3 of the measurement positions. Quad b holds checks
  // 4b to 4b+3, and every quad is written once per window.
  reg [HB_MAX_CHECKS-1:0] slot_carry_q;
  wire [WORD_W-1:0] cap_b = slot_cap_word_s1 - 1'b1;

  genvar q;
  genvar k;
  generate
    for (q = 0; q < HB_VAR_CYCLES; q = q + 1) begin : g_carry
      for (k = 0; k < QUAD; k = k + 1) begin : g_check
        always @(posedge clk) begin
          if (slot_cap_valid_s1 && (cap_b == q)) begin
            slot_carry_q[QUAD*q+k] <= slot_cap_data_s1[HB_COMMIT_ROUNDS*(MEAS_POS+k)+CARRY_ROUND];
          end
        end
      end
    end
  endgenerate

  assign slot_wr_valid = slot_cap_valid_s1;
  assign slot_wr_addr = {slot_wr_index, slot_cap_word_s1};
  assign slot_wr_data = slot_cap_data_s1;
  assign slot_captured_all = slot_cap_valid_s1 && (slot_cap_word_s1 == LAST_WORD);

  assign slot_free = (slot_used != HB_CMT_SLOTS[LEVEL_W-1:0]);
  assign slot_index = slot_wr_index;
  assign slot_carry = slot_carry_q;

endmodule
