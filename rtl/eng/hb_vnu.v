// Variable-node array: 12 positions (8 data lanes, 4 measurement lanes) by 8
// rounds of hb_vnu_node, one variable cycle b per clock. We read each lane's
// marginal from the read copy at issue and hash the gamma indices in the next
// cycle, so gamma*M_prev is ready when the C2V words arrive HB_VAR_RD_LAT cycles
// after the issue. Results and the clamped marginals for the write copy leave
// HB_VNU_LAT cycles later, and the relay swaps the two copies between phases.
module hb_vnu (
    input wire clk,
    input wire rst_n,

    // class and window parameters
    input wire [ 35:0] vnu_priors,
    input wire [  5:0] vnu_gamma0,
    input wire [ 95:0] vnu_gamma_table,
    input wire [  7:0] vnu_erase,
    input wire         vnu_soft,
    input wire [143:0] vnu_soft_table,

    // pass control from the relay
    input wire [ 1:0] vnu_mode,
    input wire        vnu_leg_zero,
    /* verilator lint_off UNUSEDSIGNAL */
    // The gamma hash takes the low half of the leg key only.
    input wire [31:0] vnu_leg_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        vnu_marg_swap,

    // issue cycle
    input wire       var_issue_valid,
    input wire [5:0] var_issue_b,

    // C2V words
    input wire          vnu_in_valid,
    input wire [   5:0] vnu_in_b,
    input wire [1535:0] vnu_in_data_c2v,
    input wire [ 511:0] vnu_in_meas_c2v,
    input wire [  23:0] vnu_in_types,

    // V2C words, decisions and weight
    output wire          vnu_out_valid,
    output wire [   5:0] vnu_out_b,
    output wire [1535:0] vnu_out_data_v2c,
    output wire [ 511:0] vnu_out_meas_v2c,
    output wire [  95:0] vnu_out_dec,
    output wire [  12:0] vnu_out_weight,
    output wire          vnu_out_any,

    output wire vnu_integrity_err,

    // wide context port
    input  wire         cx_wr_valid,
    input  wire         cx_rd_valid,
    input  wire [  5:0] cx_b,
    input  wire [767:0] cx_wdata,
    output wire [767:0] cx_rdata,

    // code rows of a soft window
    input wire         code_wr_valid,
    input wire [  2:0] code_wr_round,
    input wire [575:0] code_wr_data
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VARIABLES = HB_POSITIONS * HB_ROUNDS;
  localparam integer DATA_EDGES = HB_PORTS;
  localparam integer MEAS_EDGES = 2;
  localparam integer MARG_ADDR_W = 6;
  localparam integer WEIGHT_TERM_W = 7;
  localparam integer PASS_LAT = HB_VAR_RD_LAT + HB_VNU_LAT;

  // copy roles
  reg vnu_read_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_read_copy <= 1'b0;
    end else if (vnu_marg_swap) begin
      vnu_read_copy <= ~vnu_read_copy;
    end
  end

  // issue-side pipeline
  // Mode, leg key and leg_zero are sampled one cycle or more after the issue,
  // so the relay may update them in the cycle after phase_start.
  reg vnu_issue_s1;
  reg vnu_issue_s2;
  reg [HB_VCYC_W-1:0] vnu_issue_b_s1;
  reg [PASS_LAT-1:0] vnu_copy_pipe;
  reg cx_rd_s1;
  reg cx_rd_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_issue_s1 <= 1'b0;
      vnu_issue_s2 <= 1'b0;
      vnu_issue_b_s1 <= {HB_VCYC_W{1'b0}};
      vnu_copy_pipe <= {PASS_LAT{1'b0}};
      cx_rd_s1 <= 1'b0;
      cx_rd_s2 <= 1'b0;
    end else begin
      vnu_issue_s1 <= var_issue_valid;
      vnu_issue_s2 <= vnu_issue_s1;
      if (var_issue_valid) begin
        vnu_issue_b_s1 <= var_issue_b;
      end
      vnu_copy_pipe <= {vnu_copy_pipe[PASS_LAT-2:0], ~vnu_read_copy};
      cx_rd_s1 <= cx_rd_valid;
      cx_rd_s2 <= cx_rd_s1;
    end
  end

  wire vnu_write_copy_s5 = vnu_copy_pipe[PASS_LAT-1];

  // gamma index per variable
  wire [HB_GAMMA_IDX_W*VARIABLES-1:0] vnu_index_s1;

  hb_gamma_hash u_hash (
      .hash_b    (vnu_issue_b_s1),
      .hash_key  (vnu_leg_key[15:0]),
      .hash_index(vnu_index_s1)
  );

  // soft measurement priors
  wire [HB_PRIOR_W*HB_MEAS_LANES*HB_ROUNDS-1:0] soft_prior_s3;

  hb_vnu_soft u_soft (
      .clk          (clk),
      .soft_window  (vnu_soft),
      .soft_table   (vnu_soft_table),
      .soft_erase   (vnu_erase),
      .code_wr_valid(code_wr_valid),
      .code_wr_round(code_wr_round),
      .code_wr_data (code_wr_data),
      .soft_issue_s1(vnu_issue_s1),
      .soft_b_s1    (vnu_issue_b_s1),
      .soft_issue_s2(vnu_issue_s2),
      .soft_prior_s3(soft_prior_s3)
  );

  // pass mode
  wire vnu_first_s3 = vnu_mode == HB_VMODE_FIRST_INIT;
  wire vnu_init_s3 = vnu_first_s3 | (vnu_mode == HB_VMODE_LATER_INIT);
  wire vnu_write_s3 = vnu_first_s3 | (vnu_mode == HB_VMODE_ITERATE);

  // C2V side pipeline
  reg vnu_valid_s4;
  reg vnu_valid_s5;
  reg [HB_VCYC_W-1:0] vnu_b_s4;
  reg [HB_VCYC_W-1:0] vnu_b_s5;
  reg vnu_invalid_s4;
  reg vnu_invalid_s5;
  reg vnu_marg_write_s4;
  reg vnu_marg_write_s5;
  wire [VARIABLES-1:0] node_invalid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_valid_s4 <= 1'b0;
      vnu_valid_s5 <= 1'b0;
      vnu_b_s4 <= {HB_VCYC_W{1'b0}};
      vnu_b_s5 <= {HB_VCYC_W{1'b0}};
      vnu_invalid_s4 <= 1'b0;
      vnu_invalid_s5 <= 1'b0;
      vnu_marg_write_s4 <= 1'b0;
      vnu_marg_write_s5 <= 1'b0;
    end else begin
      vnu_valid_s4 <= vnu_in_valid;
      vnu_valid_s5 <= vnu_valid_s4;
      if (vnu_in_valid) begin
        vnu_b_s4 <= vnu_in_b;
      end
      if (vnu_valid_s4) begin
        vnu_b_s5 <= vnu_b_s4;
      end
      vnu_invalid_s4 <= vnu_in_valid & (|node_invalid_s3);
      vnu_invalid_s5 <= vnu_invalid_s4;
      vnu_marg_write_s4 <= vnu_in_valid & vnu_write_s3;
      vnu_marg_write_s5 <= vnu_marg_write_s4;
    end
  end

  // lanes
  wire [HB_MARG_W*VARIABLES-1:0] node_marg_s5;
  wire [VARIABLES-1:0] node_dec_s4;
  wire [WEIGHT_TERM_W*VARIABLES-1:0] node_weight_s4;
  wire [HB_WORD_W*HB_POSITIONS-1:0] lane_mprev_bus_s2;

  genvar lane;
  genvar round;
  generate
    for (lane = 0; lane < HB_POSITIONS; lane = lane + 1) begin : g_lane
      localparam integer EDGES = (lane >= HB_DATA_LANES) ? MEAS_EDGES : DATA_EDGES;

      // marginal copies
      // The first initial pass reads too. Its stale words are never used
      // because lam is L0 there.
      wire lane_read = var_issue_valid | cx_rd_valid;
      wire [MARG_ADDR_W-1:0] lane_read_addr = (cx_rd_valid | cx_wr_valid) ? cx_b : var_issue_b;
      wire [MARG_ADDR_W-1:0] lane_write_addr = vnu_b_s5;
      wire [HB_WORD_W-1:0] lane_marg_s5 = node_marg_s5[HB_WORD_W*lane+:HB_WORD_W];
      wire [HB_WORD_W-1:0] lane_cx_wdata = cx_wdata[HB_WORD_W*lane+:HB_WORD_W];
      wire [1:0] copy_write;
      wire [1:0] copy_read;
      wire [1:0] copy_en;
      wire [1:0] copy_we;
      wire [MARG_ADDR_W*2-1:0] copy_addr;
      wire [HB_WORD_W*2-1:0] copy_wdata;
      wire [HB_WORD_W*2-1:0] copy_rdata;

      // The phase write goes to the copy chosen at issue. A swap in the middle
      // of a pass then shows up as a read and a write on one copy, which the
      // checker flags.
      assign copy_write = {
        vnu_marg_write_s5 & vnu_write_copy_s5, vnu_marg_write_s5 & ~vnu_write_copy_s5
      };
      assign copy_read = {vnu_read_copy, ~vnu_read_copy} & {2{lane_read | cx_wr_valid}};
      assign copy_en = copy_write | copy_read;
      assign copy_we = copy_write | (copy_read & {2{cx_wr_valid}});
      assign copy_addr = {
        copy_write[1] ? lane_write_addr : lane_read_addr,
        copy_write[0] ? lane_write_addr : lane_read_addr
      };
      assign copy_wdata = {
        copy_write[1] ? lane_marg_s5 : lane_cx_wdata, copy_write[0] ? lane_marg_s5 : lane_cx_wdata
      };

      hb_ram_1p #(
          .WORDS (64),
          .WIDTH (64),
          .ADDR_W(6)
      ) u_marg0 (
          .clk      (clk),
          .ram_en   (copy_en[0]),
          .ram_we   (copy_we[0]),
          .ram_addr (copy_addr[0+:MARG_ADDR_W]),
          .ram_wdata(copy_wdata[0+:HB_WORD_W]),
          .ram_bmask({HB_WORD_W{1'b1}}),
          .ram_rdata(copy_rdata[0+:HB_WORD_W])
      );

      hb_ram_1p #(
          .WORDS (64),
          .WIDTH (64),
          .ADDR_W(6)
      ) u_marg1 (
          .clk      (clk),
          .ram_en   (copy_en[1]),
          .ram_we   (copy_we[1]),
          .ram_addr (copy_addr[MARG_ADDR_W+:MARG_ADDR_W]),
          .ram_wdata(copy_wdata[HB_WORD_W+:HB_WORD_W]),
          .ram_bmask({HB_WORD_W{1'b1}}),
          .ram_rdata(copy_rdata[HB_WORD_W+:HB_WORD_W])
      );

      // Only the read copy is ever read, and its select is a flop, so the 2:1
      // mux in front of this register is as short as an enable mux.
      reg lane_read_s1;
      reg lane_copy_s1;
      reg [HB_WORD_W-1:0] lane_mprev_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_read_s1 <= 1'b0;
          lane_copy_s1 <= 1'b0;
        end else begin
          lane_read_s1 <= lane_read;
          if (lane_read) begin
            lane_copy_s1 <= vnu_read_copy;
          end
        end
      end

      always @(posedge clk) begin
        if (lane_read_s1) begin
          lane_mprev_s2 <= lane_copy_s1 ? copy_rdata[HB_WORD_W+:HB_WORD_W] :
              copy_rdata[0+:HB_WORD_W];
        end
      end

      assign lane_mprev_bus_s2[HB_WORD_W*lane+:HB_WORD_W] = lane_mprev_s2;

      // prior of the position type
      wire [ HB_TYPE_W-1:0] lane_type_s3 = vnu_in_types[HB_TYPE_W*lane+:HB_TYPE_W];
      wire [HB_PRIOR_W-1:0] lane_prior_s3 = vnu_priors[HB_PRIOR_W*lane_type_s3+:HB_PRIOR_W];

      for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_round
        localparam integer VAR = HB_ROUNDS * lane + round;
        wire [HB_GAMMA_IDX_W-1:0] node_index_s1 = vnu_index_s1[HB_GAMMA_IDX_W*VAR+:HB_GAMMA_IDX_W];
        wire [HB_GAMMA_W-1:0] node_gamma_s1 = vnu_leg_zero ? vnu_gamma0 :
            vnu_gamma_table[HB_GAMMA_W*node_index_s1+:HB_GAMMA_W];
        wire [HB_PRIOR_W-1:0] node_prior_s3;
        wire [HB_MSG_W*EDGES-1:0] node_c2v_s3;
        wire [HB_MSG_W*EDGES-1:0] node_v2c_s5;
        genvar port;

        // An erased round gives a measurement variable the zero tag, unless
        // the prior is infinite. In a soft window the looked-up prior, already
        // erased, replaces a finite type prior, so padding and pinned
        // positions keep theirs.
        if (lane >= HB_DATA_LANES) begin : g_meas
          localparam integer MEAS_LANE = lane - HB_DATA_LANES;
          localparam integer SOFT_BIT = HB_PRIOR_W * (HB_ROUNDS * MEAS_LANE + round);
          wire prior_finite_s3 = ~lane_prior_s3[HB_PRIOR_EXN_LSB+1];
          wire [HB_PRIOR_W-1:0] type_prior_s3 = (vnu_erase[round] & prior_finite_s3) ?
              {HB_PRIOR_W{1'b0}} : lane_prior_s3;
          assign node_prior_s3 = (vnu_soft & prior_finite_s3) ?
              soft_prior_s3[SOFT_BIT+:HB_PRIOR_W] : type_prior_s3;
          for (port = 0; port < MEAS_EDGES; port = port + 1) begin : g_port
            localparam integer BIT = HB_WORD_W * (MEAS_EDGES * MEAS_LANE + port) + HB_MSG_W * round;
            assign node_c2v_s3[HB_MSG_W*port+:HB_MSG_W] = vnu_in_meas_c2v[BIT+:HB_MSG_W];
            assign vnu_out_meas_v2c[BIT+:HB_MSG_W] = node_v2c_s5[HB_MSG_W*port+:HB_MSG_W];
          end
        end else begin : g_data
          assign node_prior_s3 = lane_prior_s3;
          for (port = 0; port < DATA_EDGES; port = port + 1) begin : g_port
            localparam integer BIT = HB_WORD_W * (DATA_EDGES * lane + port) + HB_MSG_W * round;
            assign node_c2v_s3[HB_MSG_W*port+:HB_MSG_W] = vnu_in_data_c2v[BIT+:HB_MSG_W];
            assign vnu_out_data_v2c[BIT+:HB_MSG_W] = node_v2c_s5[HB_MSG_W*port+:HB_MSG_W];
          end
        end

        hb_vnu_node #(
            .EDGES(EDGES)
        ) u_node (
            .clk            (clk),
            .node_load_s1   (vnu_issue_s1),
            .node_load_s2   (vnu_issue_s2),
            .node_load_s3   (vnu_in_valid),
            .node_load_s4   (vnu_valid_s4),
            .node_gamma_s1  (node_gamma_s1),
            .node_mprev_s2  (lane_mprev_s2[HB_MARG_W*round+:HB_MARG_W]),
            .node_first_s3  (vnu_first_s3),
            .node_init_s3   (vnu_init_s3),
            .node_prior_s3  (node_prior_s3),
            .node_c2v_s3    (node_c2v_s3),
            .node_invalid_s3(node_invalid_s3[VAR]),
            .node_dec_s4    (node_dec_s4[VAR]),
            .node_weight_s4 (node_weight_s4[WEIGHT_TERM_W*VAR+:WEIGHT_TERM_W]),
            .node_v2c       (node_v2c_s5),
            .node_marg      (node_marg_s5[HB_MARG_W*VAR+:HB_MARG_W])
        );
      end
    end
  endgenerate

  // decisions, weight and any-flip flag
  // The weight terms are summed in a balanced tree held in heap order, where
  // node n adds nodes 2n+1 and 2n+2 and the padding leaves are zero.
  localparam integer TREE_LEAVES = 128;
  localparam integer TREE_NODES = 2 * TREE_LEAVES - 1;
  wire [HB_PASS_WEIGHT_W*TREE_NODES-1:0] weight_tree_s4;
  reg [HB_DEC_W-1:0] vnu_dec_s5;
  reg [HB_PASS_WEIGHT_W-1:0] vnu_weight_s5;
  reg vnu_any_s5;

  genvar node;
  generate
    for (node = 0; node < TREE_NODES; node = node + 1) begin : g_weight
      if (node < TREE_LEAVES - 1) begin : g_sum
        assign weight_tree_s4[HB_PASS_WEIGHT_W*node+:HB_PASS_WEIGHT_W] =
            weight_tree_s4[HB_PASS_WEIGHT_W*(2*node+1)+:HB_PASS_WEIGHT_W] +
            weight_tree_s4[HB_PASS_WEIGHT_W*(2*node+2)+:HB_PASS_WEIGHT_W];
      end else if (node < TREE_LEAVES - 1 + VARIABLES) begin : g_term
        localparam integer TERM = node - (TREE_LEAVES - 1);
        assign weight_tree_s4[HB_PASS_WEIGHT_W*node+:HB_PASS_WEIGHT_W] = {
          {(HB_PASS_WEIGHT_W - WEIGHT_TERM_W) {1'b0}},
          node_weight_s4[WEIGHT_TERM_W*TERM+:WEIGHT_TERM_W]
        };
      end else begin : g_pad
        assign weight_tree_s4[HB_PASS_WEIGHT_W*node+:HB_PASS_WEIGHT_W] = {HB_PASS_WEIGHT_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (vnu_valid_s4) begin
      vnu_dec_s5 <= node_dec_s4;
      vnu_weight_s5 <= weight_tree_s4[0+:HB_PASS_WEIGHT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vnu_any_s5 <= 1'b0;
    end else if (vnu_valid_s4) begin
      vnu_any_s5 <= |node_dec_s4;
    end
  end

  assign vnu_out_valid = vnu_valid_s5;
  assign vnu_out_b = vnu_b_s5;
  assign vnu_out_dec = vnu_dec_s5;
  assign vnu_out_weight = vnu_weight_s5;
  assign vnu_out_any = vnu_any_s5;
  assign vnu_integrity_err = vnu_invalid_s5;

  // context read data
  reg [HB_ECX_DATA_W-1:0] cx_rdata_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_rdata_s3 <= {HB_ECX_DATA_W{1'b0}};
    end else if (cx_rd_s2) begin
      cx_rdata_s3 <= lane_mprev_bus_s2;
    end else begin
      cx_rdata_s3 <= {HB_ECX_DATA_W{1'b0}};
    end
  end

  assign cx_rdata = cx_rdata_s3;

endmodule
