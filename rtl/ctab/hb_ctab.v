// Code tables: four classes, each with an active and a shadow copy. Schedules
// live in the code table SRAM and the class parameters, converted priors and
// soft prior tables in flops. A commit whose copy the engines do not cache
// yet broadcasts the copy's schedule to them after its check pass. Engine
// loads (tab_rd) have strict priority on the SRAM, then the check pass and
// the broadcast, then host accesses, which are held while a commit runs.
module hb_ctab (
    input wire clk,
    input wire rst_n,

    // host access to shadow copies
    input  wire        host_req_valid,
    output wire        host_req_ready,
    input  wire        host_req_write,
    input  wire [15:0] host_req_addr,
    input  wire [31:0] host_req_wdata,
    output wire        host_rsp_valid,
    output wire [31:0] host_rsp_rdata,
    output wire        host_rsp_err,

    // commit
    input  wire        commit_valid,
    input  wire [ 1:0] commit_class,
    output wire        commit_ready,
    output wire [31:0] class_status,

    // stream selections
    input  wire [15:0] cfg_enabled,
    input  wire [31:0] cfg_class,
    output wire [15:0] same_graph,
    output wire [ 3:0] class_valid,
    output wire [31:0] active_m,
    output wire [35:0] active_n,
    output wire [ 3:0] active_index,

    // references by windows
    input wire        ref_set_valid,
    input wire [ 3:0] ref_set_stream,
    input wire [ 2:0] ref_set_copy,
    input wire [15:0] ref_clr,

    // table reads for engine loads
    input  wire        tab_rd_valid,
    output wire        tab_rd_ready,
    input  wire [ 3:0] tab_rd_stream,
    input  wire [ 2:0] tab_rd_copy,
    input  wire [ 7:0] tab_rd_word,
    output wire        tab_rsp_valid,
    output wire [63:0] tab_rsp_data,
    output wire        tab_rsp_tag_err,

    // schedule broadcast to the engines
    output wire        ctab_sc_wr_valid,
    output wire [ 2:0] ctab_sc_wr_copy,
    output wire [ 5:0] ctab_sc_wr_row,
    output wire [ 1:0] ctab_sc_wr_word,
    output wire [63:0] ctab_sc_wr_data,

    // code table SRAM
    output wire        tabram_en,
    output wire        tabram_we,
    output wire [10:0] tabram_addr,
    output wire [63:0] tabram_wdata,
    output wire [63:0] tabram_bmask,
    input  wire [63:0] tabram_rdata,

    // errors
    output wire        ctab_err_valid,
    output wire [ 4:0] ctab_err_code,
    output wire [ 3:0] ctab_err_stream,
    output wire [15:0] ctab_err_detail
);
  `include "hb_defs.vh"
  `include "hb_regs.vh"

  localparam integer M_W = HB_CHECK_W;
  localparam integer N_W = HB_QUBIT_W;
  localparam integer LEGLEN_W = HB_LEGLEN_W;
  localparam [LEGLEN_W-1:0] LEGLEN_MIN = HB_LEGLEN_MIN[LEGLEN_W-1:0];
  localparam [LEGLEN_W-1:0] LEGLEN_MAX = HB_LEGLEN_MAX[LEGLEN_W-1:0];
  localparam integer PRIORS_W = HB_NUM_TYPES * HB_PRIOR_W;
  localparam integer GAMMAS_W = HB_GAMMA_ENTRIES * HB_GAMMA_W;
  localparam integer HALF_W = HB_WORD_W / 2;
  localparam integer RESULT_W = 4;
  localparam integer PARAM_INDEX_W = 4;
  localparam integer SOFT_ENTRIES = HB_SOFT_ENTRIES;
  localparam integer SOFT_INDEX_W = 4;
  localparam integer SOFT_TABLES_W = HB_NUM_COPIES * SOFT_ENTRIES * HB_PRIOR_W;
  localparam integer CLS_VALID_BIT = 2;
  // The shadow-referenced flag rides in the spare bit 3 of each status byte,
  // and the register file moves it to bit 8 of CLASS_STATUS.
  localparam integer CLS_SHADOW_REF_BIT = 3;

  // parameter block words
  localparam [PARAM_INDEX_W-1:0] PARAM_SIZE = 4'd0;
  localparam [PARAM_INDEX_W-1:0] PARAM_OFFSET = 4'd1;
  localparam [PARAM_INDEX_W-1:0] PARAM_GAMMA0 = 4'd2;
  localparam [PARAM_INDEX_W-1:0] PARAM_LEGLEN = 4'd3;
  localparam [PARAM_INDEX_W-1:0] PARAM_PRIOR = 4'd4;
  localparam [PARAM_INDEX_W-1:0] PARAM_GAMMA_TABLE = 4'd8;
  localparam [PARAM_INDEX_W-1:0] PARAM_UNMAPPED = 4'd12;

  // host address windows
  localparam [15:0] CLASS_BLOCK_END = HB_REG_CLASS_BASE + {HB_REG_CLASS_STRIDE[15-HB_CLASS_W:0], {HB_CLASS_W{1'b0}}};
  localparam [15:0] SCHED_END = HB_REG_SCHED_BASE + {HB_REG_SCHED_CLASS_STRIDE[15-HB_CLASS_W:0], {HB_CLASS_W{1'b0}}};
  localparam [15:0] SOFT_END = HB_REG_SOFT_PRIOR + {HB_REG_SOFT_PRIOR_STRIDE[15-HB_CLASS_W:0], {HB_CLASS_W{1'b0}}};
  localparam [6:0] SCHED_ROWS = HB_VAR_CYCLES[6:0];

  // size limits
  localparam [N_W-1:0] N_MIN = HB_DATA_LANES[N_W-1:0];
  localparam [N_W-1:0] N_MAX = HB_MAX_QUBITS[N_W-1:0];
  localparam [M_W-1:0] M_MIN = HB_MEAS_LANES[M_W-1:0];
  localparam [M_W-1:0] M_MAX = HB_MAX_CHECKS[M_W-1:0];
  localparam integer SCHED_ROW_LSB = 5;
  localparam integer SCHED_CLASS_LSB = 12;

  // host access states
  localparam integer HOST_STATE_W = 3;
  localparam [HOST_STATE_W-1:0] HOST_IDLE = 3'd0;
  localparam [HOST_STATE_W-1:0] HOST_EXEC = 3'd1;
  localparam [HOST_STATE_W-1:0] HOST_CONVERT = 3'd2;
  localparam [HOST_STATE_W-1:0] HOST_SRAM = 3'd3;
  localparam [HOST_STATE_W-1:0] HOST_READ_S1 = 3'd4;
  localparam [HOST_STATE_W-1:0] HOST_READ_S2 = 3'd5;

  // copy parameters
  reg [HB_NUM_COPIES*M_W-1:0] copy_m_q;
  reg [HB_NUM_COPIES*N_W-1:0] copy_n_q;
  reg [HB_NUM_COPIES*HB_OFFSET_W-1:0] copy_offset_q;
  reg [HB_NUM_COPIES*HB_GAMMA_W-1:0] copy_gamma0_q;
  reg [HB_NUM_COPIES*LEGLEN_W-1:0] copy_leglen_q;
  reg [HB_NUM_COPIES*PRIORS_W-1:0] copy_prior_q;
  reg [HB_NUM_COPIES*GAMMAS_W-1:0] copy_gamma_q;
  wire [SOFT_TABLES_W-1:0] copy_soft;

  // class state
  reg [HB_NUM_CLASSES-1:0] active_index_q;
  reg [HB_NUM_CLASSES-1:0] class_valid_q;
  reg [HB_NUM_CLASSES*RESULT_W-1:0] result_q;
  reg [HB_NUM_CLASSES*HB_NUM_CLASSES-1:0] same_graph_q;
  reg [HB_NUM_COPIES*HB_NUM_STREAMS-1:0] ref_mask_q;
  reg [HB_NUM_COPIES-1:0] copy_cached_q;

  reg [HB_NUM_COPIES-1:0] copy_referenced;
  integer ref_copy;
  always @(*) begin
    for (ref_copy = 0; ref_copy < HB_NUM_COPIES; ref_copy = ref_copy + 1) begin
      copy_referenced[ref_copy] = |ref_mask_q[HB_NUM_STREAMS*ref_copy+:HB_NUM_STREAMS];
    end
  end

  // reference masks, where a set wins over a clear of the same stream
  reg [HB_NUM_COPIES*HB_NUM_STREAMS-1:0] ref_mask_next;
  integer mask_copy, mask_stream;
  always @(*) begin
    for (mask_copy = 0; mask_copy < HB_NUM_COPIES; mask_copy = mask_copy + 1) begin
      for (mask_stream = 0; mask_stream < HB_NUM_STREAMS; mask_stream = mask_stream + 1) begin
        ref_mask_next[HB_NUM_STREAMS*mask_copy+mask_stream] =
            (ref_set_valid && (ref_set_copy == mask_copy[HB_COPY_W-1:0]) &&
             (ref_set_stream == mask_stream[HB_STREAM_W-1:0])) ||
            (ref_mask_q[HB_NUM_STREAMS*mask_copy+mask_stream] && !ref_clr[mask_stream]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_mask_q <= {(HB_NUM_COPIES * HB_NUM_STREAMS) {1'b0}};
    else ref_mask_q <= ref_mask_next;
  end

  // shared SRAM read register
  reg                  ram_read_s1;
  reg  [HB_WORD_W-1:0] ram_data_s2;

  // engine table reads
  wire                 tab_sram_read;

  hb_ctab_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .tab_rd_valid    (tab_rd_valid),
      .tab_rd_stream   (tab_rd_stream),
      .tab_rd_copy     (tab_rd_copy),
      .tab_rd_word     (tab_rd_word),
      .ref_mask        (ref_mask_q),
      .copy_leglen     (copy_leglen_q),
      .copy_gamma0     (copy_gamma0_q),
      .copy_offset     (copy_offset_q),
      .copy_prior      (copy_prior_q),
      .copy_gamma      (copy_gamma_q),
      .copy_soft       (copy_soft),
      .read_sram       (tab_sram_read),
      .read_ram_data_s2(ram_data_s2),
      .tab_rsp_valid   (tab_rsp_valid),
      .tab_rsp_data    (tab_rsp_data),
      .tab_rsp_tag_err (tab_rsp_tag_err)
  );

  assign tab_rd_ready = 1'b1;

  // commit control
  reg                       commit_busy_q;
  reg  [    HB_CLASS_W-1:0] commit_class_q;
  reg                       host_idle;

  wire                      commit_fire = commit_valid && commit_ready;
  wire [     HB_COPY_W-1:0] commit_shadow_copy = {commit_class_q, !active_index_q[commit_class_q]};

  wire                      check_done;
  wire                      check_bank_conflict;
  wire                      check_out_of_range;
  wire                      check_coverage_bad;
  wire [HB_NUM_CLASSES-1:0] check_differs;
  wire                      check_rd_valid;
  wire [HB_CTAB_ADDR_W-1:0] check_rd_addr;
  wire                      check_rd_grant = check_rd_valid && !tab_sram_read;
  reg                       check_start_q;
  wire                      bcast_start;
  wire                      bcast_done;
  wire                      bcast_rd_valid;
  wire [HB_CTAB_ADDR_W-1:0] bcast_rd_addr;
  wire                      bcast_rd_grant = bcast_rd_valid && !tab_sram_read && !check_rd_valid;

  hb_ctab_check u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .check_start        (check_start_q),
      .check_shadow_copy  (commit_shadow_copy),
      .check_active_index (active_index_q),
      .check_done         (check_done),
      .check_bank_conflict(check_bank_conflict),
      .check_out_of_range (check_out_of_range),
      .check_coverage_bad (check_coverage_bad),
      .check_differs      (check_differs),
      .check_rd_valid     (check_rd_valid),
      .check_rd_grant     (check_rd_grant),
      .check_rd_addr      (check_rd_addr),
      .check_rd_data_s2   (ram_data_s2)
  );

  // shadow copy sizes
  wire [M_W-1:0] shadow_m = copy_m_q[M_W*commit_shadow_copy+:M_W];
  wire [N_W-1:0] shadow_n = copy_n_q[N_W*commit_shadow_copy+:N_W];
  wire [LEGLEN_W-1:0] shadow_leglen = copy_leglen_q[LEGLEN_W*commit_shadow_copy+:LEGLEN_W];
  wire size_bad = (shadow_n[2:0] != 3'd0) || (shadow_n < N_MIN) || (shadow_n > N_MAX) ||
      (shadow_m[1:0] != 2'd0) || (shadow_m < M_MIN) || (shadow_m > M_MAX) ||
      (shadow_leglen < LEGLEN_MIN) || (shadow_leglen > LEGLEN_MAX);

  // graph equality, sizes included
  reg [HB_NUM_CLASSES-1:0] graph_equal;
  reg [HB_NUM_CLASSES-1:0] class_in_use;
  integer graph_class, use_stream;
  always @(*) begin
    for (graph_class = 0; graph_class < HB_NUM_CLASSES; graph_class = graph_class + 1) begin
      graph_equal[graph_class] = class_valid_q[graph_class] && !check_differs[graph_class] &&
          (copy_m_q[M_W*{graph_class[HB_CLASS_W-1:0], active_index_q[graph_class]}+:M_W] == shadow_m) &&
          (copy_n_q[N_W*{graph_class[HB_CLASS_W-1:0], active_index_q[graph_class]}+:N_W] == shadow_n);
      class_in_use[graph_class] = 1'b0;
      for (use_stream = 0; use_stream < HB_NUM_STREAMS; use_stream = use_stream + 1) begin
        if (cfg_enabled[use_stream] && (cfg_class[HB_CLASS_W*use_stream+:HB_CLASS_W] == graph_class[HB_CLASS_W-1:0]))
          class_in_use[graph_class] = 1'b1;
      end
    end
  end

  // The order of the refusal codes when several apply is size, range, bank
  // conflict, coverage and then graph in use.
  reg [RESULT_W-1:0] commit_result;
  always @(*) begin
    if (size_bad) commit_result = HB_COMMIT_BAD_SIZE;
    else if (check_out_of_range) commit_result = HB_COMMIT_OUT_OF_RANGE;
    else if (check_bank_conflict) commit_result = HB_COMMIT_BANK_CONFLICT;
    else if (check_coverage_bad) commit_result = HB_COMMIT_COVERAGE;
    else if (class_in_use[commit_class_q] && !graph_equal[commit_class_q])
      commit_result = HB_COMMIT_GRAPH_IN_USE;
    else commit_result = HB_COMMIT_OK;
  end

  // same_graph row and column
  reg [HB_NUM_CLASSES*HB_NUM_CLASSES-1:0] same_graph_next;
  integer pair_class;
  always @(*) begin
    same_graph_next = same_graph_q;
    for (pair_class = 0; pair_class < HB_NUM_CLASSES; pair_class = pair_class + 1) begin
      if (pair_class[HB_CLASS_W-1:0] == commit_class_q) begin
        same_graph_next[HB_NUM_CLASSES*pair_class+pair_class] = 1'b1;
      end else begin
        same_graph_next[{commit_class_q, pair_class[HB_CLASS_W-1:0]}] = graph_equal[pair_class];
        same_graph_next[{pair_class[HB_CLASS_W-1:0], commit_class_q}] = graph_equal[pair_class];
      end
    end
  end

  // A passed check activates the copy at once when the engines cache it, and
  // otherwise once its broadcast has ended.
  wire commit_accept = check_done && (commit_result == HB_COMMIT_OK);
  wire commit_refuse = check_done && (commit_result != HB_COMMIT_OK);
  wire shadow_cached = copy_cached_q[commit_shadow_copy];
  wire commit_activate = (commit_accept && shadow_cached) || bcast_done;
  wire commit_end = commit_refuse || commit_activate;

  assign bcast_start = commit_accept && !shadow_cached;

  hb_ctab_bcast u_bcast (
      .clk             (clk),
      .rst_n           (rst_n),
      .bcast_start     (bcast_start),
      .bcast_copy      (commit_shadow_copy),
      .bcast_done      (bcast_done),
      .bcast_rd_valid  (bcast_rd_valid),
      .bcast_rd_grant  (bcast_rd_grant),
      .bcast_rd_addr   (bcast_rd_addr),
      .bcast_rd_data_s2(ram_data_s2),
      .sc_wr_valid     (ctab_sc_wr_valid),
      .sc_wr_copy      (ctab_sc_wr_copy),
      .sc_wr_row       (ctab_sc_wr_row),
      .sc_wr_word      (ctab_sc_wr_word),
      .sc_wr_data      (ctab_sc_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_busy_q  <= 1'b0;
      commit_class_q <= {HB_CLASS_W{1'b0}};
      check_start_q  <= 1'b0;
      active_index_q <= {HB_NUM_CLASSES{1'b0}};
      class_valid_q  <= {HB_NUM_CLASSES{1'b0}};
      result_q       <= {HB_NUM_CLASSES{HB_COMMIT_NONE}};
      same_graph_q   <= {(HB_NUM_CLASSES * HB_NUM_CLASSES) {1'b0}};
    end else begin
      check_start_q <= commit_fire;
      if (commit_fire) begin
        commit_busy_q  <= 1'b1;
        commit_class_q <= commit_class;
      end
      if (commit_end) begin
        commit_busy_q <= 1'b0;
        result_q[RESULT_W*commit_class_q+:RESULT_W] <= commit_refuse ? commit_result : HB_COMMIT_OK;
      end
      if (commit_activate) begin
        active_index_q[commit_class_q] <= !active_index_q[commit_class_q];
        class_valid_q[commit_class_q]  <= 1'b1;
        same_graph_q                   <= same_graph_next;
      end
    end
  end

  assign commit_ready = !commit_busy_q && host_idle;

  // host access
  reg [HOST_STATE_W-1:0] host_state_q;
  reg                    host_write_q;
  reg [            15:0] host_addr_q;
  reg [            31:0] host_wdata_q;
  reg                    host_rsp_valid_q;
  reg [            31:0] host_rsp_rdata_q;
  reg                    host_rsp_err_q;
  reg                    host_half_s1;
  reg                    host_half_s2;

  always @(*) host_idle = (host_state_q == HOST_IDLE);

  assign host_req_ready = host_idle && !commit_busy_q;
  wire host_fire = host_req_valid && host_req_ready;

  wire host_in_params = (host_addr_q >= HB_REG_CLASS_BASE) && (host_addr_q < CLASS_BLOCK_END);
  wire host_in_sched = (host_addr_q >= HB_REG_SCHED_BASE) && (host_addr_q < SCHED_END);
  wire host_in_soft = (host_addr_q >= HB_REG_SOFT_PRIOR) && (host_addr_q < SOFT_END);
  wire [HB_CLASS_W-1:0] host_param_class = host_addr_q[7:6];
  wire [PARAM_INDEX_W-1:0] host_param_index = host_addr_q[5:2];
  wire [HB_CLASS_W-1:0] host_sched_class = host_addr_q[SCHED_CLASS_LSB+:HB_CLASS_W];
  wire [6:0] host_sched_row = host_addr_q[SCHED_CLASS_LSB-1:SCHED_ROW_LSB];
  wire [2:0] host_sched_word = host_addr_q[SCHED_ROW_LSB-1:2];
  wire host_sched_mapped = host_in_sched && (host_sched_row < SCHED_ROWS);
  wire host_param_mapped = host_in_params && (host_param_index < PARAM_UNMAPPED);
  wire host_mapped = host_sched_mapped || host_param_mapped || host_in_soft;
  wire [HB_CLASS_W-1:0] host_class = host_in_sched ? host_sched_class : host_param_class;
  wire [HB_COPY_W-1:0] host_copy = {host_class, !active_index_q[host_class]};
  wire host_copy_busy = copy_referenced[host_copy];
  wire [HB_CTAB_ADDR_W-1:0] host_ram_addr = {host_copy, host_sched_row[5:0], host_sched_word[2:1]};
  wire host_leglen_bad = (host_wdata_q < HB_LEGLEN_MIN) || (host_wdata_q > HB_LEGLEN_MAX);
  wire host_is_prior = host_in_params && (host_param_index[3:2] == PARAM_PRIOR[3:2]);
  wire host_converts = host_is_prior || host_in_soft;
  wire [SOFT_INDEX_W-1:0] host_soft_entry = host_addr_q[5:2];
  wire host_is_gamma = (host_param_index[3:2] == PARAM_GAMMA_TABLE[3:2]);
  wire [1:0] host_sub_index = host_param_index[1:0];

  wire conv_out_valid;
  wire conv_out_invalid;
  wire [HB_PRIOR_W-1:0] conv_out_prior;
  wire conv_start = (host_state_q == HOST_EXEC) && host_write_q && host_mapped && host_converts &&
      !host_copy_busy;
  wire conv_take = (host_state_q == HOST_CONVERT) && conv_out_valid && !conv_out_invalid;

  wire [HB_PRIOR_W-1:0] soft_rdata;

  hb_ctab_soft u_soft (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_wr_valid(conv_take && host_in_soft),
      .soft_wr_copy (host_copy),
      .soft_wr_entry(host_soft_entry),
      .soft_wr_prior(conv_out_prior),
      .soft_rd_copy (host_copy),
      .soft_rd_entry(host_soft_entry),
      .soft_rd_prior(soft_rdata),
      .copy_soft    (copy_soft)
  );

  hb_prior_conv u_conv (
      .clk             (clk),
      .rst_n           (rst_n),
      .conv_in_valid   (conv_start),
      .conv_in_bits    (host_wdata_q),
      .conv_out_valid  (conv_out_valid),
      .conv_out_invalid(conv_out_invalid),
      .conv_out_prior  (conv_out_prior)
  );

  // parameter read data
  // gamma entries of the addressed word
  reg [31:0] gamma_read;
  integer read_entry;
  always @(*) begin
    gamma_read = 32'd0;
    for (read_entry = 0; read_entry < 4; read_entry = read_entry + 1) begin
      gamma_read[8*read_entry+:HB_GAMMA_W] =
          copy_gamma_q[GAMMAS_W*host_copy+HB_GAMMA_W*(4*host_sub_index+read_entry)+:HB_GAMMA_W];
    end
  end

  reg [31:0] param_rdata;
  always @(*) begin
    param_rdata = 32'd0;
    case (host_param_index)
      PARAM_SIZE: begin
        param_rdata[HB_SIZE_M_LSB+:M_W] = copy_m_q[M_W*host_copy+:M_W];
        param_rdata[HB_SIZE_N_LSB+:N_W] = copy_n_q[N_W*host_copy+:N_W];
      end
      PARAM_OFFSET:
      param_rdata[HB_OFFSET_W-1:0] = copy_offset_q[HB_OFFSET_W*host_copy+:HB_OFFSET_W];
      PARAM_GAMMA0: param_rdata[HB_GAMMA_W-1:0] = copy_gamma0_q[HB_GAMMA_W*host_copy+:HB_GAMMA_W];
      PARAM_LEGLEN: param_rdata[LEGLEN_W-1:0] = copy_leglen_q[LEGLEN_W*host_copy+:LEGLEN_W];
      default: begin
        if (host_is_prior) begin
          param_rdata[HB_PRIOR_W-1:0] =
              copy_prior_q[PRIORS_W*host_copy+HB_PRIOR_W*host_sub_index+:HB_PRIOR_W];
        end else if (host_is_gamma) begin
          param_rdata = gamma_read;
        end
      end
    endcase
    if (host_in_soft) param_rdata = {{(32 - HB_PRIOR_W) {1'b0}}, soft_rdata};
  end

  // one GAMMA_TABLE word
  reg [4*HB_GAMMA_W-1:0] gamma_write;
  integer write_entry;
  always @(*) begin
    for (write_entry = 0; write_entry < 4; write_entry = write_entry + 1) begin
      gamma_write[HB_GAMMA_W*write_entry+:HB_GAMMA_W] = host_wdata_q[8*write_entry+:HB_GAMMA_W];
    end
  end

  // SRAM port
  wire host_ram_request = (host_state_q == HOST_SRAM);
  wire host_ram_grant = host_ram_request && !tab_sram_read && !check_rd_valid && !bcast_rd_valid;

  reg ram_en;
  reg ram_we;
  reg [HB_CTAB_ADDR_W-1:0] ram_addr;
  always @(*) begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {HB_CTAB_ADDR_W{1'b0}};
    if (tab_sram_read) begin
      ram_en   = 1'b1;
      ram_addr = {tab_rd_copy, tab_rd_word};
    end else if (check_rd_valid) begin
      ram_en   = 1'b1;
      ram_addr = check_rd_addr;
    end else if (bcast_rd_valid) begin
      ram_en   = 1'b1;
      ram_addr = bcast_rd_addr;
    end else if (host_ram_request) begin
      ram_en   = 1'b1;
      ram_we   = host_write_q;
      ram_addr = host_ram_addr;
    end
  end

  assign tabram_en = ram_en;
  assign tabram_we = ram_we;
  assign tabram_addr = ram_addr;
  assign tabram_wdata = {host_wdata_q, host_wdata_q};
  assign tabram_bmask = host_sched_word[0] ? {{HALF_W{1'b1}}, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, {HALF_W{1'b1}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_s1 <= 1'b0;
      ram_data_s2 <= {HB_WORD_W{1'b0}};
    end else begin
      ram_read_s1 <= ram_en && !ram_we;
      if (ram_read_s1) ram_data_s2 <= tabram_rdata;
    end
  end

  // host sequencing and copy writes
  reg                       err_valid_q;
  reg [  HB_ERR_CODE_W-1:0] err_code_q;
  reg [HB_ERR_DETAIL_W-1:0] err_detail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q     <= HOST_IDLE;
      host_write_q     <= 1'b0;
      host_addr_q      <= 16'd0;
      host_wdata_q     <= 32'd0;
      host_rsp_valid_q <= 1'b0;
      host_rsp_rdata_q <= 32'd0;
      host_rsp_err_q   <= 1'b0;
      host_half_s1     <= 1'b0;
      host_half_s2     <= 1'b0;
      copy_m_q         <= {(HB_NUM_COPIES * M_W) {1'b0}};
      copy_n_q         <= {(HB_NUM_COPIES * N_W) {1'b0}};
      copy_offset_q    <= {(HB_NUM_COPIES * HB_OFFSET_W) {1'b0}};
      copy_gamma0_q    <= {(HB_NUM_COPIES * HB_GAMMA_W) {1'b0}};
      copy_leglen_q    <= {(HB_NUM_COPIES * LEGLEN_W) {1'b0}};
      copy_prior_q     <= {(HB_NUM_COPIES * PRIORS_W) {1'b0}};
      copy_gamma_q     <= {(HB_NUM_COPIES * GAMMAS_W) {1'b0}};
      copy_cached_q    <= {HB_NUM_COPIES{1'b0}};
      err_valid_q      <= 1'b0;
      err_code_q       <= {HB_ERR_CODE_W{1'b0}};
      err_detail_q     <= {HB_ERR_DETAIL_W{1'b0}};
    end else begin
      host_rsp_valid_q <= 1'b0;
      host_rsp_err_q   <= 1'b0;
      host_rsp_rdata_q <= 32'd0;
      err_valid_q      <= 1'b0;
      host_half_s2     <= host_half_s1;

      if (bcast_done) copy_cached_q[commit_shadow_copy] <= 1'b1;
      if (commit_refuse) begin
        err_valid_q  <= 1'b1;
        err_code_q   <= HB_ERR_COMMIT_REFUSED;
        err_detail_q <= {{(HB_ERR_DETAIL_W - RESULT_W) {1'b0}}, commit_result};
      end

      case (host_state_q)
        HOST_IDLE: begin
          if (host_fire) begin
            host_state_q <= HOST_EXEC;
            host_write_q <= host_req_write;
            host_addr_q  <= host_req_addr;
            host_wdata_q <= host_req_wdata;
          end
        end

        HOST_EXEC: begin
          // a refused write is logged with its byte address as detail
          err_detail_q <= host_addr_q;
          if (!host_mapped) begin
            host_state_q     <= HOST_IDLE;
            host_rsp_valid_q <= 1'b1;
            host_rsp_err_q   <= 1'b1;
          end else if (host_sched_mapped) begin
            if (host_write_q && host_copy_busy) begin
              host_state_q     <= HOST_IDLE;
              host_rsp_valid_q <= 1'b1;
              host_rsp_err_q   <= 1'b1;
              err_valid_q      <= 1'b1;
              err_code_q       <= HB_ERR_COPY_BUSY;
            end else begin
              host_state_q <= HOST_SRAM;
            end
          end else if (!host_write_q) begin
            host_state_q     <= HOST_IDLE;
            host_rsp_valid_q <= 1'b1;
            host_rsp_rdata_q <= param_rdata;
          end else if (host_copy_busy) begin
            host_state_q     <= HOST_IDLE;
            host_rsp_valid_q <= 1'b1;
            host_rsp_err_q   <= 1'b1;
            err_valid_q      <= 1'b1;
            err_code_q       <= HB_ERR_COPY_BUSY;
          end else if (host_converts) begin
            host_state_q <= HOST_CONVERT;
          end else if ((host_param_index == PARAM_LEGLEN) && host_leglen_bad) begin
            host_state_q     <= HOST_IDLE;
            host_rsp_valid_q <= 1'b1;
            host_rsp_err_q   <= 1'b1;
            err_valid_q      <= 1'b1;
            err_code_q       <= HB_ERR_BAD_VALUE;
          end else begin
            host_state_q             <= HOST_IDLE;
            host_rsp_valid_q         <= 1'b1;
            copy_cached_q[host_copy] <= 1'b0;
            case (host_param_index)
              PARAM_SIZE: begin
                copy_m_q[M_W*host_copy+:M_W] <= host_wdata_q[HB_SIZE_M_LSB+:M_W];
                copy_n_q[N_W*host_copy+:N_W] <= host_wdata_q[HB_SIZE_N_LSB+:N_W];
              end
              PARAM_OFFSET:
              copy_offset_q[HB_OFFSET_W*host_copy+:HB_OFFSET_W] <= host_wdata_q[HB_OFFSET_W-1:0];
              PARAM_GAMMA0:
              copy_gamma0_q[HB_GAMMA_W*host_copy+:HB_GAMMA_W] <= host_wdata_q[HB_GAMMA_W-1:0];
              PARAM_LEGLEN:
              copy_leglen_q[LEGLEN_W*host_copy+:LEGLEN_W] <= host_wdata_q[LEGLEN_W-1:0];
              default: begin
                if (host_is_gamma)
                  copy_gamma_q[GAMMAS_W*host_copy+HB_GAMMA_W*4*host_sub_index+:4*HB_GAMMA_W] <= gamma_write;
              end
            endcase
          end
        end

        HOST_CONVERT: begin
          if (conv_out_valid) begin
            host_state_q     <= HOST_IDLE;
            host_rsp_valid_q <= 1'b1;
            if (conv_out_invalid) begin
              host_rsp_err_q <= 1'b1;
              err_valid_q    <= 1'b1;
              err_code_q     <= HB_ERR_PRIOR_INVALID;
            end else begin
              copy_cached_q[host_copy] <= 1'b0;
              if (!host_in_soft)
                copy_prior_q[PRIORS_W*host_copy+HB_PRIOR_W*host_sub_index+:HB_PRIOR_W] <= conv_out_prior;
            end
          end
        end

        HOST_SRAM: begin
          if (host_ram_grant) begin
            if (host_write_q) begin
              host_state_q             <= HOST_IDLE;
              host_rsp_valid_q         <= 1'b1;
              copy_cached_q[host_copy] <= 1'b0;
            end else begin
              host_state_q <= HOST_READ_S1;
              host_half_s1 <= host_sched_word[0];
            end
          end
        end

        HOST_READ_S1: host_state_q <= HOST_READ_S2;

        HOST_READ_S2: begin
          host_state_q <= HOST_IDLE;
          host_rsp_valid_q <= 1'b1;
          host_rsp_rdata_q <= host_half_s2 ? ram_data_s2[HB_WORD_W-1:HALF_W] : ram_data_s2[HALF_W-1:0];
        end

        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  assign host_rsp_valid  = host_rsp_valid_q;
  assign host_rsp_rdata  = host_rsp_rdata_q;
  assign host_rsp_err    = host_rsp_err_q;

  assign ctab_err_valid  = err_valid_q;
  assign ctab_err_code   = err_code_q;
  // class errors belong to no stream and log stream 0
  assign ctab_err_stream = {HB_STREAM_W{1'b0}};
  assign ctab_err_detail = err_detail_q;

  // status outputs
  genvar g_cls;
  generate
    for (g_cls = 0; g_cls < HB_NUM_CLASSES; g_cls = g_cls + 1) begin : g_class
      localparam [HB_CLASS_W-1:0] CLASS_ID = g_cls;
      wire [HB_COPY_W-1:0] active_copy = {CLASS_ID, active_index_q[g_cls]};
      wire [HB_COPY_W-1:0] shadow_copy = {CLASS_ID, !active_index_q[g_cls]};

      assign class_status[8*g_cls+HB_CLS_BUSY_BIT] = commit_busy_q && (commit_class_q == g_cls);
      assign class_status[8*g_cls+HB_CLS_ACTIVE_BIT] = active_index_q[g_cls];
      assign class_status[8*g_cls+CLS_VALID_BIT] = class_valid_q[g_cls];
      assign class_status[8*g_cls+CLS_SHADOW_REF_BIT] = copy_referenced[shadow_copy];
      assign class_status[8*g_cls+HB_CLS_RESULT_LSB+:RESULT_W] = result_q[RESULT_W*g_cls+:RESULT_W];
      assign active_m[M_W*g_cls+:M_W] = copy_m_q[M_W*active_copy+:M_W];
      assign active_n[N_W*g_cls+:N_W] = copy_n_q[N_W*active_copy+:N_W];
    end
  endgenerate

  assign same_graph   = same_graph_q;
  assign class_valid  = class_valid_q;
  assign active_index = active_index_q;

endmodule
