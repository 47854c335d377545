// Variable-phase write network of the edge memory
module hb_emem_wrnet (
    input wire clk,
    input wire rst_n,

    input wire          emem_var_valid_s5,
    input wire [ 215:0] emem_ports_s5,
    input wire [  31:0] emem_meas_s5,
    input wire [1535:0] vnu_out_data_v2c,
    input wire [ 511:0] vnu_out_meas_v2c,
    input wire [  95:0] vnu_out_dec,

    output reg [  47:0] emem_wr_en_s6,
    output reg [ 239:0] emem_wr_addr_s6,
    output reg [3071:0] emem_wr_data_s6,
    output reg          emem_par_valid_s6,
    output reg [  47:0] emem_par_en_s6,
    output reg [ 383:0] emem_par_bits_s6
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LeftLanes = HB_DATA_LANES / 2;
  localparam integer MeasAddrLsb = HB_MEAS_LANES * HB_LANE_W;
  localparam integer DecW = HB_ROUNDS;
  localparam [HB_WORD_W-1:0] PosInfWord = {HB_ROUNDS{HB_MSG_POS_INF}};

  reg [HB_BANKS-1:0] emem_wr_en_s5;
  reg [HB_BANKS*HB_ADDR_W-1:0] emem_wr_addr_s5;
  reg [HB_BANK_BUS_W-1:0] emem_wr_data_s5;
  reg [HB_BANKS-1:0] emem_par_en_s5;
  reg [HB_PAR_BITS_BUS_W-1:0] emem_par_bits_s5;

  reg [HB_SCHED_FIELD_W-1:0] field_bits;
  reg [HB_ADDR_W-1:0] word_addr;
  reg [HB_WORD_W-1:0] word;
  reg [DecW-1:0] decision;
  reg hit;
  reg used;
  integer lane;
  integer slot;
  integer bank;
  integer candidate;
  integer position;
  integer field;
  integer meas;

  always @(*) begin
    emem_wr_en_s5 = {HB_BANKS{1'b0}};
    emem_wr_addr_s5 = {HB_BANKS * HB_ADDR_W{1'b0}};
    emem_wr_data_s5 = {HB_BANK_BUS_W{1'b0}};
    emem_par_en_s5 = {HB_BANKS{1'b0}};
    emem_par_bits_s5 = {HB_PAR_BITS_BUS_W{1'b0}};
    field_bits = {HB_SCHED_FIELD_W{1'b0}};
    word_addr = {HB_ADDR_W{1'b0}};
    word = {HB_WORD_W{1'b0}};
    decision = {DecW{1'b0}};
    hit = 1'b0;
    used = 1'b0;

    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin

      // Data banks take the one port of their slot that names this lane. An
      // unused port still owns its word and fills it with +infinity.
      for (slot = 0; slot < HB_DATA_SLOTS; slot = slot + 1) begin
        bank = HB_SLOTS * lane + slot;
        for (candidate = 0; candidate < LeftLanes; candidate = candidate + 1) begin
          position = (slot < HB_PORTS) ? candidate : LeftLanes + candidate;
          field = HB_PORTS * position + ((slot < HB_PORTS) ? slot : slot - HB_PORTS);
          field_bits = emem_ports_s5[HB_SCHED_FIELD_W*field+:HB_SCHED_FIELD_W];
          hit = field_bits[HB_SCHED_LANE_LSB+:HB_LANE_W] == lane[HB_LANE_W-1:0];
          used = field_bits[HB_SCHED_USED_BIT];
          word_addr = hit ? field_bits[HB_SCHED_ADDR_LSB+:HB_ADDR_W] : {HB_ADDR_W{1'b0}};
          word = used ? vnu_out_data_v2c[HB_WORD_W*field+:HB_WORD_W] : PosInfWord;
          decision = vnu_out_dec[DecW*position+:DecW];

          emem_wr_en_s5[bank] = emem_wr_en_s5[bank] | hit;
          emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] =
              emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] | word_addr;
          emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] =
              emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] | (word & {HB_WORD_W{hit}});
          emem_par_en_s5[bank] = emem_par_en_s5[bank] | (hit & used);
          emem_par_bits_s5[DecW*bank+:DecW] =
              emem_par_bits_s5[DecW*bank+:DecW] | (decision & {DecW{hit & used}});
        end
      end

      // Measurement banks: slot 6 takes e0 as is, slot 7 takes e1 one round
      // later with a pinned +infinity in round 0.
      for (meas = 0; meas < HB_MEAS_LANES; meas = meas + 1) begin
        hit = emem_meas_s5[HB_LANE_W*meas+:HB_LANE_W] == lane[HB_LANE_W-1:0];
        word_addr = hit ? emem_meas_s5[MeasAddrLsb+HB_ADDR_W*meas+:HB_ADDR_W] : {HB_ADDR_W{1'b0}};
        decision = hit ? vnu_out_dec[DecW*(HB_DATA_LANES+meas)+:DecW] : {DecW{1'b0}};

        bank = HB_SLOTS * lane + HB_SLOT_MEAS;
        word = vnu_out_meas_v2c[HB_WORD_W*2*meas+:HB_WORD_W];
        emem_wr_en_s5[bank] = emem_wr_en_s5[bank] | hit;
        emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] =
            emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] | word_addr;
        emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] =
            emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] | (word & {HB_WORD_W{hit}});
        emem_par_en_s5[bank] = emem_par_en_s5[bank] | hit;
        emem_par_bits_s5[DecW*bank+:DecW] = emem_par_bits_s5[DecW*bank+:DecW] | decision;

        bank = HB_SLOTS * lane + HB_SLOT_MEAS_PREV;
        word = {vnu_out_meas_v2c[HB_WORD_W*(2*meas+1)+:HB_WORD_W-HB_MSG_W], HB_MSG_POS_INF};
        emem_wr_en_s5[bank] = emem_wr_en_s5[bank] | hit;
        emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] =
            emem_wr_addr_s5[HB_ADDR_W*bank+:HB_ADDR_W] | word_addr;
        emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] =
            emem_wr_data_s5[HB_WORD_W*bank+:HB_WORD_W] | (word & {HB_WORD_W{hit}});
        emem_par_en_s5[bank] = emem_par_en_s5[bank] | hit;
        emem_par_bits_s5[DecW*bank+:DecW] =
            emem_par_bits_s5[DecW*bank+:DecW] | {decision[DecW-2:0], 1'b0};
      end
    end
  end

  // bank writes and parity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_wr_en_s6 <= {HB_BANKS{1'b0}};
      emem_par_valid_s6 <= 1'b0;
      emem_par_en_s6 <= {HB_BANKS{1'b0}};
    end else begin
      emem_wr_en_s6 <= emem_var_valid_s5 ? emem_wr_en_s5 : {HB_BANKS{1'b0}};
      emem_par_valid_s6 <= emem_var_valid_s5;
      emem_par_en_s6 <= emem_var_valid_s5 ? emem_par_en_s5 : {HB_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    emem_wr_addr_s6  <= emem_wr_addr_s5;
    emem_wr_data_s6  <= emem_wr_data_s5;
    emem_par_bits_s6 <= emem_par_bits_s5;
  end

endmodule
