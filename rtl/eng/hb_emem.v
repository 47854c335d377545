// Edge memory of one engine: 48 V2C and 48 C2V banks (6 check lanes by 8
// slots), the schedule cache and the networks between the banks and the node
// arrays. A check phase streams addresses 0 to 23 of every V2C bank to the
// check-node array and writes its results straight back into the C2V banks. A
// variable phase issues one schedule row per cycle, reads the C2V words that
// the row names, routes them to the variable-node array and writes the V2C
// results back to the same words six cycles after issue.
module hb_emem (
    input wire clk,
    input wire rst_n,

    // phase control from the relay
    input  wire       phase_start,
    input  wire [1:0] phase_kind,
    output wire       phase_done,

    // check phase
    output wire          cnu_in_valid,
    output wire [   4:0] cnu_in_addr,
    output wire [3071:0] cnu_in_v2c,
    input  wire          cnu_out_valid,
    input  wire [   4:0] cnu_out_addr,
    input  wire [3071:0] cnu_out_c2v,

    // variable phase
    output wire          var_issue_valid,
    output wire [   5:0] var_issue_b,
    output wire          vnu_in_valid,
    output wire [   5:0] vnu_in_b,
    output wire [1535:0] vnu_in_data_c2v,
    output wire [ 511:0] vnu_in_meas_c2v,
    output wire [  23:0] vnu_in_types,
    /* verilator lint_off UNUSEDSIGNAL */
    // The write-back is timed by our own pipeline, so these two only feed
    // the bound checker.
    input  wire          vnu_out_valid,
    input  wire [   5:0] vnu_out_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [1535:0] vnu_out_data_v2c,
    input  wire [ 511:0] vnu_out_meas_v2c,
    input  wire [  95:0] vnu_out_dec,

    // parity updates
    output wire         par_valid,
    output wire [ 47:0] par_en,
    output wire [239:0] par_addr,
    output wire [383:0] par_bits,

    // schedule cache
    input wire [ 2:0] sched_slot,
    input wire        sc_wr_valid,
    input wire [ 2:0] sc_wr_copy,
    input wire [ 5:0] sc_wr_row,
    input wire [ 1:0] sc_wr_word,
    input wire [63:0] sc_wr_data
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BankWords = 64;
  localparam integer BankAddrW = 6;
  localparam integer LeftLanes = HB_DATA_LANES / 2;
  localparam integer RowPortsW = HB_DATA_PORTS * HB_SCHED_FIELD_W;
  localparam integer RowW = HB_SCHED_TYPE_LSB + HB_POSITIONS * HB_TYPE_W;
  localparam integer TypesW = HB_POSITIONS * HB_TYPE_W;
  localparam integer MeasW = HB_MEAS_LANES * (HB_LANE_W + HB_ADDR_W);
  localparam integer MeasLanesW = HB_MEAS_LANES * HB_LANE_W;
  localparam integer MeasAddrLsb = MeasLanesW;
  localparam integer RouteW = HB_LANE_W + 1;
  localparam integer RoutesW = HB_DATA_PORTS * RouteW;
  localparam [HB_ADDR_W-1:0] LastCheckAddr = HB_CHECK_CYCLES[HB_ADDR_W-1:0] - 1'b1;

  // check phase issue
  reg emem_chk_run;
  reg [HB_ADDR_W-1:0] emem_chk_addr_s0;

  wire emem_chk_start = phase_start && (phase_kind == HB_PHASE_CHECK);
  wire emem_chk_valid_s0 = emem_chk_start || emem_chk_run;
  wire emem_chk_last_s0 = emem_chk_valid_s0 && (emem_chk_addr_s0 == LastCheckAddr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_chk_run <= 1'b0;
      emem_chk_addr_s0 <= {HB_ADDR_W{1'b0}};
    end else if (emem_chk_valid_s0) begin
      emem_chk_run <= !emem_chk_last_s0;
      emem_chk_addr_s0 <= emem_chk_last_s0 ? {HB_ADDR_W{1'b0}} : emem_chk_addr_s0 + 1'b1;
    end
  end

  // check phase pipeline
  reg emem_chk_valid_s1;
  reg emem_chk_valid_s2;
  reg emem_chk_last_s1;
  reg emem_chk_last_s2;
  reg emem_chk_last_s3;
  reg emem_chk_last_s4;
  reg [HB_ADDR_W-1:0] emem_chk_addr_s1;
  reg [HB_ADDR_W-1:0] emem_chk_addr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_chk_valid_s1 <= 1'b0;
      emem_chk_valid_s2 <= 1'b0;
      emem_chk_last_s1  <= 1'b0;
      emem_chk_last_s2  <= 1'b0;
      emem_chk_last_s3  <= 1'b0;
      emem_chk_last_s4  <= 1'b0;
      emem_chk_addr_s1  <= {HB_ADDR_W{1'b0}};
      emem_chk_addr_s2  <= {HB_ADDR_W{1'b0}};
    end else begin
      emem_chk_valid_s1 <= emem_chk_valid_s0;
      emem_chk_valid_s2 <= emem_chk_valid_s1;
      emem_chk_last_s1  <= emem_chk_last_s0;
      emem_chk_last_s2  <= emem_chk_last_s1;
      emem_chk_last_s3  <= emem_chk_last_s2;
      emem_chk_last_s4  <= emem_chk_last_s3;
      emem_chk_addr_s1  <= emem_chk_addr_s0;
      emem_chk_addr_s2  <= emem_chk_addr_s1;
    end
  end

  // variable phase issue
  wire emem_var_valid_s0;
  wire [HB_VCYC_W-1:0] emem_var_b_s0;
  wire emem_var_init_s0;
  wire emem_var_last_s0;
  wire [RowW-1:0] emem_row_s0;
  wire [MeasW-1:0] emem_meas_s0;

  hb_emem_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase_start     (phase_start),
      .phase_kind      (phase_kind),
      .sched_slot      (sched_slot),
      .sc_wr_valid     (sc_wr_valid),
      .sc_wr_copy      (sc_wr_copy),
      .sc_wr_row       (sc_wr_row),
      .sc_wr_word      (sc_wr_word),
      .sc_wr_data      (sc_wr_data),
      .emem_issue_valid(emem_var_valid_s0),
      .emem_issue_b    (emem_var_b_s0),
      .emem_issue_init (emem_var_init_s0),
      .emem_issue_last (emem_var_last_s0),
      .emem_issue_row  (emem_row_s0),
      .emem_issue_meas (emem_meas_s0)
  );

  assign var_issue_valid = emem_var_valid_s0;
  assign var_issue_b = emem_var_b_s0;

  // C2V read addresses
  wire [RowPortsW-1:0] emem_ports_s0 = emem_row_s0[RowPortsW-1:0];
  reg [HB_BANKS-1:0] emem_c2v_rd;
  reg [HB_BANKS*HB_ADDR_W-1:0] emem_c2v_rd_addr;
  reg [HB_SCHED_FIELD_W-1:0] emem_field_s0;
  reg [HB_ADDR_W-1:0] emem_meas_addr_s0;
  integer lane;
  integer slot;
  integer bank;
  integer candidate;
  integer field;
  integer meas;

  always @(*) begin
    emem_c2v_rd = {HB_BANKS{1'b0}};
    emem_c2v_rd_addr = {HB_BANKS * HB_ADDR_W{1'b0}};
    emem_field_s0 = {HB_SCHED_FIELD_W{1'b0}};
    emem_meas_addr_s0 = {HB_ADDR_W{1'b0}};
    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin
      for (slot = 0; slot < HB_DATA_SLOTS; slot = slot + 1) begin
        bank = HB_SLOTS * lane + slot;
        for (candidate = 0; candidate < LeftLanes; candidate = candidate + 1) begin
          field = (slot < HB_PORTS) ? HB_PORTS * candidate + slot :
              HB_PORTS * (LeftLanes + candidate) + slot - HB_PORTS;
          emem_field_s0 = emem_ports_s0[HB_SCHED_FIELD_W*field+:HB_SCHED_FIELD_W];
          if (emem_field_s0[HB_SCHED_USED_BIT] &&
              emem_field_s0[HB_SCHED_LANE_LSB+:HB_LANE_W] == lane[HB_LANE_W-1:0]) begin
            emem_c2v_rd[bank] = 1'b1;
            emem_c2v_rd_addr[HB_ADDR_W*bank+:HB_ADDR_W] =
                emem_c2v_rd_addr[HB_ADDR_W*bank+:HB_ADDR_W] |
                emem_field_s0[HB_SCHED_ADDR_LSB+:HB_ADDR_W];
          end
        end
      end
      for (meas = 0; meas < HB_MEAS_LANES; meas = meas + 1) begin
        emem_meas_addr_s0 = emem_meas_s0[MeasAddrLsb+HB_ADDR_W*meas+:HB_ADDR_W];
        if (emem_meas_s0[HB_LANE_W*meas+:HB_LANE_W] == lane[HB_LANE_W-1:0]) begin
          for (slot = HB_SLOT_MEAS; slot < HB_SLOTS; slot = slot + 1) begin
            bank = HB_SLOTS * lane + slot;
            emem_c2v_rd[bank] = 1'b1;
            emem_c2v_rd_addr[HB_ADDR_W*bank+:HB_ADDR_W] =
                emem_c2v_rd_addr[HB_ADDR_W*bank+:HB_ADDR_W] | emem_meas_addr_s0;
          end
        end
      end
    end
    if (!emem_var_valid_s0 || emem_var_init_s0) begin
      emem_c2v_rd = {HB_BANKS{1'b0}};
    end
  end

  // variable phase pipeline
  reg emem_var_valid_s1;
  reg emem_var_valid_s2;
  reg emem_var_valid_s3;
  reg emem_var_valid_s4;
  reg emem_var_valid_s5;
  reg emem_var_last_s1;
  reg emem_var_last_s2;
  reg emem_var_last_s3;
  reg emem_var_last_s4;
  reg emem_var_last_s5;
  reg emem_var_last_s6;
  reg emem_var_init_s1;
  reg emem_var_init_s2;
  reg [HB_VCYC_W-1:0] emem_var_b_s1;
  reg [HB_VCYC_W-1:0] emem_var_b_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_var_valid_s1 <= 1'b0;
      emem_var_valid_s2 <= 1'b0;
      emem_var_valid_s3 <= 1'b0;
      emem_var_valid_s4 <= 1'b0;
      emem_var_valid_s5 <= 1'b0;
      emem_var_last_s1 <= 1'b0;
      emem_var_last_s2 <= 1'b0;
      emem_var_last_s3 <= 1'b0;
      emem_var_last_s4 <= 1'b0;
      emem_var_last_s5 <= 1'b0;
      emem_var_last_s6 <= 1'b0;
      emem_var_init_s1 <= 1'b0;
      emem_var_init_s2 <= 1'b0;
      emem_var_b_s1 <= {HB_VCYC_W{1'b0}};
      emem_var_b_s2 <= {HB_VCYC_W{1'b0}};
    end else begin
      emem_var_valid_s1 <= emem_var_valid_s0;
      emem_var_valid_s2 <= emem_var_valid_s1;
      emem_var_valid_s3 <= emem_var_valid_s2;
      emem_var_valid_s4 <= emem_var_valid_s3;
      emem_var_valid_s5 <= emem_var_valid_s4;
      emem_var_last_s1 <= emem_var_last_s0;
      emem_var_last_s2 <= emem_var_last_s1;
      emem_var_last_s3 <= emem_var_last_s2;
      emem_var_last_s4 <= emem_var_last_s3;
      emem_var_last_s5 <= emem_var_last_s4;
      emem_var_last_s6 <= emem_var_last_s5;
      emem_var_init_s1 <= emem_var_init_s0;
      emem_var_init_s2 <= emem_var_init_s1;
      emem_var_b_s1 <= emem_var_b_s0;
      emem_var_b_s2 <= emem_var_b_s1;
    end
  end

  // schedule fields
  reg [RowPortsW-1:0] emem_ports_s1;
  reg [RowPortsW-1:0] emem_ports_s2;
  reg [RowPortsW-1:0] emem_ports_s3;
  reg [RowPortsW-1:0] emem_ports_s4;
  reg [RowPortsW-1:0] emem_ports_s5;
  reg [MeasW-1:0] emem_meas_s1;
  reg [MeasW-1:0] emem_meas_s2;
  reg [MeasW-1:0] emem_meas_s3;
  reg [MeasW-1:0] emem_meas_s4;
  reg [MeasW-1:0] emem_meas_s5;
  reg [TypesW-1:0] emem_types_s1;
  reg [TypesW-1:0] emem_types_s2;

  always @(posedge clk) begin
    emem_ports_s1 <= emem_ports_s0;
    emem_ports_s2 <= emem_ports_s1;
    emem_ports_s3 <= emem_ports_s2;
    emem_ports_s4 <= emem_ports_s3;
    emem_ports_s5 <= emem_ports_s4;
    emem_meas_s1  <= emem_meas_s0;
    emem_meas_s2  <= emem_meas_s1;
    emem_meas_s3  <= emem_meas_s2;
    emem_meas_s4  <= emem_meas_s3;
    emem_meas_s5  <= emem_meas_s4;
    emem_types_s1 <= emem_row_s0[HB_SCHED_TYPE_LSB+:TypesW];
    emem_types_s2 <= emem_types_s1;
  end

  // edge banks
  wire [HB_BANK_BUS_W-1:0] emem_v2c_dout;
  wire [HB_BANK_BUS_W-1:0] emem_c2v_dout;
  reg [HB_BANK_BUS_W-1:0] emem_v2c_data_s2;
  reg [HB_BANK_BUS_W-1:0] emem_c2v_data_s2;
  wire [HB_BANKS-1:0] emem_v2c_rd = {HB_BANKS{emem_chk_valid_s0}};
  wire [HB_BANKS-1:0] emem_v2c_wr;
  wire [HB_BANKS-1:0] emem_c2v_wr = {HB_BANKS{cnu_out_valid}};
  wire [HB_BANKS*HB_ADDR_W-1:0] emem_wr_addr_s6;
  wire [HB_BANK_BUS_W-1:0] emem_wr_data_s6;

  genvar lane_index;
  genvar slot_index;
  generate
    for (lane_index = 0; lane_index < HB_CHECK_LANES; lane_index = lane_index + 1) begin : g_lane
      for (slot_index = 0; slot_index < HB_SLOTS; slot_index = slot_index + 1) begin : g_slot
        localparam integer Bank = HB_SLOTS * lane_index + slot_index;

        wire [HB_ADDR_W-1:0] v2c_addr = emem_v2c_wr[Bank] ?
            emem_wr_addr_s6[HB_ADDR_W*Bank+:HB_ADDR_W] : emem_chk_addr_s0;
        wire [HB_ADDR_W-1:0] c2v_addr = emem_c2v_wr[Bank] ?
            cnu_out_addr : emem_c2v_rd_addr[HB_ADDR_W*Bank+:HB_ADDR_W];

        hb_ram_1p #(
            .WORDS (BankWords),
            .WIDTH (HB_WORD_W),
            .ADDR_W(BankAddrW)
        ) u_v2c (
            .clk      (clk),
            .ram_en   (emem_v2c_rd[Bank] || emem_v2c_wr[Bank]),
            .ram_we   (emem_v2c_wr[Bank]),
            .ram_addr ({1'b0, v2c_addr}),
            .ram_wdata(emem_wr_data_s6[HB_WORD_W*Bank+:HB_WORD_W]),
            .ram_bmask({HB_WORD_W{1'b1}}),
            .ram_rdata(emem_v2c_dout[HB_WORD_W*Bank+:HB_WORD_W])
        );

        hb_ram_1p #(
            .WORDS (BankWords),
            .WIDTH (HB_WORD_W),
            .ADDR_W(BankAddrW)
        ) u_c2v (
            .clk      (clk),
            .ram_en   (emem_c2v_rd[Bank] || emem_c2v_wr[Bank]),
            .ram_we   (emem_c2v_wr[Bank]),
            .ram_addr ({1'b0, c2v_addr}),
            .ram_wdata(cnu_out_c2v[HB_WORD_W*Bank+:HB_WORD_W]),
            .ram_bmask({HB_WORD_W{1'b1}}),
            .ram_rdata(emem_c2v_dout[HB_WORD_W*Bank+:HB_WORD_W])
        );
      end
    end
  endgenerate

  // The 64x64 macro gives its data late in the cycle, so we register the macro
  // outputs before anything looks at them.
  always @(posedge clk) begin
    emem_v2c_data_s2 <= emem_v2c_dout;
    emem_c2v_data_s2 <= emem_c2v_dout;
  end

  assign cnu_in_valid = emem_chk_valid_s2;
  assign cnu_in_addr  = emem_chk_addr_s2;
  assign cnu_in_v2c   = emem_v2c_data_s2;

  // read network
  wire [RoutesW-1:0] emem_routes_s2;

  genvar route;
  generate
    for (route = 0; route < HB_DATA_PORTS; route = route + 1) begin : g_route
      assign emem_routes_s2[RouteW*route+:RouteW] = {
        emem_ports_s2[HB_SCHED_FIELD_W*route+HB_SCHED_USED_BIT],
        emem_ports_s2[HB_SCHED_FIELD_W*route+HB_SCHED_LANE_LSB+:HB_LANE_W]
      };
    end
  endgenerate

  hb_emem_rdnet u_rdnet (
      .clk               (clk),
      .rst_n             (rst_n),
      .emem_var_valid_s2 (emem_var_valid_s2),
      .emem_var_b_s2     (emem_var_b_s2),
      .emem_var_init_s2  (emem_var_init_s2),
      .emem_routes_s2    (emem_routes_s2),
      .emem_meas_lanes_s2(emem_meas_s2[MeasLanesW-1:0]),
      .emem_types_s2     (emem_types_s2),
      .emem_c2v_data_s2  (emem_c2v_data_s2),
      .vnu_in_valid      (vnu_in_valid),
      .vnu_in_b          (vnu_in_b),
      .vnu_in_data_c2v   (vnu_in_data_c2v),
      .vnu_in_meas_c2v   (vnu_in_meas_c2v),
      .vnu_in_types      (vnu_in_types)
  );

  // write network
  hb_emem_wrnet u_wrnet (
      .clk              (clk),
      .rst_n            (rst_n),
      .emem_var_valid_s5(emem_var_valid_s5),
      .emem_ports_s5    (emem_ports_s5),
      .emem_meas_s5     (emem_meas_s5),
      .vnu_out_data_v2c (vnu_out_data_v2c),
      .vnu_out_meas_v2c (vnu_out_meas_v2c),
      .vnu_out_dec      (vnu_out_dec),
      .emem_wr_en_s6    (emem_v2c_wr),
      .emem_wr_addr_s6  (emem_wr_addr_s6),
      .emem_wr_data_s6  (emem_wr_data_s6),
      .emem_par_valid_s6(par_valid),
      .emem_par_en_s6   (par_en),
      .emem_par_bits_s6 (par_bits)
  );

  assign par_addr   = emem_wr_addr_s6;

  // phase end
  assign phase_done = emem_chk_last_s4 || emem_var_last_s6;

endmodule
