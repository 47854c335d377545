// Register file: the AXI4-Lite slave, the stream configuration, counters,
// interrupts and the error log. Host accesses run one at a time through a
// decode stage and an execute stage, alternating between a pending write and
// a pending read. Class parameter, soft prior and schedule addresses are
// passed on to the code tables and their response is returned as it comes.
module hb_csr (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are ignored
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        irq,

    input wire csr_ready_en,

    // stream configuration
    output wire [ 15:0] cfg_enabled,
    output wire [ 15:0] cfg_enable_pulse,
    output wire [ 15:0] cfg_disable_pulse,
    output wire [127:0] cfg_epoch,
    output wire [ 31:0] cfg_class,
    output wire [ 63:0] cfg_weight,
    output wire [127:0] cfg_cap,
    output wire [ 47:0] cfg_solutions,
    output wire [383:0] cfg_period,
    output wire [511:0] cfg_seed,
    output wire [ 15:0] cfg_soft,
    input  wire [ 15:0] stream_active,
    input  wire [ 15:0] stream_halted,

    // code tables
    output wire        host_req_valid,
    input  wire        host_req_ready,
    output wire        host_req_write,
    output wire [15:0] host_req_addr,
    output wire [31:0] host_req_wdata,
    input  wire        host_rsp_valid,
    input  wire [31:0] host_rsp_rdata,
    input  wire        host_rsp_err,
    output wire        commit_valid,
    output wire [ 1:0] commit_class,
    input  wire        commit_ready,
    input  wire [31:0] class_status,
    input  wire [15:0] same_graph,
    input  wire [ 3:0] class_valid,

    // status and counters
    input wire [ 3:0] engine_busy,
    input wire [15:0] cnt_window_inc,
    input wire [15:0] cnt_iter_inc,
    input wire [15:0] cnt_preempt_inc,
    input wire [15:0] cnt_miss_inc,
    input wire [15:0] cnt_unconv_inc,
    input wire        ev_drop,
    input wire        ev_sync_lost,
    input wire        ev_integrity,

    // error sources
    input wire [ 3:0] err_valid,
    input wire [19:0] err_code,
    input wire [15:0] err_stream,
    input wire [63:0] err_detail
);
  `include "hb_defs.vh"
  `include "hb_regs.vh"

  localparam integer ADDR_W = HB_AXIL_ADDR_W;
  localparam integer DATA_W = HB_AXIL_DATA_W;
  localparam integer ENTRY_W = HB_ERR_CODE_W + HB_STREAM_W + HB_ERR_DETAIL_W;
  localparam integer EXT_SOURCES = 4;
  localparam integer SOURCES = EXT_SOURCES + 1;
  localparam integer LOG_LEVEL_W = 5;
  localparam integer CAP_W = HB_ITER_W;
  localparam integer CLS_STATUS_W = 8;
  localparam integer CLS_VALID_BIT = 2;
  localparam integer CLS_SHADOW_REF_PORT_BIT = 3;
  localparam [3:0] FULL_STRB = 4'hF;

  // access states
  localparam integer ACC_STATE_W = 3;
  localparam [ACC_STATE_W-1:0] ACC_IDLE = 3'd0;
  localparam [ACC_STATE_W-1:0] ACC_DECODE = 3'd1;
  localparam [ACC_STATE_W-1:0] ACC_EXEC = 3'd2;
  localparam [ACC_STATE_W-1:0] ACC_TABLE_REQ = 3'd3;
  localparam [ACC_STATE_W-1:0] ACC_TABLE_WAIT = 3'd4;

  // decoded register groups
  localparam integer GROUP_W = 3;
  localparam [GROUP_W-1:0] GROUP_UNMAPPED = 3'd0;
  localparam [GROUP_W-1:0] GROUP_GLOBAL = 3'd1;
  localparam [GROUP_W-1:0] GROUP_CLASS_STATUS = 3'd2;
  localparam [GROUP_W-1:0] GROUP_STREAM = 3'd3;
  localparam [GROUP_W-1:0] GROUP_COUNTER = 3'd4;
  localparam [GROUP_W-1:0] GROUP_TABLE = 3'd5;

  // global registers by word index
  localparam integer INDEX_W = 4;
  localparam [INDEX_W-1:0] GLOBAL_ID = HB_REG_ID[5:2];
  localparam [INDEX_W-1:0] GLOBAL_STATUS = HB_REG_STATUS[5:2];
  localparam [INDEX_W-1:0] GLOBAL_IRQ_STATUS = HB_REG_IRQ_STATUS[5:2];
  localparam [INDEX_W-1:0] GLOBAL_IRQ_ENABLE = HB_REG_IRQ_ENABLE[5:2];
  localparam [INDEX_W-1:0] GLOBAL_ERRLOG = HB_REG_ERRLOG[5:2];
  localparam [INDEX_W-1:0] GLOBAL_ERRLOG_LEVEL = HB_REG_ERRLOG_LEVEL[5:2];
  localparam [INDEX_W-1:0] GLOBAL_COUNTER_CLEAR = HB_REG_COUNTER_CLEAR[5:2];
  localparam [INDEX_W-1:0] GLOBAL_DROPPED = HB_REG_DROPPED[5:2];
  localparam [INDEX_W-1:0] GLOBAL_CLASS_COMMIT = HB_REG_CLASS_COMMIT[5:2];
  localparam [INDEX_W-1:0] GLOBAL_INPUT_MODE = HB_REG_INPUT_MODE[5:2];

  // stream registers by word index
  localparam [INDEX_W-1:0] SREG_ENABLE = HB_SREG_ENABLE[5:2];
  localparam [INDEX_W-1:0] SREG_CLASS = HB_SREG_CLASS[5:2];
  localparam [INDEX_W-1:0] SREG_WEIGHT = HB_SREG_WEIGHT[5:2];
  localparam [INDEX_W-1:0] SREG_CAP = HB_SREG_CAP[5:2];
  localparam [INDEX_W-1:0] SREG_SOLUTIONS = HB_SREG_SOLUTIONS[5:2];
  localparam [INDEX_W-1:0] SREG_PERIOD = HB_SREG_PERIOD[5:2];
  localparam [INDEX_W-1:0] SREG_SEED = HB_SREG_SEED[5:2];
  localparam [INDEX_W-1:0] SREG_STATUS = HB_SREG_STATUS[5:2];
  localparam [INDEX_W-1:0] CREG_LIMIT = 4'd5;

  // address windows
  localparam integer CLASS_SHIFT = HB_CLASS_W;
  localparam integer STREAM_SHIFT = HB_STREAM_W;
  localparam [ADDR_W-1:0] CLASS_STATUS_END =
      HB_REG_CLASS_STATUS + {HB_REG_CLASS_STATUS_STRIDE[ADDR_W-1-CLASS_SHIFT:0], {CLASS_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] STREAM_END =
      HB_REG_STREAM_BASE + {HB_REG_STREAM_STRIDE[ADDR_W-1-STREAM_SHIFT:0], {STREAM_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] COUNT_END =
      HB_REG_COUNT_BASE + {HB_REG_COUNT_STRIDE[ADDR_W-1-STREAM_SHIFT:0], {STREAM_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] CLASS_BLOCK_END =
      HB_REG_CLASS_BASE + {HB_REG_CLASS_STRIDE[ADDR_W-1-CLASS_SHIFT:0], {CLASS_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] SCHED_END =
      HB_REG_SCHED_BASE + {HB_REG_SCHED_CLASS_STRIDE[ADDR_W-1-CLASS_SHIFT:0], {CLASS_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] SOFT_END =
      HB_REG_SOFT_PRIOR + {HB_REG_SOFT_PRIOR_STRIDE[ADDR_W-1-CLASS_SHIFT:0], {CLASS_SHIFT{1'b0}}};
  localparam [ADDR_W-1:0] GLOBAL_END = HB_REG_INPUT_MODE + 16'd4;

  // reset values and ranges
  localparam [HB_WEIGHT_CFG_W-1:0] WEIGHT_RESET = 4'd1;
  localparam [CAP_W-1:0] CAP_RESET = HB_CAP_MAX[CAP_W-1:0];
  localparam [HB_SOL_W-1:0] SOLUTIONS_RESET = 3'd1;
  localparam [HB_PERIOD_W-1:0] PERIOD_RESET = 24'd4000;
  localparam [DATA_W-1:0] WEIGHT_MAX = 32'd8;
  localparam [DATA_W-1:0] CAP_MAX = HB_CAP_MAX;
  localparam [DATA_W-1:0] SOLUTIONS_MAX = HB_SOL_MAX;
  localparam [DATA_W-1:0] PERIOD_MAX = {{(DATA_W - HB_PERIOD_W) {1'b0}}, {HB_PERIOD_W{1'b1}}};
  localparam [DATA_W-1:0] CLASS_MAX = HB_NUM_CLASSES - 1;

  // AXI4-Lite channels
  wire              wr_req_valid;
  wire [ADDR_W-1:0] wr_req_addr;
  wire [DATA_W-1:0] wr_req_data;
  wire [       3:0] wr_req_strb;
  wire              rd_req_valid;
  wire [ADDR_W-1:0] rd_req_addr;
  reg               wr_done;
  reg               rd_done;
  reg               done_err;
  reg  [DATA_W-1:0] rd_done_data;

  hb_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .axil_ready_en (csr_ready_en),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_req_valid  (wr_req_valid),
      .wr_req_addr   (wr_req_addr),
      .wr_req_data   (wr_req_data),
      .wr_req_strb   (wr_req_strb),
      .wr_done       (wr_done),
      .wr_done_err   (done_err),
      .rd_req_valid  (rd_req_valid),
      .rd_req_addr   (rd_req_addr),
      .rd_done       (rd_done),
      .rd_done_data  (rd_done_data),
      .rd_done_err   (done_err)
  );

  // access capture
  reg  [ACC_STATE_W-1:0] acc_state_q;
  reg                    acc_prefer_read_q;
  reg                    acc_write_q;
  reg  [     ADDR_W-1:0] acc_addr_q;
  reg  [     DATA_W-1:0] acc_data_q;
  reg  [            3:0] acc_strb_q;

  wire                   take_write = wr_req_valid && (!rd_req_valid || !acc_prefer_read_q);
  wire                   take_read = rd_req_valid && !take_write;

  // decode of the captured access
  wire [     ADDR_W-1:0] word_addr = {acc_addr_q[ADDR_W-1:2], 2'b00};
  // block word offsets
  wire [            6:0] stream_offset = acc_addr_q[8:2] - HB_REG_STREAM_BASE[8:2];
  wire [            6:0] count_offset = acc_addr_q[8:2] - HB_REG_COUNT_BASE[8:2];

  reg  [    GROUP_W-1:0] group;
  reg  [    INDEX_W-1:0] index;
  reg  [HB_STREAM_W-1:0] stream_index;
  always @(*) begin
    group        = GROUP_UNMAPPED;
    index        = word_addr[5:2];
    stream_index = {HB_STREAM_W{1'b0}};
    if (word_addr < GLOBAL_END) begin
      group = GROUP_GLOBAL;
    end else if ((word_addr >= HB_REG_CLASS_STATUS) && (word_addr < CLASS_STATUS_END)) begin
      group = GROUP_CLASS_STATUS;
    end else if ((word_addr >= HB_REG_STREAM_BASE) && (word_addr < STREAM_END)) begin
      group        = GROUP_STREAM;
      index        = {1'b0, stream_offset[2:0]};
      stream_index = stream_offset[6:3];
    end else if ((word_addr >= HB_REG_COUNT_BASE) && (word_addr < COUNT_END)) begin
      index        = {1'b0, count_offset[2:0]};
      stream_index = count_offset[6:3];
      if (index < CREG_LIMIT) group = GROUP_COUNTER;
    end else if (((word_addr >= HB_REG_CLASS_BASE) && (word_addr < CLASS_BLOCK_END)) ||
                 ((word_addr >= HB_REG_SOFT_PRIOR) && (word_addr < SOFT_END)) ||
                 ((word_addr >= HB_REG_SCHED_BASE) && (word_addr < SCHED_END))) begin
      group = GROUP_TABLE;
    end
  end

  reg value_ok;
  always @(*) begin
    value_ok = 1'b1;
    if (group == GROUP_STREAM) begin
      case (index)
        SREG_ENABLE: value_ok = (acc_data_q <= 32'd1);
        SREG_CLASS: value_ok = (acc_data_q <= CLASS_MAX);
        SREG_WEIGHT: value_ok = (acc_data_q != 32'd0) && (acc_data_q <= WEIGHT_MAX);
        SREG_CAP: value_ok = (acc_data_q != 32'd0) && (acc_data_q <= CAP_MAX);
        SREG_SOLUTIONS: value_ok = (acc_data_q != 32'd0) && (acc_data_q <= SOLUTIONS_MAX);
        SREG_PERIOD: value_ok = (acc_data_q != 32'd0) && (acc_data_q <= PERIOD_MAX);
        default: value_ok = 1'b1;
      endcase
    end else if ((group == GROUP_GLOBAL) && (index == GLOBAL_CLASS_COMMIT)) begin
      value_ok = (acc_data_q <= CLASS_MAX);
    end else if ((group == GROUP_GLOBAL) && (index == GLOBAL_INPUT_MODE)) begin
      value_ok = (acc_data_q[DATA_W-1:HB_NUM_STREAMS] == {(DATA_W - HB_NUM_STREAMS) {1'b0}});
    end
  end

  reg [GROUP_W-1:0] dec_group_q;
  reg [INDEX_W-1:0] dec_index_q;
  reg [HB_STREAM_W-1:0] dec_stream_q;
  reg dec_value_ok_q;
  reg dec_strb_ok_q;

  // stream configuration registers
  reg [HB_NUM_STREAMS-1:0] enabled_q;
  reg [HB_NUM_STREAMS-1:0] enable_pulse_q;
  reg [HB_NUM_STREAMS-1:0] disable_pulse_q;
  reg [HB_NUM_STREAMS*HB_EPOCH_W-1:0] epoch_q;
  reg [HB_NUM_STREAMS*HB_CLASS_W-1:0] class_q;
  reg [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] weight_q;
  reg [HB_NUM_STREAMS*CAP_W-1:0] cap_q;
  reg [HB_NUM_STREAMS*HB_SOL_W-1:0] solutions_q;
  reg [HB_NUM_STREAMS*HB_PERIOD_W-1:0] period_q;
  reg [HB_NUM_STREAMS*HB_SEED_W-1:0] seed_q;
  reg [HB_NUM_STREAMS-1:0] soft_q;

  // global registers
  reg [HB_IRQ_W-1:0] irq_status_q;
  reg [HB_IRQ_W-1:0] irq_enable_q;
  reg irq_q;
  reg [DATA_W-1:0] dropped_q;
  reg log_overflow_q;

  // error log
  reg local_err_valid_q;
  reg [HB_ERR_CODE_W-1:0] local_err_code_q;
  reg [HB_STREAM_W-1:0] local_err_stream_q;
  reg [HB_ERR_DETAIL_W-1:0] local_err_detail_q;
  wire log_valid;
  wire [ENTRY_W-1:0] log_entry;
  wire [LOG_LEVEL_W-1:0] log_level;
  wire log_overflow;
  wire log_pop;

  // selected stream and class
  wire [HB_CLASS_W-1:0] sel_class = class_q[HB_CLASS_W*dec_stream_q+:HB_CLASS_W];
  wire [HB_CLASS_W-1:0] new_class = acc_data_q[HB_CLASS_W-1:0];
  wire sel_enabled = enabled_q[dec_stream_q];
  wire                  commit_busy_any = class_status[8*0+HB_CLS_BUSY_BIT] ||
      class_status[8*1+HB_CLS_BUSY_BIT] || class_status[8*2+HB_CLS_BUSY_BIT] ||
      class_status[8*3+HB_CLS_BUSY_BIT];

  wire exec = (acc_state_q == ACC_EXEC);
  wire exec_write = exec && acc_write_q && dec_strb_ok_q && dec_value_ok_q;
  wire is_stream_write = exec_write && (dec_group_q == GROUP_STREAM);
  wire is_global_write = exec_write && (dec_group_q == GROUP_GLOBAL);

  // Enables and class changes wait while a commit check runs, so that the
  // check sees the stream selections that hold when its result applies.
  wire hold_for_commit = acc_write_q && dec_value_ok_q && (dec_group_q == GROUP_STREAM) &&
      ((dec_index_q == SREG_ENABLE) || (dec_index_q == SREG_CLASS)) && commit_busy_any;

  wire enable_request = is_stream_write && (dec_index_q == SREG_ENABLE) && acc_data_q[0] &&
      !sel_enabled && !hold_for_commit;
  wire enable_refused = enable_request && (stream_active[dec_stream_q] || !class_valid[sel_class]);
  wire enable_take = enable_request && !enable_refused;
  wire disable_take = is_stream_write && (dec_index_q == SREG_ENABLE) && !acc_data_q[0] &&
      sel_enabled && !hold_for_commit;
  wire class_request = is_stream_write && (dec_index_q == SREG_CLASS) && !hold_for_commit;
  wire class_refused = class_request &&
      (!class_valid[new_class] || (sel_enabled && !same_graph[{sel_class, new_class}]));
  wire class_take = class_request && !class_refused;
  wire commit_request = is_global_write && (dec_index_q == GLOBAL_CLASS_COMMIT);
  wire counter_clear = is_global_write && (dec_index_q == GLOBAL_COUNTER_CLEAR);
  wire irq_clear = is_global_write && (dec_index_q == GLOBAL_IRQ_STATUS);

  // A mode write may only flip the bits of disabled streams, else it is
  // refused whole.
  wire mode_request = is_global_write && (dec_index_q == GLOBAL_INPUT_MODE);
  wire [HB_NUM_STREAMS-1:0] mode_flips = acc_data_q[HB_NUM_STREAMS-1:0] ^ soft_q;
  wire mode_refused = mode_request && |(mode_flips & enabled_q);
  wire mode_take = mode_request && !mode_refused;
  wire bad_value = exec && acc_write_q && dec_strb_ok_q && !dec_value_ok_q &&
      ((dec_group_q == GROUP_STREAM) || (dec_group_q == GROUP_GLOBAL));

  // write permission per register
  reg writable;
  always @(*) begin
    case (dec_group_q)
      GROUP_GLOBAL:
      writable = (dec_index_q == GLOBAL_IRQ_STATUS) || (dec_index_q == GLOBAL_IRQ_ENABLE) ||
          (dec_index_q == GLOBAL_COUNTER_CLEAR) || (dec_index_q == GLOBAL_CLASS_COMMIT) ||
          (dec_index_q == GLOBAL_INPUT_MODE);
      GROUP_STREAM: writable = (dec_index_q != SREG_STATUS);
      GROUP_TABLE: writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  wire global_mapped = (dec_index_q <= GLOBAL_INPUT_MODE);
  wire mapped = (dec_group_q != GROUP_UNMAPPED) && ((dec_group_q != GROUP_GLOBAL) || global_mapped);

  // read data
  wire [DATA_W-1:0] counter_rdata;
  reg [DATA_W-1:0] read_data;
  wire [CLS_STATUS_W-1:0] sel_status = class_status[CLS_STATUS_W*dec_index_q[1:0]+:CLS_STATUS_W];

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (dec_group_q)
      GROUP_GLOBAL: begin
        case (dec_index_q)
          GLOBAL_ID: read_data = HB_ID_VALUE;
          GLOBAL_STATUS: begin
            read_data[HB_STATUS_READY_BIT] = csr_ready_en;
            read_data[HB_STATUS_BUSY_LSB+:HB_NUM_ENGINES] = engine_busy;
          end
          GLOBAL_IRQ_STATUS: read_data[HB_IRQ_W-1:0] = irq_status_q;
          GLOBAL_IRQ_ENABLE: read_data[HB_IRQ_W-1:0] = irq_enable_q;
          GLOBAL_ERRLOG: begin
            if (log_valid) begin
              read_data[HB_ERRLOG_VALID_BIT] = 1'b1;
              read_data[HB_ERRLOG_CODE_LSB+:HB_ERR_CODE_W] =
                  log_entry[HB_STREAM_W+HB_ERR_DETAIL_W+:HB_ERR_CODE_W];
              read_data[HB_ERRLOG_STREAM_LSB+:HB_STREAM_W] = log_entry[HB_ERR_DETAIL_W+:HB_STREAM_W];
              read_data[HB_ERRLOG_DETAIL_LSB+:HB_ERR_DETAIL_W] = log_entry[HB_ERR_DETAIL_W-1:0];
            end
          end
          GLOBAL_ERRLOG_LEVEL: begin
            read_data[LOG_LEVEL_W-1:0] = log_level;
            read_data[HB_ERRLOG_OVERFLOW_BIT] = log_overflow_q;
          end
          GLOBAL_DROPPED: read_data = dropped_q;
          GLOBAL_INPUT_MODE: read_data[HB_NUM_STREAMS-1:0] = soft_q;
          default: read_data = {DATA_W{1'b0}};
        endcase
      end
      GROUP_CLASS_STATUS: begin
        read_data[HB_CLS_BUSY_BIT] = sel_status[HB_CLS_BUSY_BIT];
        read_data[HB_CLS_ACTIVE_BIT] = sel_status[HB_CLS_ACTIVE_BIT];
        read_data[CLS_VALID_BIT] = sel_status[CLS_VALID_BIT];
        read_data[HB_CLS_RESULT_LSB+:4] = sel_status[HB_CLS_RESULT_LSB+:4];
        read_data[HB_CLS_SHADOW_REF_BIT] = sel_status[CLS_SHADOW_REF_PORT_BIT];
      end
      GROUP_STREAM: begin
        case (dec_index_q)
          SREG_ENABLE: read_data[0] = sel_enabled;
          SREG_CLASS: read_data[HB_CLASS_W-1:0] = sel_class;
          SREG_WEIGHT:
          read_data[HB_WEIGHT_CFG_W-1:0] = weight_q[HB_WEIGHT_CFG_W*dec_stream_q+:HB_WEIGHT_CFG_W];
          SREG_CAP: read_data[CAP_W-1:0] = cap_q[CAP_W*dec_stream_q+:CAP_W];
          SREG_SOLUTIONS: read_data[HB_SOL_W-1:0] = solutions_q[HB_SOL_W*dec_stream_q+:HB_SOL_W];
          SREG_PERIOD: read_data[HB_PERIOD_W-1:0] = period_q[HB_PERIOD_W*dec_stream_q+:HB_PERIOD_W];
          SREG_SEED: read_data = seed_q[HB_SEED_W*dec_stream_q+:HB_SEED_W];
          default: begin
            read_data[HB_SSTAT_ENABLED_BIT] = sel_enabled;
            read_data[HB_SSTAT_HALTED_BIT] = stream_halted[dec_stream_q];
            read_data[HB_SSTAT_ACTIVE_BIT] = stream_active[dec_stream_q];
            read_data[HB_SSTAT_EPOCH_LSB+:HB_EPOCH_W] = epoch_q[HB_EPOCH_W*dec_stream_q+:HB_EPOCH_W];
          end
        endcase
      end
      GROUP_COUNTER: read_data = counter_rdata;
      default: read_data = {DATA_W{1'b0}};
    endcase
  end

  assign log_pop = exec && !acc_write_q && (dec_group_q == GROUP_GLOBAL) && (dec_index_q == GLOBAL_ERRLOG);

  // access sequencing
  always @(*) begin
    wr_done      = 1'b0;
    rd_done      = 1'b0;
    done_err     = 1'b0;
    rd_done_data = {DATA_W{1'b0}};
    case (acc_state_q)
      ACC_EXEC: begin
        if (acc_write_q) begin
          if (!dec_strb_ok_q || !mapped || !writable) begin
            wr_done  = 1'b1;
            done_err = 1'b1;
          end else if (dec_group_q != GROUP_TABLE && !hold_for_commit) begin
            wr_done = 1'b1;
            done_err = !dec_value_ok_q || enable_refused || class_refused || mode_refused ||
                (commit_request && !commit_ready);
          end
        end else if (dec_group_q != GROUP_TABLE) begin
          rd_done      = 1'b1;
          done_err     = !mapped;
          rd_done_data = read_data;
        end
      end
      ACC_TABLE_WAIT: begin
        if (host_rsp_valid) begin
          wr_done      = acc_write_q;
          rd_done      = !acc_write_q;
          done_err     = host_rsp_err;
          rd_done_data = host_rsp_rdata;
        end
      end
      default: begin
        wr_done = 1'b0;
      end
    endcase
  end

  wire table_access = exec && mapped && (dec_group_q == GROUP_TABLE) && (dec_strb_ok_q || !acc_write_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q       <= ACC_IDLE;
      acc_prefer_read_q <= 1'b0;
      acc_write_q       <= 1'b0;
      acc_addr_q        <= {ADDR_W{1'b0}};
      acc_data_q        <= {DATA_W{1'b0}};
      acc_strb_q        <= 4'd0;
      dec_group_q       <= GROUP_UNMAPPED;
      dec_index_q       <= {INDEX_W{1'b0}};
      dec_stream_q      <= {HB_STREAM_W{1'b0}};
      dec_value_ok_q    <= 1'b0;
      dec_strb_ok_q     <= 1'b0;
    end else begin
      case (acc_state_q)
        ACC_IDLE: begin
          if (take_write || take_read) begin
            acc_state_q       <= ACC_DECODE;
            acc_prefer_read_q <= take_write;
            acc_write_q       <= take_write;
            acc_addr_q        <= take_write ? wr_req_addr : rd_req_addr;
            acc_data_q        <= take_write ? wr_req_data : {DATA_W{1'b0}};
            acc_strb_q        <= take_write ? wr_req_strb : FULL_STRB;
          end
        end
        ACC_DECODE: begin
          acc_state_q    <= ACC_EXEC;
          dec_group_q    <= group;
          dec_index_q    <= index;
          dec_stream_q   <= stream_index;
          dec_value_ok_q <= value_ok;
          dec_strb_ok_q  <= (acc_strb_q == FULL_STRB);
        end
        ACC_EXEC: begin
          if (table_access) acc_state_q <= ACC_TABLE_REQ;
          else if (wr_done || rd_done) acc_state_q <= ACC_IDLE;
        end
        ACC_TABLE_REQ: begin
          if (host_req_ready) acc_state_q <= ACC_TABLE_WAIT;
        end
        ACC_TABLE_WAIT: begin
          if (host_rsp_valid) acc_state_q <= ACC_IDLE;
        end
        default: acc_state_q <= ACC_IDLE;
      endcase
    end
  end

  assign host_req_valid = (acc_state_q == ACC_TABLE_REQ);
  assign host_req_write = acc_write_q;
  assign host_req_addr  = acc_addr_q;
  assign host_req_wdata = acc_data_q;

  assign commit_valid   = commit_request && dec_value_ok_q && commit_ready;
  assign commit_class   = acc_data_q[HB_CLASS_W-1:0];

  // stream configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q       <= {HB_NUM_STREAMS{1'b0}};
      enable_pulse_q  <= {HB_NUM_STREAMS{1'b0}};
      disable_pulse_q <= {HB_NUM_STREAMS{1'b0}};
      epoch_q         <= {(HB_NUM_STREAMS * HB_EPOCH_W) {1'b0}};
      class_q         <= {(HB_NUM_STREAMS * HB_CLASS_W) {1'b0}};
      weight_q        <= {HB_NUM_STREAMS{WEIGHT_RESET}};
      cap_q           <= {HB_NUM_STREAMS{CAP_RESET}};
      solutions_q     <= {HB_NUM_STREAMS{SOLUTIONS_RESET}};
      period_q        <= {HB_NUM_STREAMS{PERIOD_RESET}};
      seed_q          <= {(HB_NUM_STREAMS * HB_SEED_W) {1'b0}};
      soft_q          <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      enable_pulse_q  <= {HB_NUM_STREAMS{1'b0}};
      disable_pulse_q <= {HB_NUM_STREAMS{1'b0}};
      if (enable_take) begin
        enabled_q[dec_stream_q] <= 1'b1;
        enable_pulse_q[dec_stream_q] <= 1'b1;
        epoch_q[HB_EPOCH_W*dec_stream_q+:HB_EPOCH_W] <=
            epoch_q[HB_EPOCH_W*dec_stream_q+:HB_EPOCH_W] + 1'b1;
      end
      if (disable_take) begin
        enabled_q[dec_stream_q]       <= 1'b0;
        disable_pulse_q[dec_stream_q] <= 1'b1;
      end
      if (class_take) class_q[HB_CLASS_W*dec_stream_q+:HB_CLASS_W] <= new_class;
      if (mode_take) soft_q <= acc_data_q[HB_NUM_STREAMS-1:0];
      if (is_stream_write) begin
        case (dec_index_q)
          SREG_WEIGHT:
          weight_q[HB_WEIGHT_CFG_W*dec_stream_q+:HB_WEIGHT_CFG_W] <= acc_data_q[HB_WEIGHT_CFG_W-1:0];
          SREG_CAP: cap_q[CAP_W*dec_stream_q+:CAP_W] <= acc_data_q[CAP_W-1:0];
          SREG_SOLUTIONS: solutions_q[HB_SOL_W*dec_stream_q+:HB_SOL_W] <= acc_data_q[HB_SOL_W-1:0];
          SREG_PERIOD:
          period_q[HB_PERIOD_W*dec_stream_q+:HB_PERIOD_W] <= acc_data_q[HB_PERIOD_W-1:0];
          SREG_SEED: seed_q[HB_SEED_W*dec_stream_q+:HB_SEED_W] <= acc_data_q;
          default: ;
        endcase
      end
    end
  end

  assign cfg_enabled       = enabled_q;
  assign cfg_enable_pulse  = enable_pulse_q;
  assign cfg_disable_pulse = disable_pulse_q;
  assign cfg_epoch         = epoch_q;
  assign cfg_class         = class_q;
  assign cfg_weight        = weight_q;
  assign cfg_cap           = cap_q;
  assign cfg_solutions     = solutions_q;
  assign cfg_period        = period_q;
  assign cfg_seed          = seed_q;
  assign cfg_soft          = soft_q;

  // errors raised here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_err_valid_q  <= 1'b0;
      local_err_code_q   <= {HB_ERR_CODE_W{1'b0}};
      local_err_stream_q <= {HB_STREAM_W{1'b0}};
      local_err_detail_q <= {HB_ERR_DETAIL_W{1'b0}};
    end else begin
      local_err_valid_q <= bad_value || enable_refused || class_refused || mode_refused;
      if (bad_value || enable_refused || class_refused || mode_refused) begin
        local_err_stream_q <= (dec_group_q == GROUP_STREAM) ? dec_stream_q : {HB_STREAM_W{1'b0}};
        local_err_detail_q <= acc_addr_q;
        if (bad_value) local_err_code_q <= HB_ERR_BAD_VALUE;
        else if (enable_refused) local_err_code_q <= HB_ERR_ENABLE_REFUSED;
        else if (mode_refused) local_err_code_q <= HB_ERR_MODE_REFUSED;
        else local_err_code_q <= HB_ERR_CLASS_REFUSED;
      end
    end
  end

  wire    [        SOURCES-1:0] src_valid = {local_err_valid_q, err_valid};
  reg     [SOURCES*ENTRY_W-1:0] src_entry;
  integer                       source;
  always @(*) begin
    for (source = 0; source < EXT_SOURCES; source = source + 1) begin
      src_entry[ENTRY_W*source+:ENTRY_W] = {
        err_code[HB_ERR_CODE_W*source+:HB_ERR_CODE_W],
        err_stream[HB_STREAM_W*source+:HB_STREAM_W],
        err_detail[HB_ERR_DETAIL_W*source+:HB_ERR_DETAIL_W]
      };
    end
    src_entry[ENTRY_W*EXT_SOURCES+:ENTRY_W] = {
      local_err_code_q, local_err_stream_q, local_err_detail_q
    };
  end

  hb_csr_errlog u_errlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .errlog_src_valid(src_valid),
      .errlog_src_entry(src_entry),
      .errlog_pop      (log_pop),
      .errlog_valid    (log_valid),
      .errlog_entry    (log_entry),
      .errlog_level    (log_level),
      .errlog_overflow (log_overflow)
  );

  hb_csr_counters u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .cnt_window_inc (cnt_window_inc),
      .cnt_iter_inc   (cnt_iter_inc),
      .cnt_preempt_inc(cnt_preempt_inc),
      .cnt_miss_inc   (cnt_miss_inc),
      .cnt_unconv_inc (cnt_unconv_inc),
      .cnt_clear      (counter_clear ? acc_data_q[HB_NUM_STREAMS-1:0] : {HB_NUM_STREAMS{1'b0}}),
      .cnt_rd_stream  (dec_stream_q),
      .cnt_rd_index   (dec_index_q[2:0]),
      .cnt_rd_data    (counter_rdata)
  );

  // interrupts, dropped packets
  reg [HB_IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set                      = {HB_IRQ_W{1'b0}};
    irq_set[HB_IRQ_ERROR]        = (|src_valid);
    irq_set[HB_IRQ_SYNC_LOST]    = ev_sync_lost;
    irq_set[HB_IRQ_DEADLINE]     = |cnt_miss_inc;
    irq_set[HB_IRQ_UNCONV]       = |cnt_unconv_inc;
    irq_set[HB_IRQ_INTEGRITY]    = ev_integrity;
    irq_set[HB_IRQ_LOG_OVERFLOW] = log_overflow;
  end

  wire [HB_IRQ_W-1:0] irq_w1c = irq_clear ? acc_data_q[HB_IRQ_W-1:0] : {HB_IRQ_W{1'b0}};

  // The overflow flag of ERRLOG_LEVEL is cleared together with its
  // interrupt cause, because the log gives no other way to acknowledge it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q   <= {HB_IRQ_W{1'b0}};
      irq_enable_q   <= {HB_IRQ_W{1'b0}};
      irq_q          <= 1'b0;
      dropped_q      <= {DATA_W{1'b0}};
      log_overflow_q <= 1'b0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_w1c) | irq_set;
      irq_q          <= |(irq_status_q & irq_enable_q);
      log_overflow_q <= (log_overflow_q && !irq_w1c[HB_IRQ_LOG_OVERFLOW]) || log_overflow;
      if (is_global_write && (dec_index_q == GLOBAL_IRQ_ENABLE))
        irq_enable_q <= acc_data_q[HB_IRQ_W-1:0];
      if (ev_drop && (dropped_q != {DATA_W{1'b1}})) dropped_q <= dropped_q + 1'b1;
    end
  end

  assign irq = irq_q;

endmodule
