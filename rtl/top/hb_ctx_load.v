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
    input  wire [3:0] ctab_active_index,
    input  wire [7:0] ctab_copy_dirty,
    output wire       ref_set_valid,
    output wire [3:0] ref_set_stream,
    output wire [2:0] ref_set_copy,

    // engine side of the load
    output wire        fill_go,
    output wire        fill_go_sched,
    output wire [ 1:0] fill_go_engine,
    output wire        fill_busy,
    output wire        fill_body,
    output wire        fill_load,
    output wire        fill_error,
    output wire        fill_error_now,
    output wire        fill_restore,
    output wire        fill_sched,
    output wire [ 1:0] fill_engine,
    output wire [ 3:0] fill_stream,
    output wire [63:0] fill_win0,
    output wire [31:0] fill_seed,
    output wire        fill_body_valid,
    output wire [10:0] fill_body_addr,
    output wire [63:0] fill_body_data,
    input  wire        fill_written,
    input  wire        fill_tab_err,
    input  wire        fill_tab_drained,
    input  wire [ 3:0] fill_held_valid,
    input  wire [11:0] fill_held_copy,

    // window events
    output wire       ev_start,
    output wire       ev_short,
    output wire       ev_issue_en,
    output wire [3:0] ev_stream,
    output wire [7:0] ev_epoch,
    output wire [1:0] ev_wseq_low,
    output wire       ev_fold,
    input  wire       ev_complete,
    input  wire       ev_drained,
    input  wire       ev_tag_err,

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
  reg ld_sched;
  reg ld_error;
  reg ld_quiet_q;
  reg ld_quiet_exit;
  wire [HB_CLASS_W-1:0] disp_class;
  wire [HB_COPY_W-1:0] disp_copy;
  wire disp_held;
  wire restore_held;
  wire [HB_COPY_W-1:0] ld_copy = ld_win0[HB_WIN0_COPY_LSB+:HB_COPY_W];
  wire [HB_NUM_ENGINES-1:0] ld_engine_hot;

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

  // load sequence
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

  // pulses
  reg [HB_NUM_ENGINES-1:0] abort_q;
  reg [HB_NUM_STREAMS-1:0] halt_q;
  reg err_q;
  reg drop_q;
  reg own_clr_q;
  wire finish;
  wire report;
  wire words_err;

  // accept, with commits first
  assign trunc_take = trunc_valid && (ld_state == LdIdle);
  assign disp_take = disp_valid && (ld_state == LdIdle) && !trunc_valid;

  assign disp_class = cfg_class[disp_stream*HB_CLASS_W+:HB_CLASS_W];
  assign disp_copy = {disp_class, ctab_active_index[disp_class]};
  assign disp_held = fill_held_valid[disp_engine] &&
      (fill_held_copy[disp_engine*HB_COPY_W+:HB_COPY_W] == disp_copy) &&
      !ctab_copy_dirty[disp_copy];
  assign restore_held = fill_held_valid[ld_engine] &&
      (fill_held_copy[ld_engine*HB_COPY_W+:HB_COPY_W] == ld_copy) && !ctab_copy_dirty[ld_copy];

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
      // so later context reads fail their check. They raise no error. A window
      // still reading its context leaves at once without a report, and one
      // past that point is retired by the scheduler or the commit unit.
      if ((ld_state != LdIdle) && cfg_disable_pulse[ld_stream]) begin
        ld_quiet_q <= 1'b1;
      end

      // context head: tag, then WIN0 and WIN1 or the result
      if ((ld_state == LdHead) && ldm_rsp_valid) begin
        if (cr_received == 10'd1) begin
          if (ld_op == OpRestore) begin
            ld_win0 <= ldm_rsp_data;
          end else begin
            ld_result <= ldm_rsp_data[HB_RESULT_W-1:0];
          end
        end
        if (cr_received == 10'd2) begin
          ld_seed <= ldm_rsp_data[HB_SEED_W-1:0];
        end
      end

      // A restore decides on the schedule as its load starts, so a copy that
      // changed during the context words is not taken as held.
      if (body_done) begin
        ld_sched <= !restore_held;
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
  assign head_done = (ld_state == LdHead) && cr_done && !ld_error && !cr_bad && !ld_quiet_q;
  assign body_done = (ld_state == LdBody) && cr_done && !ld_error && !cr_bad && !ld_quiet_q;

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
  assign load_go = (disp_take && !disp_resume) || body_done;
  assign load_sched = disp_take ? !disp_held : !restore_held;
  assign load_engine = disp_take ? disp_engine : ld_engine;
  assign load_error = ev_tag_err || fill_tab_err;
  assign load_written = fill_written;
  assign reads_drained = fill_tab_drained && ev_drained && cr_drained;
  assign ring_done = (ld_state == LdRing) && ev_complete && !ld_error && !ev_tag_err;
  assign words_done = (ld_op == OpSaved) ? (cr_done && !word_valid_q) :
      (pack_count == PackLast) && word_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state <= LdIdle;
      ld_error <= 1'b0;
      ld_quiet_exit <= 1'b0;
    end else begin
      case (ld_state)
        LdIdle: begin
          ld_error <= 1'b0;
          ld_quiet_exit <= 1'b0;
          if (trunc_take) begin
            ld_state <= trunc_saved ? LdHead : LdRing;
          end else if (disp_take) begin
            ld_state <= disp_resume ? LdHead : LdLoad;
          end
        end
        LdHead, LdBody: begin
          if (cr_bad || ld_quiet_q) begin
            ld_error <= 1'b1;
            ld_quiet_exit <= ld_quiet_q;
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
  assign report = ((ld_state == LdDrain) && reads_drained && !ld_quiet_exit) || words_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= 1'b0;
      drop_q    <= 1'b0;
      own_clr_q <= 1'b0;
    end else begin
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= report;
      drop_q    <= 1'b0;
      own_clr_q <= finish && ((ld_op == OpRestore) || (ld_op == OpSaved));
      if (report) begin
        halt_q[ld_stream] <= 1'b1;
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

  assign fill_go = load_go;
  assign fill_go_sched = load_sched;
  assign fill_go_engine = load_engine;
  assign fill_busy = ld_state != LdIdle;
  assign fill_body = ld_state == LdBody;
  assign fill_load = ld_state == LdLoad;
  assign fill_error = ld_error;
  assign fill_error_now = load_error;
  assign fill_restore = ld_op == OpRestore;
  assign fill_sched = ld_sched;
  assign fill_engine = ld_engine;
  assign fill_stream = ld_stream;
  assign fill_win0 = ld_win0;
  assign fill_seed = ld_seed;
  assign fill_body_valid = (ld_state == LdBody) && ldm_rsp_valid && !cr_bad && !ld_error;
  assign fill_body_addr = cr_eaddr;
  assign fill_body_data = ldm_rsp_data;

  assign ev_start = load_go || (trunc_take && !trunc_saved);
  assign ev_short = trunc_take;
  assign ev_issue_en = ((ld_state == LdLoad) || (ld_state == LdRing)) && !ld_error;
  assign ev_stream = ld_stream;
  assign ev_epoch = ld_epoch;
  assign ev_wseq_low = ld_wseq[1:0];
  assign ev_fold = ring_done;

  assign ldm_req_valid = cr_valid_q;
  assign ldm_req_stream = ld_stream;
  assign ldm_req_epoch = ld_epoch;
  assign ldm_req_word = cr_word_q;
  assign ld_own_clr = own_clr_q;
  assign ld_own_stream = ld_stream;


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
