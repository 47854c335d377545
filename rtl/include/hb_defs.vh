// Humpback-BP shared sizes, formats and encodings
// Included inside every module body, so it has no include guard.
// block sizes
localparam integer HB_NUM_STREAMS = 16;
localparam integer HB_STREAM_W = 4;
localparam integer HB_NUM_ENGINES = 4;
localparam integer HB_ENGINE_W = 2;
localparam integer HB_NUM_CLASSES = 4;
localparam integer HB_CLASS_W = 2;
localparam integer HB_NUM_COPIES = 8;
localparam integer HB_COPY_W = 3;
localparam integer HB_EPOCH_W = 8;
localparam integer HB_ROUNDS = 8;
localparam integer HB_COMMIT_ROUNDS = 4;
localparam integer HB_RING_ROUNDS = 16;
localparam integer HB_RING_W = 4;

// full-size graph
localparam integer HB_MAX_QUBITS = 288;
localparam integer HB_MAX_CHECKS = 144;
localparam integer HB_QUBIT_W = 9;
localparam integer HB_CHECK_W = 8;
localparam integer HB_CHECK_LANES = 6;
localparam integer HB_SLOTS = 8;
localparam integer HB_DATA_SLOTS = 6;
localparam integer HB_SLOT_MEAS = 6;
localparam integer HB_SLOT_MEAS_PREV = 7;
localparam integer HB_BANKS = 48;
localparam integer HB_CHECK_CYCLES = 24;
localparam integer HB_ADDR_W = 5;
localparam integer HB_DATA_LANES = 8;
localparam integer HB_MEAS_LANES = 4;
localparam integer HB_POSITIONS = 12;
localparam integer HB_PORTS = 3;
localparam integer HB_DATA_PORTS = 24;
localparam integer HB_VAR_CYCLES = 36;
localparam integer HB_VCYC_W = 6;
localparam integer HB_LANE_W = 3;
localparam integer HB_ITER_BUDGET = 72;

// edge message: exn, sign, 5-bit magnitude, LSB 1/4
localparam integer HB_MSG_W = 8;
localparam integer HB_MAG_W = 5;
localparam integer HB_MAG_MAX = 31;
localparam integer HB_EXN_W = 2;
localparam [1:0] HB_EXN_ZERO = 2'b00;
localparam [1:0] HB_EXN_NORMAL = 2'b01;
localparam [1:0] HB_EXN_INF = 2'b10;
localparam [1:0] HB_EXN_INVALID = 2'b11;
localparam integer HB_MSG_EXN_LSB = 6;
localparam integer HB_MSG_SIGN = 5;
localparam [7:0] HB_MSG_POS_INF = 8'b10_0_00000;
localparam [7:0] HB_MSG_ZERO = 8'b00_0_00000;

// one memory word holds the same edge for all 8 rounds
localparam integer HB_WORD_W = 64;

// prior: exn, sign, 6-bit magnitude, LSB 1/4
localparam integer HB_PRIOR_W = 9;
localparam integer HB_PRIOR_MAG_W = 6;
localparam integer HB_PRIOR_MAG_MAX = 63;
localparam integer HB_PRIOR_EXN_LSB = 7;
localparam integer HB_PRIOR_SIGN = 6;
localparam integer HB_PRIOR_INF_WEIGHT = 64;
localparam integer HB_NUM_TYPES = 4;
localparam integer HB_TYPE_W = 2;

// marginal, two's complement, LSB 1/4
localparam integer HB_MARG_W = 8;
localparam integer HB_MARG_MAX = 127;
localparam integer HB_MARG_MIN = -128;

// memory strength, two's complement, LSB 1/32
localparam integer HB_GAMMA_W = 6;
localparam integer HB_GAMMA_FRAC = 5;
localparam integer HB_GAMMA_ENTRIES = 16;
localparam integer HB_GAMMA_IDX_W = 4;

// check-node offset and Gaussian-log correction table
localparam integer HB_OFFSET_W = 4;
localparam integer HB_CORR_W = 2;
localparam integer HB_CORR_INDEX_W = 6;

// counters and limits
localparam integer HB_ITER_W = 8;
localparam integer HB_CAP_MAX = 200;
localparam integer HB_LEG_W = 5;
localparam integer HB_LEGLEN_W = 7;
localparam integer HB_LEGLEN_MIN = 8;
localparam integer HB_LEGLEN_MAX = 64;
localparam integer HB_SOL_W = 3;
localparam integer HB_SOL_MAX = 4;
localparam integer HB_WEIGHT_W = 18;
localparam integer HB_UNSAT_W = 11;
localparam integer HB_SEQ_W = 16;
localparam integer HB_WSEQ_W = 16;
localparam integer HB_SEED_W = 32;
localparam integer HB_PERIOD_W = 24;
localparam integer HB_TIME_W = 32;
localparam integer HB_WEIGHT_CFG_W = 4;

// scheduler
localparam integer HB_DEFICIT_W = 12;
localparam integer HB_SCHED_RANK_W = 5;
localparam integer HB_SCHED_SLACK_W = 26;
localparam integer HB_SCHED_COST_W = 15;
localparam integer HB_SCHED_QUANTUM = 2;
localparam integer HB_SCHED_LINGER = 4;
localparam integer HB_SCHED_TRUNC_LINGER = 256;
localparam integer HB_ITER_COST = 70;
localparam integer HB_LEG_COST = 43;
localparam integer HB_SCHED_FIXED_COST = 1088;
localparam integer HB_SCHED_STOP_COST = 782;
// deadline guard
localparam integer HB_SCHED_REQ_LAT = 4;
localparam integer HB_CTX_ABORT_LAT = 30;
localparam integer HB_CTX_COMMIT_BOUND = 53;
localparam integer HB_CTX_FOLD_BOUND = 59;
localparam integer HB_CTX_SAVE_BOUND = 356;
localparam integer HB_CTX_RESTORE_BOUND = 247;
localparam integer HB_CTX_LOAD_BOUND = 206;
localparam integer HB_SCHED_COMMIT_COST = 66;
localparam integer HB_SCHED_GUARD_RUN = 162;
localparam integer HB_SCHED_GUARD_EL = 136;
localparam integer HB_SCHED_GUARD_ABORT = 34;
localparam integer HB_SCHED_STOP_GUARD = 380;
localparam integer HB_SCHED_START_MARGIN = 113;
localparam integer HB_SCHED_DISPATCH_CUT = 470;
localparam integer HB_SCHED_RESUME_CUT = 360;
localparam integer HB_WIN_LAG_W = 3;

// schedule row: one per variable cycle, 24 port fields then 12 position types
localparam integer HB_SCHED_ROW_W = 256;
localparam integer HB_SCHED_WORDS = 4;
localparam integer HB_SCHED_FIELD_W = 9;
localparam integer HB_SCHED_ADDR_LSB = 0;
localparam integer HB_SCHED_LANE_LSB = 5;
localparam integer HB_SCHED_USED_BIT = 8;
localparam integer HB_SCHED_TYPE_LSB = 216;

// syndrome ring in the shared syndrome SRAM: stream, round slot, word
localparam integer HB_SYN_WORDS = 3;
localparam integer HB_SYN_ADDR_W = 10;
localparam integer HB_SYN_SLOT_WORDS = 4;

// code table SRAM: 8 copies of 256 words, schedule rows in words 0..143
localparam integer HB_CTAB_ADDR_W = 11;
localparam integer HB_CTAB_COPY_WORDS = 256;

// engine states
localparam integer HB_ESTATE_W = 2;
localparam [1:0] HB_ESTATE_IDLE = 2'd0;
localparam [1:0] HB_ESTATE_RUNNING = 2'd1;
localparam [1:0] HB_ESTATE_DONE = 2'd2;
localparam [1:0] HB_ESTATE_STOPPED = 2'd3;

// engine phases
localparam integer HB_PHASE_W = 2;
localparam [1:0] HB_PHASE_INIT = 2'd0;
localparam [1:0] HB_PHASE_CHECK = 2'd1;
localparam [1:0] HB_PHASE_VAR = 2'd2;

// variable pass mode
localparam integer HB_VMODE_W = 2;
localparam [1:0] HB_VMODE_FIRST_INIT = 2'd0;
localparam [1:0] HB_VMODE_LATER_INIT = 2'd1;
localparam [1:0] HB_VMODE_ITERATE = 2'd2;

// flattened buses inside the engine
localparam integer HB_BANK_BUS_W = 3072;
localparam integer HB_DPORT_BUS_W = 1536;
localparam integer HB_MEAS_BUS_W = 512;
localparam integer HB_PAR_ADDR_BUS_W = 240;
localparam integer HB_PAR_BITS_BUS_W = 384;
localparam integer HB_DEC_W = 96;
localparam integer HB_SYN_BITS_W = 48;
localparam integer HB_PASS_WEIGHT_W = 13;

// engine pipeline latencies
localparam integer HB_CNU_LAT = 2;
localparam integer HB_VAR_RD_LAT = 3;
localparam integer HB_VNU_LAT = 2;
localparam integer HB_EACC_RD_LAT = 3;

// engine access space, 64-bit words
localparam integer HB_EACC_ADDR_W = 11;
localparam [10:0] HB_EA_SYN = 11'h0A0;
localparam [10:0] HB_EA_WIN0 = 11'h0C0;
localparam [10:0] HB_EA_WIN1 = 11'h0C1;
localparam [10:0] HB_EA_CLS0 = 11'h0C2;
localparam [10:0] HB_EA_CLS1 = 11'h0C3;
localparam [10:0] HB_EA_CLS2 = 11'h0C4;
localparam [10:0] HB_EA_COMMIT = 11'h500;
localparam [10:0] HB_EA_STATE = 11'h580;
localparam integer HB_EA_STATE_WORDS = 4;
localparam integer HB_CTAB_CLS_WORD = 144;
localparam integer HB_CTAB_SOFT_WORD = 147;
localparam [10:0] HB_EA_PACKED = 11'h5C0;
localparam integer HB_PACKED_W = 48;

// engine wide context port
localparam integer HB_ECX_ROW_W = 8;
localparam integer HB_ECX_DATA_W = 768;
localparam integer HB_ECX_RD_LAT = 3;
localparam [7:0] HB_ECX_MARG = 8'h00;
localparam [7:0] HB_ECX_DEC_SOL = 8'h40;
localparam [7:0] HB_ECX_DEC_UNC = 8'h80;

// engine schedule cache
localparam integer HB_SC_SLOTS = HB_NUM_COPIES;
localparam integer HB_SC_WORD_W = 2;

// context memory: twelve banks interleaved by marginal lane, each stream
// owning words 64 s to 64 s + 63 of every bank
localparam integer HB_CTX_BANKS = 12;
localparam integer HB_CTX_BANK_WORDS = 1024;
localparam integer HB_CTX_ADDR_W = 10;
localparam integer HB_CTX_OFFSET_W = 6;
localparam integer HB_CTX_MARG = 0;
localparam integer HB_CTX_DEC = 36;
localparam integer HB_CTX_DEC_GROUPS = 6;
localparam integer HB_CTX_GROUP_ROWS = 6;
localparam integer HB_CTX_REC = 42;
localparam integer HB_CTX_REC_BANKS = 8;
localparam integer HB_CTX_REC_WIN0 = 4;
localparam integer HB_CTX_REC_WIN1 = 5;
localparam integer HB_CTX_REC_RESULT = 6;
localparam integer HB_CTX_REC_TAG = 7;
localparam integer HB_CTX_TAG_EPOCH_LSB = 8;

// context bank access kinds
localparam integer HB_CTX_KIND_W = 2;
localparam [1:0] HB_CTX_KIND_MARG = 2'd0;
localparam [1:0] HB_CTX_KIND_DROW = 2'd1;
localparam [1:0] HB_CTX_KIND_DGRP = 2'd2;
localparam [1:0] HB_CTX_KIND_REC = 2'd3;

// WIN0 fields
localparam integer HB_WIN0_STREAM_LSB = 0;
localparam integer HB_WIN0_EPOCH_LSB = 8;
localparam integer HB_WIN0_WSEQ_LSB = 16;
localparam integer HB_WIN0_CAP_LSB = 32;
localparam integer HB_WIN0_SOL_LSB = 40;
localparam integer HB_WIN0_COPY_LSB = 48;
localparam integer HB_WIN0_ERASE_LSB = 56;

// soft syndrome input
localparam integer HB_CODE_W = 4;
localparam integer HB_CODE_ROW_W = 576;
localparam integer HB_SOFT_ENTRIES = 16;
localparam integer HB_SOFT_WORDS = 3;
localparam integer HB_SOFT_PER_WORD = 7;
localparam integer HB_WIN0_SOFT_BIT = 52;
localparam [10:0] HB_EA_SOFT0 = 11'h0C5;
localparam [10:0] HB_EA_SOFT1 = 11'h0C6;
localparam [10:0] HB_EA_SOFT2 = 11'h0C7;
localparam [7:0] HB_ECX_CODE = 8'hC0;
localparam integer HB_ECX_ROUND_W = 3;
// code ring: one bank per confidence word, word 16 stream + slot
localparam integer HB_CODE_BANKS = 9;
localparam integer HB_CODE_BANK_WORDS = 256;
localparam integer HB_CODE_ADDR_W = 8;
localparam integer HB_CODE_RD_LAT = 3;
// soft load and restore bounds
localparam integer HB_CTX_SOFT_LOAD_BOUND = 206;
localparam integer HB_CTX_SOFT_RESTORE_BOUND = 247;
localparam integer HB_CTX_SOFT_CODE_BOUND = 51;
localparam integer HB_CTX_SOFT_RESTORE_CODE_BOUND = 114;

// CLS0 fields (CLS1 and CLS2 hold gamma entries 0 to 7 and 8 to 15 in bytes)
localparam integer HB_CLS0_PRIOR_LSB = 0;
localparam integer HB_CLS0_OFFSET_LSB = 36;
localparam integer HB_CLS0_GAMMA0_LSB = 40;
localparam integer HB_CLS0_LEGLEN_LSB = 48;

// engine result
localparam integer HB_RESULT_W = 24;
localparam integer HB_RES_ITER_LSB = 0;
localparam integer HB_RES_LEGS_LSB = 8;
localparam integer HB_RES_SOL_LSB = 13;
localparam integer HB_RES_UNCONV_BIT = 16;
localparam integer HB_RES_ZERO_BIT = 17;
localparam integer HB_RES_INTEGRITY_BIT = 18;
localparam integer HB_RES_TRUNC_BIT = 19;

// syndrome packet header beat
localparam integer HB_PKT_STREAM_LSB = 0;
localparam integer HB_PKT_SEQ_LSB = 16;

// correction frame header beat
localparam integer HB_FRM_STREAM_LSB = 0;
localparam integer HB_FRM_WSEQ_LSB = 16;
localparam integer HB_FRM_ITER_LSB = 32;
localparam integer HB_FRM_LEGS_LSB = 40;
localparam integer HB_FRM_SOL_LSB = 45;
localparam integer HB_FRM_UNCONV_BIT = 48;
localparam integer HB_FRM_ERASE_BIT = 49;
localparam integer HB_FRM_LATE_BIT = 50;
localparam integer HB_FRM_ERASE_ROUNDS_LSB = 56;
localparam integer HB_FRM_TRUNC_BIT = 51;
localparam integer HB_FRAME_MAX_BEATS = 33;

// commit lanes
localparam integer HB_CMT_LANES = 5;
localparam integer HB_CMT_LANE_W = 3;
localparam integer HB_CMT_SLOTS = 4;
localparam integer HB_HANDOVER_MAX = 64;

// error log codes
localparam integer HB_ERR_CODE_W = 5;
localparam [4:0] HB_ERR_BAD_TDEST = 5'd1;
localparam [4:0] HB_ERR_BAD_LENGTH = 5'd2;
localparam [4:0] HB_ERR_RING_FULL = 5'd3;
localparam [4:0] HB_ERR_GAP = 5'd4;
localparam [4:0] HB_ERR_SYNC_LOST = 5'd5;
localparam [4:0] HB_ERR_DISABLED = 5'd6;
localparam [4:0] HB_ERR_HALTED = 5'd7;
localparam [4:0] HB_ERR_CLASS_REFUSED = 5'd8;
localparam [4:0] HB_ERR_COPY_BUSY = 5'd9;
localparam [4:0] HB_ERR_PRIOR_INVALID = 5'd10;
localparam [4:0] HB_ERR_COMMIT_REFUSED = 5'd11;
localparam [4:0] HB_ERR_TAG_MISMATCH = 5'd12;
localparam [4:0] HB_ERR_INTEGRITY = 5'd13;
localparam [4:0] HB_ERR_ENABLE_REFUSED = 5'd14;
localparam [4:0] HB_ERR_DEADLINE = 5'd15;
localparam [4:0] HB_ERR_BAD_VALUE = 5'd16;
localparam [4:0] HB_ERR_MODE_REFUSED = 5'd17;
localparam integer HB_ERR_DETAIL_W = 16;
localparam integer HB_ERR_ENTRY_W = 32;
localparam integer HB_ERRLOG_DEPTH = 16;

// interrupt causes
localparam integer HB_IRQ_W = 6;
localparam integer HB_IRQ_ERROR = 0;
localparam integer HB_IRQ_SYNC_LOST = 1;
localparam integer HB_IRQ_DEADLINE = 2;
localparam integer HB_IRQ_UNCONV = 3;
localparam integer HB_IRQ_INTEGRITY = 4;
localparam integer HB_IRQ_LOG_OVERFLOW = 5;

