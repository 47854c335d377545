// Check-node array: 6 check lanes by 8 rounds of hb_cnu_node, one address per
// cycle. Slot s of lane k feeds node input s directly, so there is no network.
// Valid, address and the integrity flag travel beside the two node stages and
// leave registered HB_CNU_LAT cycles after the input.
module hb_cnu (
    input wire clk,
    input wire rst_n,

    input wire [3:0] cnu_offset,

    // V2C words of one address, bank (k, s) at [(8k+s)*64 +: 64]
    input wire          cnu_in_valid,
    input wire [   4:0] cnu_in_addr,
    input wire [3071:0] cnu_in_v2c,
    input wire [  47:0] cnu_in_syn,

    // C2V words, HB_CNU_LAT cycles later
    output wire          cnu_out_valid,
    output wire [   4:0] cnu_out_addr,
    output wire [3071:0] cnu_out_c2v,

    output wire cnu_integrity_err
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MESSAGES = HB_BANK_BUS_W / HB_MSG_W;

  // control pipeline
  reg cnu_valid_s1;
  reg cnu_valid_s2;
  reg [HB_ADDR_W-1:0] cnu_addr_s1;
  reg [HB_ADDR_W-1:0] cnu_addr_s2;
  reg cnu_invalid_s1;
  reg cnu_invalid_s2;

  reg cnu_invalid_s0;
  integer message;

  always @(*) begin
    cnu_invalid_s0 = 1'b0;
    for (message = 0; message < MESSAGES; message = message + 1) begin
      if (cnu_in_v2c[HB_MSG_W*message+HB_MSG_EXN_LSB+:HB_EXN_W] == HB_EXN_INVALID) begin
        cnu_invalid_s0 = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_valid_s1 <= 1'b0;
      cnu_valid_s2 <= 1'b0;
      cnu_addr_s1 <= {HB_ADDR_W{1'b0}};
      cnu_addr_s2 <= {HB_ADDR_W{1'b0}};
      cnu_invalid_s1 <= 1'b0;
      cnu_invalid_s2 <= 1'b0;
    end else begin
      cnu_valid_s1 <= cnu_in_valid;
      cnu_valid_s2 <= cnu_valid_s1;
      if (cnu_in_valid) begin
        cnu_addr_s1 <= cnu_in_addr;
      end
      if (cnu_valid_s1) begin
        cnu_addr_s2 <= cnu_addr_s1;
      end
      cnu_invalid_s1 <= cnu_in_valid & cnu_invalid_s0;
      cnu_invalid_s2 <= cnu_invalid_s1;
    end
  end

  assign cnu_out_valid = cnu_valid_s2;
  assign cnu_out_addr = cnu_addr_s2;
  assign cnu_integrity_err = cnu_invalid_s2;

  // node array
  genvar lane;
  genvar round;
  genvar slot;
  generate
    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin : g_lane
      for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_round
        wire [HB_MSG_W*HB_SLOTS-1:0] node_v2c;
        wire [HB_MSG_W*HB_SLOTS-1:0] node_c2v;

        for (slot = 0; slot < HB_SLOTS; slot = slot + 1) begin : g_slot
          localparam integer BIT = HB_WORD_W * (HB_SLOTS * lane + slot) + HB_MSG_W * round;
          assign node_v2c[HB_MSG_W*slot+:HB_MSG_W] = cnu_in_v2c[BIT+:HB_MSG_W];
          assign cnu_out_c2v[BIT+:HB_MSG_W] = node_c2v[HB_MSG_W*slot+:HB_MSG_W];
        end

        hb_cnu_node u_node (
            .clk         (clk),
            .node_load_s0(cnu_in_valid),
            .node_load_s1(cnu_valid_s1),
            .node_v2c    (node_v2c),
            .node_syn    (cnu_in_syn[HB_ROUNDS*lane+round]),
            .node_offset (cnu_offset),
            .node_c2v    (node_c2v)
        );
      end
    end
  endgenerate

endmodule
