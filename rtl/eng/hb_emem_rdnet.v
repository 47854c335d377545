// Variable-phase read network of the edge memory
module hb_emem_rdnet (
    input wire clk,
    input wire rst_n,

    input wire          emem_var_valid_s2,
    input wire [   5:0] emem_var_b_s2,
    input wire          emem_var_init_s2,
    input wire [  95:0] emem_routes_s2,
    input wire [  11:0] emem_meas_lanes_s2,
    input wire [  23:0] emem_types_s2,
    input wire [3071:0] emem_c2v_data_s2,

    output reg          vnu_in_valid,
    output reg [   5:0] vnu_in_b,
    output reg [1535:0] vnu_in_data_c2v,
    output reg [ 511:0] vnu_in_meas_c2v,
    output reg [  23:0] vnu_in_types
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LeftLanes = HB_DATA_LANES / 2;
  localparam integer RouteW = HB_LANE_W + 1;

  // data ports
  reg [HB_DPORT_BUS_W-1:0] emem_data_c2v_s2;
  integer position;
  integer port;
  integer slot;
  integer lane;
  integer field;

  always @(*) begin
    emem_data_c2v_s2 = {HB_DPORT_BUS_W{1'b0}};
    for (position = 0; position < HB_DATA_LANES; position = position + 1) begin
      for (port = 0; port < HB_PORTS; port = port + 1) begin
        field = HB_PORTS * position + port;
        slot  = (position < LeftLanes) ? port : HB_PORTS + port;
        for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin
          if (emem_routes_s2[RouteW*field+HB_LANE_W] &&
              emem_routes_s2[RouteW*field+:HB_LANE_W] == lane[HB_LANE_W-1:0]) begin
            emem_data_c2v_s2[HB_WORD_W*field+:HB_WORD_W] =
                emem_data_c2v_s2[HB_WORD_W*field+:HB_WORD_W] |
                emem_c2v_data_s2[HB_WORD_W*(HB_SLOTS*lane+slot)+:HB_WORD_W];
          end
        end
      end
    end
  end

  // Measurement lanes: the slot-7 word of check (c, t+1) holds the edge of
  // measurement (c, t) in byte t+1, so we shift it down one round and feed a
  // zero message to round 7, whose measurement has no second check.
  reg [HB_MEAS_BUS_W-1:0] emem_meas_c2v_s2;
  reg [HB_WORD_W-1:0] emem_prev_word_s2;
  integer meas;
  integer meas_lane;

  always @(*) begin
    emem_meas_c2v_s2  = {HB_MEAS_BUS_W{1'b0}};
    emem_prev_word_s2 = {HB_WORD_W{1'b0}};
    for (meas = 0; meas < HB_MEAS_LANES; meas = meas + 1) begin
      emem_prev_word_s2 = {HB_WORD_W{1'b0}};
      for (meas_lane = 0; meas_lane < HB_CHECK_LANES; meas_lane = meas_lane + 1) begin
        if (emem_meas_lanes_s2[HB_LANE_W*meas+:HB_LANE_W] == meas_lane[HB_LANE_W-1:0]) begin
          emem_meas_c2v_s2[HB_WORD_W*2*meas+:HB_WORD_W] =
              emem_meas_c2v_s2[HB_WORD_W*2*meas+:HB_WORD_W] |
              emem_c2v_data_s2[HB_WORD_W*(HB_SLOTS*meas_lane+HB_SLOT_MEAS)+:HB_WORD_W];
          emem_prev_word_s2 = emem_prev_word_s2 |
              emem_c2v_data_s2[HB_WORD_W*(HB_SLOTS*meas_lane+HB_SLOT_MEAS_PREV)+:HB_WORD_W];
        end
      end
      emem_meas_c2v_s2[HB_WORD_W*(2*meas+1)+:HB_WORD_W] = {
        HB_MSG_ZERO, emem_prev_word_s2[HB_WORD_W-1:HB_MSG_W]
      };
    end
  end

  // variable-node inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_in_valid <= 1'b0;
      vnu_in_b <= {HB_VCYC_W{1'b0}};
    end else begin
      vnu_in_valid <= emem_var_valid_s2;
      vnu_in_b <= emem_var_b_s2;
    end
  end

  always @(posedge clk) begin
    vnu_in_data_c2v <= emem_var_init_s2 ? {HB_DPORT_BUS_W{1'b0}} : emem_data_c2v_s2;
    vnu_in_meas_c2v <= emem_var_init_s2 ? {HB_MEAS_BUS_W{1'b0}} : emem_meas_c2v_s2;
    vnu_in_types <= emem_types_s2;
  end

endmodule
