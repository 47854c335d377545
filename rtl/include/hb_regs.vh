// Humpback-BP host register map, byte offsets on AXI4-Lite
// Included inside every module body, so it has no include guard.
localparam integer HB_AXIL_ADDR_W = 16;
localparam integer HB_AXIL_DATA_W = 32;
localparam [31:0] HB_ID_VALUE = 32'h4842_5031;

// global
localparam [15:0] HB_REG_ID = 16'h0000;
localparam [15:0] HB_REG_STATUS = 16'h0004;
localparam [15:0] HB_REG_IRQ_STATUS = 16'h0008;
localparam [15:0] HB_REG_IRQ_ENABLE = 16'h000C;
localparam [15:0] HB_REG_ERRLOG = 16'h0010;
localparam [15:0] HB_REG_ERRLOG_LEVEL = 16'h0014;
localparam [15:0] HB_REG_COUNTER_CLEAR = 16'h0018;
localparam [15:0] HB_REG_DROPPED = 16'h001C;
localparam [15:0] HB_REG_CLASS_COMMIT = 16'h0020;
localparam [15:0] HB_REG_INPUT_MODE = 16'h0024;
localparam [15:0] HB_REG_CLASS_STATUS = 16'h0040;
localparam [15:0] HB_REG_CLASS_STATUS_STRIDE = 16'h0004;

// STATUS fields
localparam integer HB_STATUS_READY_BIT = 0;
localparam integer HB_STATUS_BUSY_LSB = 4;

// ERRLOG fields
localparam integer HB_ERRLOG_VALID_BIT = 31;
localparam integer HB_ERRLOG_CODE_LSB = 24;
localparam integer HB_ERRLOG_STREAM_LSB = 16;
localparam integer HB_ERRLOG_DETAIL_LSB = 0;
localparam integer HB_ERRLOG_OVERFLOW_BIT = 8;

// CLASS_STATUS fields and commit results
localparam integer HB_CLS_BUSY_BIT = 0;
localparam integer HB_CLS_ACTIVE_BIT = 1;
localparam integer HB_CLS_RESULT_LSB = 4;
localparam integer HB_CLS_SHADOW_REF_BIT = 8;
localparam [3:0] HB_COMMIT_OK = 4'd0;
localparam [3:0] HB_COMMIT_BANK_CONFLICT = 4'd1;
localparam [3:0] HB_COMMIT_OUT_OF_RANGE = 4'd2;
localparam [3:0] HB_COMMIT_COVERAGE = 4'd3;
localparam [3:0] HB_COMMIT_GRAPH_IN_USE = 4'd4;
localparam [3:0] HB_COMMIT_BAD_SIZE = 4'd5;
localparam [3:0] HB_COMMIT_NONE = 4'd15;

// per-stream configuration, block per stream
localparam [15:0] HB_REG_STREAM_BASE = 16'h0100;
localparam [15:0] HB_REG_STREAM_STRIDE = 16'h0020;
localparam [15:0] HB_SREG_ENABLE = 16'h0000;
localparam [15:0] HB_SREG_CLASS = 16'h0004;
localparam [15:0] HB_SREG_WEIGHT = 16'h0008;
localparam [15:0] HB_SREG_CAP = 16'h000C;
localparam [15:0] HB_SREG_SOLUTIONS = 16'h0010;
localparam [15:0] HB_SREG_PERIOD = 16'h0014;
localparam [15:0] HB_SREG_SEED = 16'h0018;
localparam [15:0] HB_SREG_STATUS = 16'h001C;
localparam integer HB_SSTAT_ENABLED_BIT = 0;
localparam integer HB_SSTAT_HALTED_BIT = 1;
localparam integer HB_SSTAT_ACTIVE_BIT = 2;
localparam integer HB_SSTAT_EPOCH_LSB = 8;

// per-stream counters, block per stream
localparam [15:0] HB_REG_COUNT_BASE = 16'h0400;
localparam [15:0] HB_REG_COUNT_STRIDE = 16'h0020;
localparam [15:0] HB_CREG_WINDOWS = 16'h0000;
localparam [15:0] HB_CREG_ITERATIONS = 16'h0004;
localparam [15:0] HB_CREG_PREEMPTIONS = 16'h0008;
localparam [15:0] HB_CREG_MISSES = 16'h000C;
localparam [15:0] HB_CREG_UNCONVERGED = 16'h0010;

// per-class shadow-copy parameters, block per class
localparam [15:0] HB_REG_CLASS_BASE = 16'h0800;
localparam [15:0] HB_REG_CLASS_STRIDE = 16'h0040;
localparam [15:0] HB_KREG_SIZE = 16'h0000;
localparam [15:0] HB_KREG_OFFSET = 16'h0004;
localparam [15:0] HB_KREG_GAMMA0 = 16'h0008;
localparam [15:0] HB_KREG_LEGLEN = 16'h000C;
localparam [15:0] HB_KREG_PRIOR = 16'h0010;
localparam [15:0] HB_KREG_GAMMA_TABLE = 16'h0020;
localparam integer HB_SIZE_M_LSB = 0;
localparam integer HB_SIZE_N_LSB = 16;

// per-class shadow-copy soft prior table: class c, entry k
localparam [15:0] HB_REG_SOFT_PRIOR = 16'h0A00;
localparam [15:0] HB_REG_SOFT_PRIOR_STRIDE = 16'h0040;

// per-class shadow-copy schedule window: row b, 32-bit word j
localparam [15:0] HB_REG_SCHED_BASE = 16'h4000;
localparam [15:0] HB_REG_SCHED_CLASS_STRIDE = 16'h1000;
localparam [15:0] HB_REG_SCHED_ROW_STRIDE = 16'h0020;

