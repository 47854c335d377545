// Load channel of the context manager. It loads a new window into an engine
// from the code tables and the ring, restores a preempted window by writing
// its context back before the same load, and commits a window without an
// engine, either from its context or as a zero correction whose events are
// folded into the carry. A tag error aborts the operation without a frame.
module hb_ctx_load (
    input wire clk,
    input wire rst_n,

    // dispatch
    input  wire        disp_valid,
    output wire        disp_ready,
    input  wire [ 3:0] disp_stream,
    input  wire [ 1:0] disp_engine,
    input  wire [15:0] disp_wseq,
    input  wire [ 7:0] disp_erase,
    input  wire        disp_resume,

    // commit without an engine
    input  wire        trunc_valid,
    output wire        trunc_ready,
    input  wire [ 3:0] trunc_stream,
    input  wire [15:0] trunc_wseq,
    input  wire [ 7:0] trunc_erase,
    input  wire        trunc_saved,

    // stream configuration latched at dispatch
    input wire [ 15:0] cfg_disable_pulse,
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [127:0] cfg_cap,
    input wire [ 47:0] cfg_solutions,
    input wire [511:0] cfg_seed,

    // class copies
    input  wire [ 3:0] ctab_active_index,
    input  wire [ 7:0] ctab_copy_dirty,
    output wire        ref_set_valid,
    output wire [ 3:0] ref_set_stream,
    output wire [ 2:0] ref_set_copy,
    output wire        tab_rd_valid,
    input  wire        tab_rd_ready,
    output wire [ 3:0] tab_rd_stream,
    output wire [ 2:0] tab_rd_copy,
    output wire [ 7:0] tab_rd_word,
    input  wire        tab_rsp_valid,
    input  wire [63:0] tab_rsp_data,
    input  wire        tab_rsp_tag_err,

    // window events
    output wire        ev_start,
    output wire        ev_short,
    output wire        ev_issue_en,
    output wire [ 3:0] ev_stream,
    output wire [ 7:0] ev_epoch,
    output wire [ 1:0] ev_wseq_low,
    output wire        ev_shift,
    output wire        ev_fold,
    input  wire [47:0] ev_bits,
    input  wire        ev_complete,
    input  wire        ev_drained,
    input  wire        ev_tag_err,

    // context reads and owner record release
    output wire        ldm_req_valid,
    output wire [ 3:0] ldm_req_stream,
    output wire [ 7:0] ldm_req_epoch,
    output wire [ 9:0] ldm_req_word,
    input  wire        ldm_req_ready,
    input  wire        ldm_rsp_valid,
    input  wire [63:0] ldm_rsp_data,
    input  wire        ldm_rsp_tag_err,
    output wire        ld_own_clr,
    output wire [ 3:0] ld_own_stream,

    // engine loads and restores
    output wire [  3:0] eng_wr_valid,
    output wire [ 10:0] eng_wr_addr,
    output wire [ 63:0] eng_wr_data,
    output wire [  3:0] eng_start,
    output wire [  3:0] eng_resume,
    output wire [ 27:0] ctx_eng_leglen,
    output wire [255:0] ld_rec_win0,
    output wire [127:0] ld_rec_seed,

    // commits without an engine
    output wire        ctxc_valid,
    input  wire        ctxc_ready,
    output wire [ 3:0] ctxc_stream,
    output wire [ 7:0] ctxc_epoch,
    output wire [15:0] ctxc_wseq,
    output wire [ 7:0] ctxc_erase,
    output wire [23:0] ctxc_result,
    output wire        ctxc_carry_done,
    output wire        ctxc_word_valid,
    output wire [47:0] ctxc_word,

    // outcome
    output wire        ld_quiet,
    output wire        ld_tag_word_bad,
    output wire        ld_err_valid,
    output wire [ 3:0] ld_err_stream,
    output wire [15:0] ld_err_detail,
    output wire [15:0] ld_halt_set,
    output wire [ 3:0] ld_load_abort,
    output wire        ld_drop_valid,
    output wire [ 3:0] ld_drop_stream
);
  `include "hb_defs.vh"

  localparam integer TabWordW = 8;
  localparam integer TabCountW = 8;
  localparam [TabCountW-1:0] TabTotalShort = 8'd3;
  localparam [TabCountW-1:0] TabTotalFull = 8'd147;
  localparam [TabWordW-1:0] ClassWordFirst = 8'd144;
  localparam [TabWordW-1:0] ClassWordLast = 8'd146;
  localparam [HB_EACC_ADDR_W-1:0] ClassWordsAddr = 11'd3;
  localparam integer LocalCountW = 5;
  localparam [LocalCountW-1:0] LocalWin0 = 0;
  localparam [LocalCountW-1:0] LocalWin1 = 1;
  localparam [LocalCountW-1:0] LocalSynFirst = 2;
  localparam [LocalCountW-1:0] LocalTotal = 5'd26;
  localparam integer WinPadCopy = HB_WIN0_ERASE_LSB - HB_WIN0_COPY_LSB - HB_COPY_W;
  localparam integer WinPadSol = HB_WIN0_COPY_LSB - HB_WIN0_SOL_LSB - HB_SOL_W;
  localparam integer WinPadStream = HB_WIN0_EPOCH_LSB - HB_WIN0_STREAM_LSB - HB_STREAM_W;

  // context words
  localparam integer WordW = 10;
  localparam [WordW-1:0] WordBody = HB_CTX_ENG_WORDS[WordW-1:0];
  localparam [WordW-1:0] WordSol = HB_CTX_SOL[WordW-1:0];
  localparam [WordW-1:0] WordUnc = HB_CTX_UNC[WordW-1:0];
  localparam [WordW-1:0] WordWin0 = HB_CTX_WIN0[WordW-1:0];
  localparam [WordW-1:0] WordWin1 = HB_CTX_WIN1[WordW-1:0];
  localparam [WordW-1:0] WordResult = HB_CTX_RESULT[WordW-1:0];
  localparam [WordW-1:0] WordTag = HB_CTX_TAG[WordW-1:0];
  localparam [WordW-1:0] HeadRestore = 10'd3;
  localparam [WordW-1:0] HeadSaved = 10'd2;
  localparam integer DecisionCount = 2 * HB_VAR_CYCLES;
  localparam [WordW-1:0] DecisionWords = DecisionCount[WordW-1:0];
  localparam integer PackCountW = 6;
  localparam integer CycleLastIndex = HB_VAR_CYCLES - 1;
  localparam [PackCountW-1:0] PackLast = CycleLastIndex[PackCountW-1:0];
  localparam integer HalfBits = HB_PACKED_W / 2;
  localparam integer TagEpochLsb = 8;

  // engine addresses where the context walk jumps
  localparam integer MargLastIndex = (HB_POSITIONS - 1) * HB_EA_MARG_LANE_STRIDE + CycleLastIndex;
  localparam integer DecLastIndex = DecisionCount - 1;
  localparam [HB_EACC_ADDR_W-1:0] MargLast = HB_EA_MARG + MargLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [HB_EACC_ADDR_W-1:0] SolLast = HB_EA_DEC_SOL + DecLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [HB_EACC_ADDR_W-1:0] UncLast = HB_EA_DEC_UNC + DecLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [5:0] CycleLast = CycleLastIndex[5:0];

  // operations
  localparam integer OpW = 2;
  localparam [OpW-1:0] OpNew = 2'd0;
  localparam [OpW-1:0] OpRestore = 2'd1;
  localparam [OpW-1:0] OpSaved = 2'd2;
  localparam [OpW-1:0] OpFresh = 2'd3;

  // channel states
  localparam integer StateW = 3;
  localparam [StateW-1:0] LdIdle = 3'd0;
  localparam [StateW-1:0] LdHead = 3'd1;
  localparam [StateW-1:0] LdBody = 3'd2;
  localparam [StateW-1:0] LdLoad = 3'd3;
  localparam [StateW-1:0] LdRing = 3'd4;
  localparam [StateW-1:0] LdOffer = 3'd5;
  localparam [StateW-1:0] LdWords = 3'd6;
  localparam [StateW-1:0] LdDrain = 3'd7;

  // next engine word of the context walk
  function automatic [HB_EACC_ADDR_W-1:0] walk_next;
    input [HB_EACC_ADDR_W-1:0] addr;
    begin
      if (addr == MargLast) begin
        walk_next = HB_EA_DEC_SOL;
      end else if (addr == SolLast) begin
        walk_next = HB_EA_DEC_UNC;
      end else if (addr == UncLast) begin
        walk_next = HB_EA_STATE;
      end else if ((addr < HB_EA_DEC_SOL) && (addr[5:0] == CycleLast)) begin
        walk_next = {addr[HB_EACC_ADDR_W-1:6] + 1'b1, 6'd0};
      end else begin
        walk_next = addr + 1'b1;
      end
    end
  endfunction

  // half of a decision word to the packed commit format
  function automatic [HalfBits-1:0] pack_half;
    input [HB_WORD_W-1:0] half;
    integer j;
    integer r;
    begin
      pack_half = {HalfBits{1'b0}};
      for (j = 0; j < HB_DATA_SLOTS; j = j + 1) begin
        for (r = 0; r < HB_COMMIT_ROUNDS; r = r + 1) begin
          pack_half[HB_COMMIT_ROUNDS*j+r] = half[HB_ROUNDS*j+r];
        end
      end
    end
  endfunction

  reg [StateW-1:0] ld_state;
  reg [OpW-1:0] ld_op;
  wire trunc_take;
  wire disp_take;

  // window latched at accept
  reg [HB_STREAM_W-1:0] ld_stream;
  reg [HB_ENGINE_W-1:0] ld_engine;
  reg [HB_WSEQ_W-1:0] ld_wseq;
  reg [HB_ROUNDS-1:0] ld_erase;
  reg [HB_EPOCH_W-1:0] ld_epoch;
  reg [HB_WORD_W-1:0] ld_win0;
  reg [HB_SEED_W-1:0] ld_seed;
  reg [HB_RESULT_W-1:0] ld_result;
  reg [HB_LEGLEN_W-1:0] ld_leglen;
  reg ld_sched;
  reg ld_dirty;
  reg ld_error;
  reg ld_quiet_q;
  wire [HB_COPY_W-1:0] ld_copy = ld_win0[HB_WIN0_COPY_LSB+:HB_COPY_W];
  wire [HB_CLASS_W-1:0] disp_class;
  wire [HB_COPY_W-1:0] disp_copy;
  wire disp_held;
  wire restore_held;
  wire [HB_NUM_ENGINES-1:0] ld_engine_hot;

  // held schedule per engine
  reg [HB_NUM_ENGINES-1:0] held_valid;
  reg [HB_NUM_ENGINES*HB_COPY_W-1:0] held_copy;
  reg [HB_NUM_ENGINES-1:0] held_dirty;

  // table reads
  reg tab_valid_q;
  reg [TabCountW-1:0] tab_issued;
  reg [TabCountW-1:0] tab_received;
  reg [TabWordW-1:0] tab_word_q;
  wire [TabCountW-1:0] tab_total;
  wire tab_fire;

  // context reads
  reg cr_valid_q;
  reg [WordW-1:0] cr_word_q;
  reg [WordW-1:0] cr_issued;
  reg [WordW-1:0] cr_received;
  reg [WordW-1:0] cr_total;
  reg [HB_EACC_ADDR_W-1:0] cr_eaddr;
  reg [HalfBits-1:0] cr_half_low;
  wire cr_fire;
  wire cr_done;
  wire cr_drained;
  wire cr_bad;
  wire cr_tag_bad;
  wire head_body;
  wire head_done;
  wire body_done;

  // load sequence and engine write port
  reg tab_wr_s1;
  reg [HB_EACC_ADDR_W-1:0] tab_wr_addr_s1;
  reg [HB_WORD_W-1:0] tab_wr_data_s1;
  reg [LocalCountW-1:0] local_count;
  wire local_win;
  wire local_syn;
  wire wr_local;
  wire wr_body;
  reg [HB_NUM_ENGINES-1:0] wr_valid_q;
  reg [HB_EACC_ADDR_W-1:0] wr_addr_q;
  reg [HB_WORD_W-1:0] wr_data_q;
  reg [HB_EACC_ADDR_W-1:0] wr_addr_next;
  reg [HB_WORD_W-1:0] wr_data_next;
  wire load_go;
  wire load_sched;
  wire [HB_ENGINE_W-1:0] load_engine;
  wire load_written;
  wire load_error;
  wire reads_drained;
  wire ring_done;

  // commit words
  reg [PackCountW-1:0] pack_count;
  reg word_valid_q;
  reg [HB_PACKED_W-1:0] word_q;
  wire words_done;

  // per-engine record of the loaded window
  reg [HB_NUM_ENGINES*HB_WORD_W-1:0] rec_win0;
  reg [HB_NUM_ENGINES*HB_SEED_W-1:0] rec_seed;
  reg [HB_NUM_ENGINES*HB_LEGLEN_W-1:0] rec_leglen;

  // pulses
  reg [HB_NUM_ENGINES-1:0] start_q;
  reg [HB_NUM_ENGINES-1:0] resume_q;
  reg [HB_NUM_ENGINES-1:0] abort_q;
  reg [HB_NUM_STREAMS-1:0] halt_q;
  reg err_q;
  reg drop_q;
  reg own_clr_q;
  wire finish;
  wire report;
  wire words_err;

  integer engine;

  // accept, with commits first
  assign trunc_take = trunc_valid && (ld_state == LdIdle);
  assign disp_take = disp_valid && (ld_state == LdIdle) && !trunc_valid;

  assign disp_class = cfg_class[disp_stream*HB_CLASS_W+:HB_CLASS_W];
  assign disp_copy = {disp_class, ctab_active_index[disp_class]};
  assign disp_held = held_valid[disp_engine] &&
      (held_copy[disp_engine*HB_COPY_W+:HB_COPY_W] == disp_copy) && !ctab_copy_dirty[disp_copy];
  assign restore_held = held_valid[ld_engine] &&
      (held_copy[ld_engine*HB_COPY_W+:HB_COPY_W] == ldm_rsp_data[HB_WIN0_COPY_LSB+:HB_COPY_W]) &&
      !ctab_copy_dirty[ldm_rsp_data[HB_WIN0_COPY_LSB+:HB_COPY_W]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_op      <= OpNew;
      ld_stream  <= {HB_STREAM_W{1'b0}};
      ld_engine  <= {HB_ENGINE_W{1'b0}};
      ld_wseq    <= {HB_WSEQ_W{1'b0}};
      ld_erase   <= {HB_ROUNDS{1'b0}};
      ld_epoch   <= {HB_EPOCH_W{1'b0}};
      ld_win0    <= {HB_WORD_W{1'b0}};
      ld_seed    <= {HB_SEED_W{1'b0}};
      ld_result  <= {HB_RESULT_W{1'b0}};
      ld_sched   <= 1'b0;
      ld_quiet_q <= 1'b0;
    end else if (trunc_take) begin
      ld_op      <= trunc_saved ? OpSaved : OpFresh;
      ld_stream  <= trunc_stream;
      ld_wseq    <= trunc_wseq;
      ld_erase   <= trunc_erase;
      ld_epoch   <= cfg_epoch[trunc_stream*HB_EPOCH_W+:HB_EPOCH_W];
      ld_result  <= {HB_RESULT_W{1'b0}};
      ld_quiet_q <= cfg_disable_pulse[trunc_stream];
    end else if (disp_take) begin
      ld_op <= disp_resume ? OpRestore : OpNew;
      ld_stream <= disp_stream;
      ld_engine <= disp_engine;
      ld_wseq <= disp_wseq;
      ld_erase <= disp_erase;
      ld_epoch <= cfg_epoch[disp_stream*HB_EPOCH_W+:HB_EPOCH_W];
      ld_quiet_q <= cfg_disable_pulse[disp_stream];
      ld_sched <= !disp_held;
      ld_win0 <= {
        disp_erase,
        {WinPadCopy{1'b0}},
        disp_copy,
        {WinPadSol{1'b0}},
        cfg_solutions[disp_stream*HB_SOL_W+:HB_SOL_W],
        cfg_cap[disp_stream*HB_ITER_W+:HB_ITER_W],
        disp_wseq,
        cfg_epoch[disp_stream*HB_EPOCH_W+:HB_EPOCH_W],
        {WinPadStream{1'b0}},
        disp_stream
      };
      ld_seed <= cfg_seed[disp_stream*HB_SEED_W+:HB_SEED_W];
    end else begin
      // A disable while the window is in the channel clears its owner record,
      // so later context reads fail their check. They read zero and raise no
      // error, and the window is retired by the scheduler or the commit unit.
      if ((ld_state != LdIdle) && cfg_disable_pulse[ld_stream]) begin
        ld_quiet_q <= 1'b1;
      end

      // context head: tag, then WIN0 and WIN1 or the result
      if ((ld_state == LdHead) && ldm_rsp_valid) begin
        if (cr_received == 10'd1) begin
          if (ld_op == OpRestore) begin
            ld_win0  <= ldm_rsp_data;
            ld_sched <= !restore_held;
          end else begin
            ld_result <= ldm_rsp_data[HB_RESULT_W-1:0];
          end
        end
        if (cr_received == 10'd2) begin
          ld_seed <= ldm_rsp_data[HB_SEED_W-1:0];
        end
      end
    end
  end

  assign ld_engine_hot = {{(HB_NUM_ENGINES - 1) {1'b0}}, 1'b1} << ld_engine;

  // context reads: the head words, the 580 engine words of a restore, or the
  // 72 words of the kept decision of a commit
  assign cr_fire = cr_valid_q && ldm_req_ready;
  assign cr_done = cr_received == cr_total;
  assign cr_drained = !cr_valid_q && (cr_received == cr_issued);
  assign cr_tag_bad = (ldm_rsp_data[HB_STREAM_W-1:0] != ld_stream) ||
      (ldm_rsp_data[TagEpochLsb+:HB_EPOCH_W] != ld_epoch);
  assign cr_bad = ldm_rsp_valid && !ld_quiet_q &&
      (ldm_rsp_tag_err || ((ld_state == LdHead) && (cr_received == 10'd0) && cr_tag_bad));
  assign head_body = (ld_state == LdHead) || (ld_state == LdBody);
  assign head_done = (ld_state == LdHead) && cr_done && !ld_error && !cr_bad;
  assign body_done = (ld_state == LdBody) && cr_done && !ld_error && !cr_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_q  <= 1'b0;
      cr_word_q   <= {WordW{1'b0}};
      cr_issued   <= {WordW{1'b0}};
      cr_received <= {WordW{1'b0}};
      cr_total    <= {WordW{1'b0}};
    end else if ((trunc_take && trunc_saved) || (disp_take && disp_resume)) begin
      cr_valid_q  <= 1'b1;
      cr_word_q   <= WordTag;
      cr_issued   <= {WordW{1'b0}};
      cr_received <= {WordW{1'b0}};
      cr_total    <= trunc_take ? HeadSaved : HeadRestore;
    end else if (head_done && (ld_op == OpRestore)) begin
      cr_valid_q  <= 1'b1;
      cr_word_q   <= {WordW{1'b0}};
      cr_issued   <= {WordW{1'b0}};
      cr_received <= {WordW{1'b0}};
      cr_total    <= WordBody;
    end else if ((ld_state == LdOffer) && ctxc_ready && (ld_op == OpSaved)) begin
      cr_valid_q  <= 1'b1;
      cr_word_q   <= ld_result[HB_RES_UNCONV_BIT] ? WordUnc : WordSol;
      cr_issued   <= {WordW{1'b0}};
      cr_received <= {WordW{1'b0}};
      cr_total    <= DecisionWords;
    end else begin
      // A request already offered stays valid until it is taken.
      if (cr_fire) begin
        cr_issued <= cr_issued + 1'b1;
        cr_valid_q <= ((cr_issued + 1'b1) != cr_total) && !(head_body && (ld_error || cr_bad)) &&
            (ld_state != LdDrain);
        if (ld_state != LdHead) begin
          cr_word_q <= cr_word_q + 1'b1;
        end else if (ld_op == OpRestore) begin
          cr_word_q <= (cr_word_q == WordTag) ? WordWin0 : WordWin1;
        end else begin
          cr_word_q <= WordResult;
        end
      end
      if (ldm_rsp_valid) begin
        cr_received <= cr_received + 1'b1;
      end
    end
  end

  // engine word of each restored context word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_eaddr <= HB_EA_MARG;
    end else if (head_done) begin
      cr_eaddr <= HB_EA_MARG;
    end else if ((ld_state == LdBody) && ldm_rsp_valid) begin
      cr_eaddr <= walk_next(cr_eaddr);
    end
  end

  // channel sequence
  assign tab_total = ld_sched ? TabTotalFull : TabTotalShort;
  assign load_go = (disp_take && !disp_resume) || body_done;
  assign load_sched = disp_take ? !disp_held : ld_sched;
  assign load_engine = disp_take ? disp_engine : ld_engine;
  assign load_error = (ev_tag_err || (tab_rsp_valid && tab_rsp_tag_err));
  assign load_written = (local_count == LocalTotal) && (tab_received == tab_total) && !tab_wr_s1;
  assign reads_drained = !tab_valid_q && (tab_received == tab_issued) && ev_drained && cr_drained;
  assign ring_done = (ld_state == LdRing) && ev_complete && !ld_error && !ev_tag_err;
  assign words_done = (ld_op == OpSaved) ? (cr_done && !word_valid_q) :
      (pack_count == PackLast) && word_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state <= LdIdle;
      ld_error <= 1'b0;
    end else begin
      case (ld_state)
        LdIdle: begin
          ld_error <= 1'b0;
          if (trunc_take) begin
            ld_state <= trunc_saved ? LdHead : LdRing;
          end else if (disp_take) begin
            ld_state <= disp_resume ? LdHead : LdLoad;
          end
        end
        LdHead, LdBody: begin
          if (cr_bad) begin
            ld_error <= 1'b1;
            ld_state <= LdDrain;
          end else if (head_done) begin
            ld_state <= (ld_op == OpRestore) ? LdBody : LdOffer;
          end else if (body_done) begin
            ld_state <= LdLoad;
          end
        end
        LdLoad: begin
          if (load_error) begin
            ld_error <= 1'b1;
            ld_state <= LdDrain;
          end else if (load_written) begin
            ld_state <= LdIdle;
          end
        end
        LdRing: begin
          if (ev_tag_err) begin
            ld_error <= 1'b1;
            ld_state <= LdDrain;
          end else if (ring_done) begin
            ld_state <= LdOffer;
          end
        end
        LdOffer: begin
          if (ctxc_ready) begin
            ld_state <= LdWords;
          end
        end
        LdWords: begin
          if (cr_bad) begin
            ld_error <= 1'b1;
          end
          if (words_done) begin
            ld_state <= LdIdle;
          end
        end
        default: begin
          if (reads_drained) begin
            ld_state <= LdIdle;
          end
        end
      endcase
    end
  end

  // A context read that fails after the commit was handed over cannot stop
  // its frame any more. It still logs the error and halts the stream, and
  // the remaining words read zero.
  assign words_err = (ld_state == LdWords) && cr_bad && !ld_error;
  assign finish = ((ld_state == LdLoad) && load_written && !load_error) ||
      ((ld_state == LdWords) && words_done) || ((ld_state == LdDrain) && reads_drained);
  assign report = ((ld_state == LdDrain) && reads_drained) || words_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= {HB_NUM_ENGINES{1'b0}};
      resume_q  <= {HB_NUM_ENGINES{1'b0}};
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= 1'b0;
      drop_q    <= 1'b0;
      own_clr_q <= 1'b0;
    end else begin
      start_q   <= {HB_NUM_ENGINES{1'b0}};
      resume_q  <= {HB_NUM_ENGINES{1'b0}};
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= report;
      drop_q    <= 1'b0;
      own_clr_q <= finish && ((ld_op == OpRestore) || (ld_op == OpSaved));
      if (report) begin
        halt_q[ld_stream] <= 1'b1;
      end
      if ((ld_state == LdLoad) && load_written && !load_error) begin
        if (ld_op == OpRestore) begin
          resume_q <= ld_engine_hot;
        end else begin
          start_q <= ld_engine_hot;
        end
      end
      if ((ld_state == LdDrain) && reads_drained) begin
        if ((ld_op == OpNew) || (ld_op == OpRestore)) begin
          abort_q <= ld_engine_hot;
        end else begin
          drop_q <= 1'b1;
        end
      end
    end
  end

  // table reads, class words first
  assign tab_fire = tab_valid_q && tab_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q  <= 1'b0;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= {TabWordW{1'b0}};
    end else if (load_go) begin
      tab_valid_q  <= 1'b1;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= ClassWordFirst;
    end else begin
      if (tab_fire) begin
        tab_issued  <= tab_issued + 1'b1;
        tab_valid_q <= ((tab_issued + 1'b1) != tab_total) && (ld_state == LdLoad) && !ld_error;
        if (tab_word_q == ClassWordLast) begin
          tab_word_q <= {TabWordW{1'b0}};
        end else begin
          tab_word_q <= tab_word_q + 1'b1;
        end
      end
      if (tab_rsp_valid) begin
        tab_received <= tab_received + 1'b1;
      end
    end
  end

  // leg length from CLS0, the first table word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_leglen <= {HB_LEGLEN_W{1'b0}};
    end else if (tab_rsp_valid && (tab_received == {TabCountW{1'b0}})) begin
      ld_leglen <= tab_rsp_data[HB_CLS0_LEGLEN_LSB+:HB_LEGLEN_W];
    end
  end

  // Table responses are written in the cycle after they arrive and have
  // priority. WIN0, WIN1 and the event words fill the free cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_wr_s1 <= 1'b0;
    end else begin
      tab_wr_s1 <= tab_rsp_valid && (ld_state == LdLoad) && !tab_rsp_tag_err;
    end
  end

  always @(posedge clk) begin
    if (tab_rsp_valid) begin
      tab_wr_data_s1 <= tab_rsp_data;
      if (tab_received < TabTotalShort) begin
        tab_wr_addr_s1 <= HB_EA_CLS0 + {{(HB_EACC_ADDR_W - TabCountW) {1'b0}}, tab_received};
      end else begin
        tab_wr_addr_s1 <= HB_EA_SCHED + {{(HB_EACC_ADDR_W - TabCountW) {1'b0}}, tab_received} -
            ClassWordsAddr;
      end
    end
  end

  assign local_win = local_count < LocalSynFirst;
  assign local_syn = (local_count != LocalTotal) && !local_win && ev_complete;
  assign wr_local  = (ld_state == LdLoad) && !tab_wr_s1 && (local_win || local_syn);
  assign wr_body   = (ld_state == LdBody) && ldm_rsp_valid && !cr_bad && !ld_error;

  // engine write select
  always @(*) begin
    wr_addr_next = tab_wr_addr_s1;
    wr_data_next = tab_wr_data_s1;
    if (ld_state == LdBody) begin
      wr_addr_next = cr_eaddr;
      wr_data_next = ldm_rsp_data;
    end else if (!tab_wr_s1) begin
      if (local_count == LocalWin0) begin
        wr_addr_next = HB_EA_WIN0;
        wr_data_next = ld_win0;
      end else if (local_count == LocalWin1) begin
        wr_addr_next = HB_EA_WIN1;
        wr_data_next = {{(HB_WORD_W - HB_SEED_W) {1'b0}}, ld_seed};
      end else begin
        wr_addr_next = HB_EA_SYN + {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, local_count} -
            {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, LocalSynFirst};
        wr_data_next = {{(HB_WORD_W - HB_SYN_BITS_W) {1'b0}}, ev_bits};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_count <= {LocalCountW{1'b0}};
      wr_valid_q  <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      if (load_go) begin
        local_count <= {LocalCountW{1'b0}};
      end else if (wr_local) begin
        local_count <= local_count + 1'b1;
      end
      if (((ld_state == LdLoad) && !ld_error && (tab_wr_s1 || wr_local)) || wr_body) begin
        wr_valid_q <= ld_engine_hot;
      end else begin
        wr_valid_q <= {HB_NUM_ENGINES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    wr_addr_q <= wr_addr_next;
    wr_data_q <= wr_data_next;
  end

  // held copies hit by a host write or commit
  always @(*) begin
    for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
      held_dirty[engine] = ctab_copy_dirty[held_copy[engine*HB_COPY_W+:HB_COPY_W]];
    end
  end

  // Held copies. A load that writes the schedule clears the engine's flag
  // until it ends, and a copy written during the load is not trusted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= {HB_NUM_ENGINES{1'b0}};
      held_copy  <= {(HB_NUM_ENGINES * HB_COPY_W) {1'b0}};
      ld_dirty   <= 1'b0;
    end else begin
      held_valid <= held_valid & ~held_dirty;
      if (load_go) begin
        ld_dirty <= 1'b0;
      end else if ((ld_state != LdIdle) && ctab_copy_dirty[ld_copy]) begin
        ld_dirty <= 1'b1;
      end
      if (load_go && load_sched) begin
        held_valid[load_engine] <= 1'b0;
      end
      if ((ld_state == LdLoad) && load_written && ld_sched && !ld_dirty &&
          !ctab_copy_dirty[ld_copy] && !load_error) begin
        held_valid[ld_engine] <= 1'b1;
        held_copy[ld_engine*HB_COPY_W+:HB_COPY_W] <= ld_copy;
      end
    end
  end

  // record of the window in each engine, taken at start or resume
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_win0   <= {(HB_NUM_ENGINES * HB_WORD_W) {1'b0}};
      rec_seed   <= {(HB_NUM_ENGINES * HB_SEED_W) {1'b0}};
      rec_leglen <= {(HB_NUM_ENGINES * HB_LEGLEN_W) {1'b0}};
    end else if ((ld_state == LdLoad) && load_written && !load_error) begin
      rec_win0[ld_engine*HB_WORD_W+:HB_WORD_W] <= ld_win0;
      rec_seed[ld_engine*HB_SEED_W+:HB_SEED_W] <= ld_seed;
      rec_leglen[ld_engine*HB_LEGLEN_W+:HB_LEGLEN_W] <= ld_leglen;
    end
  end

  // commit words: the kept decision packed two halves at a time, or zeros
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count   <= {PackCountW{1'b0}};
      word_valid_q <= 1'b0;
      word_q       <= {HB_PACKED_W{1'b0}};
      cr_half_low  <= {HalfBits{1'b0}};
    end else if (ld_state == LdOffer) begin
      pack_count   <= {PackCountW{1'b0}};
      word_valid_q <= ctxc_ready && (ld_op == OpFresh);
      word_q       <= {HB_PACKED_W{1'b0}};
    end else if (ld_state == LdWords) begin
      if (word_valid_q) begin
        pack_count <= pack_count + 1'b1;
      end
      if (ld_op == OpFresh) begin
        word_valid_q <= !words_done;
        word_q       <= {HB_PACKED_W{1'b0}};
      end else begin
        word_valid_q <= ldm_rsp_valid && cr_received[0];
        if (ldm_rsp_valid && !cr_received[0]) begin
          cr_half_low <= pack_half(ldm_rsp_data);
        end
        if (ldm_rsp_valid && cr_received[0]) begin
          word_q <= {pack_half(ldm_rsp_data), cr_half_low};
        end
      end
    end else begin
      word_valid_q <= 1'b0;
    end
  end

  // outputs
  assign disp_ready = (ld_state == LdIdle) && !trunc_valid;
  assign trunc_ready = ld_state == LdIdle;
  assign ref_set_valid = disp_take && !disp_resume;
  assign ref_set_stream = disp_stream;
  assign ref_set_copy = disp_copy;

  assign tab_rd_valid = tab_valid_q;
  assign tab_rd_stream = ld_stream;
  assign tab_rd_copy = ld_copy;
  assign tab_rd_word = tab_word_q;

  assign ev_start = load_go || (trunc_take && !trunc_saved);
  assign ev_short = trunc_take;
  assign ev_issue_en = ((ld_state == LdLoad) || (ld_state == LdRing)) && !ld_error;
  assign ev_stream = ld_stream;
  assign ev_epoch = ld_epoch;
  assign ev_wseq_low = ld_wseq[1:0];
  assign ev_shift = wr_local && local_syn;
  assign ev_fold = ring_done;

  assign ldm_req_valid = cr_valid_q;
  assign ldm_req_stream = ld_stream;
  assign ldm_req_epoch = ld_epoch;
  assign ldm_req_word = cr_word_q;
  assign ld_own_clr = own_clr_q;
  assign ld_own_stream = ld_stream;

  assign eng_wr_valid = wr_valid_q;
  assign eng_wr_addr = wr_addr_q;
  assign eng_wr_data = wr_data_q;
  assign eng_start = start_q;
  assign eng_resume = resume_q;
  assign ctx_eng_leglen = rec_leglen;
  assign ld_rec_win0 = rec_win0;
  assign ld_rec_seed = rec_seed;

  assign ctxc_valid = ld_state == LdOffer;
  assign ctxc_stream = ld_stream;
  assign ctxc_epoch = ld_epoch;
  assign ctxc_wseq = ld_wseq;
  assign ctxc_erase = ld_erase;
  assign ctxc_result = ((ld_op == OpSaved) ? ld_result : {HB_RESULT_W{1'b0}}) |
      ({{(HB_RESULT_W - 1) {1'b0}}, 1'b1} << HB_RES_TRUNC_BIT) |
      ({{(HB_RESULT_W - 1) {1'b0}}, (ld_op == OpFresh)} << HB_RES_UNCONV_BIT);
  assign ctxc_carry_done = ld_op == OpFresh;
  assign ctxc_word_valid = word_valid_q;
  assign ctxc_word = word_q;

  assign ld_quiet = ld_quiet_q;
  assign ld_tag_word_bad = ldm_rsp_valid && !ld_quiet_q && (ld_state == LdHead) &&
      (cr_received == 10'd0) && cr_tag_bad;
  assign ld_err_valid = err_q;
  assign ld_err_stream = ld_stream;
  assign ld_err_detail = ld_wseq;
  assign ld_halt_set = halt_q;
  assign ld_load_abort = abort_q;
  assign ld_drop_valid = drop_q;
  assign ld_drop_stream = ld_stream;

endmodule
