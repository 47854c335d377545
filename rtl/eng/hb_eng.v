// One belief-propagation engine: the check-node and variable-node arrays, the
// edge memory and the leg sequencer, with the window and class parameters held
// here and fanned out to them. The shared units load a window through the
// access port, start it and read the committed decision back once it is DONE.
// A save or a restore moves the marginals and the kept decision through the
// wide context port, one variable cycle per clock, and the schedule rows come
// from the engine's own cache, which the code tables fill by broadcast.
module hb_eng (
    input wire clk,
    input wire rst_n,

    // control pulses
    input wire eng_start,
    input wire eng_resume,
    input wire eng_stop_req,
    input wire eng_trunc_req,
    input wire eng_abort_req,
    input wire eng_release,

    // access port
    input  wire        eng_wr_valid,
    input  wire [10:0] eng_wr_addr,
    input  wire [63:0] eng_wr_data,
    input  wire        eng_rd_valid,
    input  wire [10:0] eng_rd_addr,
    output wire        eng_rd_data_valid,
    output wire [63:0] eng_rd_data,

    // wide context port
    input  wire         eng_cx_wr_valid,
    input  wire [  7:0] eng_cx_wr_row,
    input  wire [767:0] eng_cx_wr_data,
    input  wire         eng_cx_rd_valid,
    input  wire [  7:0] eng_cx_rd_row,
    output wire         eng_cx_rd_data_valid,
    output wire [767:0] eng_cx_rd_data,

    // schedule cache broadcast
    input wire        eng_sc_wr_valid,
    input wire [ 2:0] eng_sc_wr_copy,
    input wire [ 5:0] eng_sc_wr_row,
    input wire [ 1:0] eng_sc_wr_word,
    input wire [63:0] eng_sc_wr_data,

    // status
    output wire [ 1:0] eng_state,
    output wire [63:0] eng_win,
    output wire        eng_iter_tick,
    output wire        eng_leg_tick,
    output wire        eng_done,
    output wire [23:0] eng_result
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GammaPerWord = HB_GAMMA_ENTRIES / 2;
  localparam integer GammaByteW = 8;
  localparam integer PriorsW = HB_NUM_TYPES * HB_PRIOR_W;
  localparam integer SoftTableW = HB_SOFT_ENTRIES * HB_PRIOR_W;

  localparam integer RowKindW = HB_ECX_ROW_W - HB_VCYC_W;
  localparam [RowKindW-1:0] RowMarg = HB_ECX_MARG[HB_ECX_ROW_W-1:HB_VCYC_W];
  localparam [RowKindW-1:0] RowSol = HB_ECX_DEC_SOL[HB_ECX_ROW_W-1:HB_VCYC_W];
  localparam [RowKindW-1:0] RowUnc = HB_ECX_DEC_UNC[HB_ECX_ROW_W-1:HB_VCYC_W];

  // port gating
  // Writes while idle, reads once finished. We also take the next window's
  // events and parameters while a stopped window is saved, because none of
  // them is part of a context.
  wire [HB_ESTATE_W-1:0] rly_state;
  wire eng_idle = rly_state == HB_ESTATE_IDLE;
  wire eng_stopped = rly_state == HB_ESTATE_STOPPED;
  wire eng_readable = (rly_state == HB_ESTATE_DONE) || eng_stopped;
  wire acc_wr_valid = eng_wr_valid && eng_idle;
  wire load_wr_valid = eng_wr_valid && (eng_idle || eng_stopped);
  wire acc_rd_valid = eng_rd_valid && eng_readable;
  wire [HB_WORD_W-1:0] acc_wdata = eng_wr_data;

  // wide context rows
  wire cx_wr_valid = eng_cx_wr_valid && eng_idle;
  wire cx_rd_valid = eng_cx_rd_valid && eng_readable;
  wire [HB_ECX_ROW_W-1:0] cx_row = cx_wr_valid ? eng_cx_wr_row : eng_cx_rd_row;
  wire [RowKindW-1:0] cx_kind = cx_row[HB_ECX_ROW_W-1:HB_VCYC_W];
  wire [HB_VCYC_W-1:0] cx_b = cx_row[HB_VCYC_W-1:0];
  wire cx_in_range = cx_b < HB_VAR_CYCLES[HB_VCYC_W-1:0];
  wire cx_marg = cx_in_range && (cx_kind == RowMarg);
  wire cx_dec = cx_in_range && (cx_kind == RowSol || cx_kind == RowUnc);
  wire cx_unc = cx_kind == RowUnc;

  // code rows
  // A code row is taken while stopped too, because the codes are not part of
  // a context and the next window's load may write them beside the save.
  wire code_wr_valid = eng_cx_wr_valid && (eng_idle || eng_stopped) &&
      eng_cx_wr_row[HB_ECX_ROW_W-1:HB_ECX_ROUND_W] == HB_ECX_CODE[HB_ECX_ROW_W-1:HB_ECX_ROUND_W];
  wire [HB_ECX_ROUND_W-1:0] code_wr_round = eng_cx_wr_row[HB_ECX_ROUND_W-1:0];

  // window and class parameters
  reg [HB_WORD_W-1:0] eng_win0;
  reg [HB_SEED_W-1:0] rly_seed;
  reg [PriorsW-1:0] vnu_priors;
  reg [HB_OFFSET_W-1:0] cnu_offset;
  reg [HB_GAMMA_W-1:0] vnu_gamma0;
  reg [HB_LEGLEN_W-1:0] rly_leg_length;
  reg [HB_GAMMA_ENTRIES*HB_GAMMA_W-1:0] vnu_gamma_table;
  reg [SoftTableW-1:0] vnu_soft_table;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_win0 <= {HB_WORD_W{1'b0}};
      rly_seed <= {HB_SEED_W{1'b0}};
      vnu_priors <= {PriorsW{1'b0}};
      cnu_offset <= {HB_OFFSET_W{1'b0}};
      vnu_gamma0 <= {HB_GAMMA_W{1'b0}};
      rly_leg_length <= {HB_LEGLEN_W{1'b0}};
      vnu_gamma_table <= {HB_GAMMA_ENTRIES * HB_GAMMA_W{1'b0}};
      vnu_soft_table <= {SoftTableW{1'b0}};
    end else if (load_wr_valid) begin
      case (eng_wr_addr)
        HB_EA_WIN0: eng_win0 <= acc_wdata;
        HB_EA_WIN1: rly_seed <= acc_wdata[HB_SEED_W-1:0];
        HB_EA_CLS0: begin
          vnu_priors <= acc_wdata[HB_CLS0_PRIOR_LSB+:PriorsW];
          cnu_offset <= acc_wdata[HB_CLS0_OFFSET_LSB+:HB_OFFSET_W];
          vnu_gamma0 <= acc_wdata[HB_CLS0_GAMMA0_LSB+:HB_GAMMA_W];
          rly_leg_length <= acc_wdata[HB_CLS0_LEGLEN_LSB+:HB_LEGLEN_W];
        end
        HB_EA_CLS1: begin
          for (entry = 0; entry < GammaPerWord; entry = entry + 1) begin
            vnu_gamma_table[HB_GAMMA_W*entry+:HB_GAMMA_W] <=
                acc_wdata[GammaByteW*entry+:HB_GAMMA_W];
          end
        end
        HB_EA_CLS2: begin
          for (entry = 0; entry < GammaPerWord; entry = entry + 1) begin
            vnu_gamma_table[HB_GAMMA_W*(GammaPerWord+entry)+:HB_GAMMA_W] <=
                acc_wdata[GammaByteW*entry+:HB_GAMMA_W];
          end
        end
        HB_EA_SOFT0, HB_EA_SOFT1, HB_EA_SOFT2: begin
          for (entry = 0; entry < HB_SOFT_ENTRIES; entry = entry + 1) begin
            if (eng_wr_addr == HB_EA_SOFT0 + entry[10:0] / HB_SOFT_PER_WORD[10:0]) begin
              vnu_soft_table[HB_PRIOR_W*entry+:HB_PRIOR_W] <=
                  acc_wdata[HB_PRIOR_W*(entry%HB_SOFT_PER_WORD)+:HB_PRIOR_W];
            end
          end
        end
        default: ;
      endcase
    end
  end

  // window fields
  wire [HB_ITER_W-1:0] rly_cap = eng_win0[HB_WIN0_CAP_LSB+:HB_ITER_W];
  wire [HB_SOL_W-1:0] rly_solutions = eng_win0[HB_WIN0_SOL_LSB+:HB_SOL_W];
  wire [HB_WSEQ_W-1:0] rly_wseq = eng_win0[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W];
  wire [HB_ROUNDS-1:0] vnu_erase = eng_win0[HB_WIN0_ERASE_LSB+:HB_ROUNDS];
  wire vnu_soft = eng_win0[HB_WIN0_SOFT_BIT];

  // WIN0 never changes while a window runs, so its copy id names the
  // schedule slot of the running window. Before a start it already names the
  // next window's slot, which the prefetch of rows 0 and 1 then serves.
  wire [HB_COPY_W-1:0] sched_slot = eng_win0[HB_WIN0_COPY_LSB+:HB_COPY_W];

  // fixed read latency
  reg [HB_EACC_RD_LAT-1:0] eng_rd_pipe;
  reg [HB_ECX_RD_LAT-1:0] eng_cx_rd_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rd_pipe <= {HB_EACC_RD_LAT{1'b0}};
      eng_cx_rd_pipe <= {HB_ECX_RD_LAT{1'b0}};
    end else begin
      eng_rd_pipe <= {eng_rd_pipe[HB_EACC_RD_LAT-2:0], eng_rd_valid};
      eng_cx_rd_pipe <= {eng_cx_rd_pipe[HB_ECX_RD_LAT-2:0], eng_cx_rd_valid};
    end
  end

  wire [HB_WORD_W-1:0] relay_acc_rdata;
  wire [HB_ECX_DATA_W-1:0] vnu_cx_rdata;
  wire [HB_DEC_W-1:0] relay_cx_rdata;

  assign eng_rd_data_valid = eng_rd_pipe[HB_EACC_RD_LAT-1];
  assign eng_rd_data = relay_acc_rdata;
  assign eng_cx_rd_data_valid = eng_cx_rd_pipe[HB_ECX_RD_LAT-1];
  assign eng_cx_rd_data = vnu_cx_rdata | {{(HB_ECX_DATA_W - HB_DEC_W) {1'b0}}, relay_cx_rdata};

  // unit interconnect
  wire phase_start;
  wire [HB_PHASE_W-1:0] phase_kind;
  wire phase_done;
  wire [HB_VMODE_W-1:0] vnu_mode;
  wire vnu_leg_zero;
  wire [HB_SEED_W-1:0] vnu_leg_key;
  wire vnu_marg_swap;

  wire cnu_in_valid;
  wire [HB_ADDR_W-1:0] cnu_in_addr;
  wire [HB_BANK_BUS_W-1:0] cnu_in_v2c;
  wire [HB_SYN_BITS_W-1:0] cnu_syn;
  wire cnu_out_valid;
  wire [HB_ADDR_W-1:0] cnu_out_addr;
  wire [HB_BANK_BUS_W-1:0] cnu_out_c2v;
  wire cnu_integrity_err;

  wire var_issue_valid;
  wire [HB_VCYC_W-1:0] var_issue_b;
  wire vnu_in_valid;
  wire [HB_VCYC_W-1:0] vnu_in_b;
  wire [HB_DPORT_BUS_W-1:0] vnu_in_data_c2v;
  wire [HB_MEAS_BUS_W-1:0] vnu_in_meas_c2v;
  wire [HB_POSITIONS*HB_TYPE_W-1:0] vnu_in_types;
  wire vnu_out_valid;
  wire [HB_VCYC_W-1:0] vnu_out_b;
  wire [HB_DPORT_BUS_W-1:0] vnu_out_data_v2c;
  wire [HB_MEAS_BUS_W-1:0] vnu_out_meas_v2c;
  wire [HB_DEC_W-1:0] vnu_out_dec;
  wire [HB_PASS_WEIGHT_W-1:0] vnu_out_weight;
  wire vnu_out_any;
  wire vnu_integrity_err;

  wire par_valid;
  wire [HB_BANKS-1:0] par_en;
  wire [HB_PAR_ADDR_BUS_W-1:0] par_addr;
  wire [HB_PAR_BITS_BUS_W-1:0] par_bits;
  wire integrity_err = cnu_integrity_err || vnu_integrity_err;

  hb_cnu u_cnu (
      .clk              (clk),
      .rst_n            (rst_n),
      .cnu_offset       (cnu_offset),
      .cnu_in_valid     (cnu_in_valid),
      .cnu_in_addr      (cnu_in_addr),
      .cnu_in_v2c       (cnu_in_v2c),
      .cnu_in_syn       (cnu_syn),
      .cnu_out_valid    (cnu_out_valid),
      .cnu_out_addr     (cnu_out_addr),
      .cnu_out_c2v      (cnu_out_c2v),
      .cnu_integrity_err(cnu_integrity_err)
  );

  hb_vnu u_vnu (
      .clk              (clk),
      .rst_n            (rst_n),
      .vnu_priors       (vnu_priors),
      .vnu_gamma0       (vnu_gamma0),
      .vnu_gamma_table  (vnu_gamma_table),
      .vnu_erase        (vnu_erase),
      .vnu_soft         (vnu_soft),
      .vnu_soft_table   (vnu_soft_table),
      .vnu_mode         (vnu_mode),
      .vnu_leg_zero     (vnu_leg_zero),
      .vnu_leg_key      (vnu_leg_key),
      .vnu_marg_swap    (vnu_marg_swap),
      .var_issue_valid  (var_issue_valid),
      .var_issue_b      (var_issue_b),
      .vnu_in_valid     (vnu_in_valid),
      .vnu_in_b         (vnu_in_b),
      .vnu_in_data_c2v  (vnu_in_data_c2v),
      .vnu_in_meas_c2v  (vnu_in_meas_c2v),
      .vnu_in_types     (vnu_in_types),
      .vnu_out_valid    (vnu_out_valid),
      .vnu_out_b        (vnu_out_b),
      .vnu_out_data_v2c (vnu_out_data_v2c),
      .vnu_out_meas_v2c (vnu_out_meas_v2c),
      .vnu_out_dec      (vnu_out_dec),
      .vnu_out_weight   (vnu_out_weight),
      .vnu_out_any      (vnu_out_any),
      .vnu_integrity_err(vnu_integrity_err),
      .cx_wr_valid      (cx_wr_valid && cx_marg),
      .cx_rd_valid      (cx_rd_valid && cx_marg),
      .cx_b             (cx_b),
      .cx_wdata         (eng_cx_wr_data),
      .cx_rdata         (vnu_cx_rdata),
      .code_wr_valid    (code_wr_valid),
      .code_wr_round    (code_wr_round),
      .code_wr_data     (eng_cx_wr_data[HB_CODE_ROW_W-1:0])
  );

  hb_emem u_emem (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase_start     (phase_start),
      .phase_kind      (phase_kind),
      .phase_done      (phase_done),
      .cnu_in_valid    (cnu_in_valid),
      .cnu_in_addr     (cnu_in_addr),
      .cnu_in_v2c      (cnu_in_v2c),
      .cnu_out_valid   (cnu_out_valid),
      .cnu_out_addr    (cnu_out_addr),
      .cnu_out_c2v     (cnu_out_c2v),
      .var_issue_valid (var_issue_valid),
      .var_issue_b     (var_issue_b),
      .vnu_in_valid    (vnu_in_valid),
      .vnu_in_b        (vnu_in_b),
      .vnu_in_data_c2v (vnu_in_data_c2v),
      .vnu_in_meas_c2v (vnu_in_meas_c2v),
      .vnu_in_types    (vnu_in_types),
      .vnu_out_valid   (vnu_out_valid),
      .vnu_out_b       (vnu_out_b),
      .vnu_out_data_v2c(vnu_out_data_v2c),
      .vnu_out_meas_v2c(vnu_out_meas_v2c),
      .vnu_out_dec     (vnu_out_dec),
      .par_valid       (par_valid),
      .par_en          (par_en),
      .par_addr        (par_addr),
      .par_bits        (par_bits),
      .sched_slot      (sched_slot),
      .sc_wr_valid     (eng_sc_wr_valid),
      .sc_wr_copy      (eng_sc_wr_copy),
      .sc_wr_row       (eng_sc_wr_row),
      .sc_wr_word      (eng_sc_wr_word),
      .sc_wr_data      (eng_sc_wr_data)
  );

  hb_relay u_relay (
      .clk           (clk),
      .rst_n         (rst_n),
      .rly_start     (eng_start),
      .rly_resume    (eng_resume),
      .rly_stop_req  (eng_stop_req),
      .rly_trunc_req (eng_trunc_req),
      .rly_abort_req (eng_abort_req),
      .rly_release   (eng_release),
      .rly_state     (rly_state),
      .rly_iter_tick (eng_iter_tick),
      .rly_leg_tick  (eng_leg_tick),
      .rly_done      (eng_done),
      .rly_result    (eng_result),
      .rly_cap       (rly_cap),
      .rly_solutions (rly_solutions),
      .rly_leg_length(rly_leg_length),
      .rly_seed      (rly_seed),
      .rly_wseq      (rly_wseq),
      .phase_start   (phase_start),
      .phase_kind    (phase_kind),
      .phase_done    (phase_done),
      .vnu_mode      (vnu_mode),
      .vnu_leg_zero  (vnu_leg_zero),
      .vnu_leg_key   (vnu_leg_key),
      .vnu_marg_swap (vnu_marg_swap),
      .cnu_in_valid  (cnu_in_valid),
      .cnu_in_addr   (cnu_in_addr),
      .cnu_syn       (cnu_syn),
      .vnu_out_valid (vnu_out_valid),
      .vnu_out_b     (vnu_out_b),
      .vnu_out_dec   (vnu_out_dec),
      .vnu_out_weight(vnu_out_weight),
      .vnu_out_any   (vnu_out_any),
      .par_valid     (par_valid),
      .par_en        (par_en),
      .par_addr      (par_addr),
      .par_bits      (par_bits),
      .integrity_err (integrity_err),
      .acc_wr_valid  (acc_wr_valid),
      .load_wr_valid (load_wr_valid),
      .acc_wr_addr   (eng_wr_addr),
      .acc_wdata     (acc_wdata),
      .acc_rd_valid  (acc_rd_valid),
      .acc_rd_addr   (eng_rd_addr),
      .acc_rdata     (relay_acc_rdata),
      .cx_rd_valid   (cx_rd_valid && cx_dec),
      .cx_wr_valid   (cx_wr_valid && cx_dec),
      .cx_unc        (cx_unc),
      .cx_b          (cx_b),
      .cx_wdata      (eng_cx_wr_data[HB_DEC_W-1:0]),
      .cx_rdata      (relay_cx_rdata)
  );

  assign eng_state = rly_state;
  assign eng_win   = eng_win0;

endmodule
