// Context manager. A dispatched window is loaded into its engine through the
// access port: the class words and, unless the engine already holds the copy,
// the schedule are streamed from the code tables while the 24 event words are
// read from the ring and transposed from rounds to checks with the carry in
// round 0. The engine is started once every word is written. A tag error on
// either read port aborts the load and halts the stream.
module hb_ctx (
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
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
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

    // syndrome ring
    output wire        syn_rd_valid,
    input  wire        syn_rd_ready,
    output wire [ 3:0] syn_rd_stream,
    output wire [ 7:0] syn_rd_epoch,
    output wire [ 3:0] syn_rd_slot,
    output wire [ 1:0] syn_rd_word,
    input  wire        syn_rsp_valid,
    input  wire [63:0] syn_rsp_data,
    input  wire        syn_rsp_tag_err,

    // carry from the commit unit
    input wire         carry_wr_valid,
    input wire [  3:0] carry_wr_stream,
    input wire [  7:0] carry_wr_epoch,
    input wire [143:0] carry_wr_data,

    // engine loads and restores
    output wire [ 3:0] eng_wr_valid,
    output wire [10:0] eng_wr_addr,
    output wire [63:0] eng_wr_data,
    output wire [ 3:0] eng_start,
    output wire [ 3:0] eng_resume,
    output wire [27:0] ctx_eng_leglen,

    // engine saves
    input  wire [  7:0] eng_state,
    output wire [  3:0] ctx_rd_valid,
    output wire [ 10:0] ctx_rd_addr,
    input  wire [  3:0] eng_rd_data_valid,
    input  wire [255:0] eng_rd_data,
    input  wire [ 95:0] eng_result,
    output wire [  3:0] ctx_eng_release,
    output wire         save_done_valid,
    output wire [  3:0] save_done_stream,
    output wire         ctx_drop_valid,
    output wire [  3:0] ctx_drop_stream,

    // commits from a context or without an engine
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

    // a load aborted by a tag mismatch
    output wire [15:0] ctx_halt_set,
    output wire [ 3:0] ctx_load_abort,

    output wire        ctx_err_valid,
    output wire [ 4:0] ctx_err_code,
    output wire [ 3:0] ctx_err_stream,
    output wire [15:0] ctx_err_detail
);
  `include "hb_defs.vh"

  localparam integer TabWordW = 8;
  localparam integer TabCountW = 8;
  localparam [TabCountW-1:0] TabTotalShort = 8'd3;
  localparam [TabCountW-1:0] TabTotalFull = 8'd147;
  localparam [TabWordW-1:0] ClassWordFirst = 8'd144;
  localparam [TabWordW-1:0] ClassWordLast = 8'd146;
  localparam [HB_EACC_ADDR_W-1:0] ClassWordsAddr = 11'd3;
  localparam integer SynCountW = 5;
  localparam [SynCountW-1:0] SynTotal = 5'd24;
  localparam integer RoundW = 3;
  localparam [1:0] LastSynWord = 2'd2;
  localparam integer LastWordBits = HB_MAX_CHECKS - 2 * HB_WORD_W;
  localparam integer LocalCountW = 5;
  localparam [LocalCountW-1:0] LocalWin0 = 0;
  localparam [LocalCountW-1:0] LocalWin1 = 1;
  localparam [LocalCountW-1:0] LocalSynFirst = 2;
  localparam [LocalCountW-1:0] LocalTotal = 5'd26;
  localparam integer WinPadCopy = HB_WIN0_ERASE_LSB - HB_WIN0_COPY_LSB - HB_COPY_W;
  localparam integer WinPadSol = HB_WIN0_COPY_LSB - HB_WIN0_SOL_LSB - HB_SOL_W;
  localparam integer WinPadStream = HB_WIN0_EPOCH_LSB - HB_WIN0_STREAM_LSB - HB_STREAM_W;

  // load state
  localparam integer StateW = 2;
  localparam [StateW-1:0] CtxIdle = 2'd0;
  localparam [StateW-1:0] CtxLoad = 2'd1;
  localparam [StateW-1:0] CtxDrain = 2'd2;

  // Resume is not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                       ctx_unused_resume = disp_resume;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [                      StateW-1:0] ctx_state;
  wire                                       ctx_accept;

  // window latched at dispatch
  reg     [                 HB_STREAM_W-1:0] ld_stream;
  reg     [                 HB_ENGINE_W-1:0] ld_engine;
  reg     [                   HB_WSEQ_W-1:0] ld_wseq;
  reg     [                   HB_ROUNDS-1:0] ld_erase;
  reg     [                  HB_EPOCH_W-1:0] ld_epoch;
  reg     [                   HB_COPY_W-1:0] ld_copy;
  reg     [                   HB_ITER_W-1:0] ld_cap;
  reg     [                    HB_SOL_W-1:0] ld_solutions;
  reg     [                   HB_SEED_W-1:0] ld_seed;
  reg                                        ld_sched;
  reg                                        ld_dirty;
  reg                                        ld_error;
  wire    [                  HB_CLASS_W-1:0] disp_class;
  wire    [                   HB_COPY_W-1:0] disp_copy;
  wire                                       disp_held;

  // held schedule per engine
  reg     [              HB_NUM_ENGINES-1:0] held_valid;
  reg     [    HB_NUM_ENGINES*HB_COPY_W-1:0] held_copy;

  // table reads
  reg                                        tab_valid_q;
  reg     [                   TabCountW-1:0] tab_issued;
  reg     [                   TabCountW-1:0] tab_received;
  reg     [                    TabWordW-1:0] tab_word_q;
  wire    [                   TabCountW-1:0] tab_total;
  wire                                       tab_fire;

  // syndrome reads
  reg                                        syn_valid_q;
  reg     [                   SynCountW-1:0] syn_issued;
  reg     [                      RoundW-1:0] syn_round_q;
  reg     [                             1:0] syn_word_q;
  reg     [                   SynCountW-1:0] syn_received;
  reg     [                      RoundW-1:0] rsp_round;
  reg     [                             1:0] rsp_word;
  wire                                       syn_fire;
  wire                                       syn_complete;

  // events of the window by round, and the carry of every stream
  reg     [     HB_ROUNDS*HB_MAX_CHECKS-1:0] evt_round;
  reg     [HB_NUM_STREAMS*HB_MAX_CHECKS-1:0] carry_store;
  wire    [               HB_MAX_CHECKS-1:0] ld_carry;
  wire    [               HB_SYN_BITS_W-1:0] syn_word_bits;

  // engine write port
  reg                                        tab_wr_s1;
  reg     [              HB_EACC_ADDR_W-1:0] tab_wr_addr_s1;
  reg     [                   HB_WORD_W-1:0] tab_wr_data_s1;
  reg     [                 LocalCountW-1:0] local_count;
  wire                                       local_win;
  wire                                       local_syn;
  reg     [              HB_NUM_ENGINES-1:0] wr_valid_q;
  reg     [              HB_EACC_ADDR_W-1:0] wr_addr_q;
  reg     [                   HB_WORD_W-1:0] wr_data_q;
  reg     [              HB_EACC_ADDR_W-1:0] wr_addr_next;
  reg     [                   HB_WORD_W-1:0] wr_data_next;
  wire                                       wr_local;
  wire                                       load_written;
  wire                                       reads_drained;
  wire    [              HB_NUM_ENGINES-1:0] ld_engine_hot;

  // pulses
  reg     [              HB_NUM_ENGINES-1:0] start_q;
  reg     [              HB_NUM_ENGINES-1:0] abort_q;
  reg     [              HB_NUM_STREAMS-1:0] halt_q;
  reg                                        err_q;

  reg     [              HB_NUM_ENGINES-1:0] held_dirty;

  integer                                    t;
  integer                                    k;
  integer                                    engine;

  // dispatch accept and latch
  assign ctx_accept = disp_valid && (ctx_state == CtxIdle);
  assign disp_class = cfg_class[disp_stream*HB_CLASS_W+:HB_CLASS_W];
  assign disp_copy = {disp_class, ctab_active_index[disp_class]};
  assign disp_held = held_valid[disp_engine] &&
      (held_copy[disp_engine*HB_COPY_W+:HB_COPY_W] == disp_copy) && !ctab_copy_dirty[disp_copy];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_stream    <= {HB_STREAM_W{1'b0}};
      ld_engine    <= {HB_ENGINE_W{1'b0}};
      ld_wseq      <= {HB_WSEQ_W{1'b0}};
      ld_erase     <= {HB_ROUNDS{1'b0}};
      ld_epoch     <= {HB_EPOCH_W{1'b0}};
      ld_copy      <= {HB_COPY_W{1'b0}};
      ld_cap       <= {HB_ITER_W{1'b0}};
      ld_solutions <= {HB_SOL_W{1'b0}};
      ld_seed      <= {HB_SEED_W{1'b0}};
      ld_sched     <= 1'b0;
    end else if (ctx_accept) begin
      ld_stream    <= disp_stream;
      ld_engine    <= disp_engine;
      ld_wseq      <= disp_wseq;
      ld_erase     <= disp_erase;
      ld_epoch     <= cfg_epoch[disp_stream*HB_EPOCH_W+:HB_EPOCH_W];
      ld_copy      <= disp_copy;
      ld_cap       <= cfg_cap[disp_stream*HB_ITER_W+:HB_ITER_W];
      ld_solutions <= cfg_solutions[disp_stream*HB_SOL_W+:HB_SOL_W];
      ld_seed      <= cfg_seed[disp_stream*HB_SEED_W+:HB_SEED_W];
      ld_sched     <= !disp_held;
    end
  end

  assign tab_total = ld_sched ? TabTotalFull : TabTotalShort;

  // load sequence
  assign load_written = (local_count == LocalTotal) && (tab_received == tab_total) && !tab_wr_s1;
  assign reads_drained = !tab_valid_q && !syn_valid_q && (tab_received == tab_issued) &&
      (syn_received == syn_issued);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state <= CtxIdle;
      ld_error  <= 1'b0;
      start_q   <= {HB_NUM_ENGINES{1'b0}};
      abort_q   <= {HB_NUM_ENGINES{1'b0}};
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      err_q     <= 1'b0;
    end else begin
      start_q <= {HB_NUM_ENGINES{1'b0}};
      abort_q <= {HB_NUM_ENGINES{1'b0}};
      halt_q  <= {HB_NUM_STREAMS{1'b0}};
      err_q   <= 1'b0;
      case (ctx_state)
        CtxIdle: begin
          ld_error <= 1'b0;
          if (ctx_accept) begin
            ctx_state <= CtxLoad;
          end
        end
        CtxLoad: begin
          if ((syn_rsp_valid && syn_rsp_tag_err) || (tab_rsp_valid && tab_rsp_tag_err)) begin
            ld_error  <= 1'b1;
            ctx_state <= CtxDrain;
          end else if (load_written) begin
            start_q   <= ld_engine_hot;
            ctx_state <= CtxIdle;
          end
        end
        default: begin
          if (reads_drained) begin
            abort_q           <= ld_engine_hot;
            halt_q[ld_stream] <= 1'b1;
            err_q             <= 1'b1;
            ctx_state         <= CtxIdle;
          end
        end
      endcase
    end
  end

  assign ld_engine_hot = {{(HB_NUM_ENGINES - 1) {1'b0}}, 1'b1} << ld_engine;

  // Reads stop being issued once a tag error is seen, but a request that
  // is already offered stays valid until it is taken.
  assign tab_fire = tab_valid_q && tab_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q  <= 1'b0;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= {TabWordW{1'b0}};
    end else if (ctx_accept) begin
      tab_valid_q  <= 1'b1;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= ClassWordFirst;
    end else begin
      if (tab_fire) begin
        tab_issued  <= tab_issued + 1'b1;
        tab_valid_q <= ((tab_issued + 1'b1) != tab_total) && (ctx_state == CtxLoad) && !ld_error;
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

  // syndrome reads, round by round, three words each
  assign syn_fire = syn_valid_q && syn_rd_ready;
  assign syn_complete = syn_received == SynTotal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid_q  <= 1'b0;
      syn_issued   <= {SynCountW{1'b0}};
      syn_round_q  <= {RoundW{1'b0}};
      syn_word_q   <= 2'd0;
      syn_received <= {SynCountW{1'b0}};
      rsp_round    <= {RoundW{1'b0}};
      rsp_word     <= 2'd0;
    end else if (ctx_accept) begin
      syn_valid_q  <= 1'b1;
      syn_issued   <= {SynCountW{1'b0}};
      syn_round_q  <= {RoundW{1'b0}};
      syn_word_q   <= 2'd0;
      syn_received <= {SynCountW{1'b0}};
      rsp_round    <= {RoundW{1'b0}};
      rsp_word     <= 2'd0;
    end else begin
      if (syn_fire) begin
        syn_issued  <= syn_issued + 1'b1;
        syn_valid_q <= ((syn_issued + 1'b1) != SynTotal) && (ctx_state == CtxLoad) && !ld_error;
        if (syn_word_q == LastSynWord) begin
          syn_word_q  <= 2'd0;
          syn_round_q <= syn_round_q + 1'b1;
        end else begin
          syn_word_q <= syn_word_q + 1'b1;
        end
      end
      if (syn_rsp_valid) begin
        syn_received <= syn_received + 1'b1;
        if (rsp_word == LastSynWord) begin
          rsp_word  <= 2'd0;
          rsp_round <= rsp_round + 1'b1;
        end else begin
          rsp_word <= rsp_word + 1'b1;
        end
      end
    end
  end

  // Carry store. Enable clears the carry, and a carry of an older epoch is
  // dropped. No reset is needed because every stream starts with an enable.
  always @(posedge clk) begin
    for (k = 0; k < HB_NUM_STREAMS; k = k + 1) begin
      if (cfg_enable_pulse[k]) begin
        carry_store[k*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= {HB_MAX_CHECKS{1'b0}};
      end else if (carry_wr_valid && (carry_wr_stream == k[HB_STREAM_W-1:0]) &&
                   (carry_wr_epoch == cfg_epoch[k*HB_EPOCH_W+:HB_EPOCH_W])) begin
        carry_store[k*HB_MAX_CHECKS+:HB_MAX_CHECKS] <= carry_wr_data;
      end
    end
  end

  assign ld_carry = carry_store[ld_stream*HB_MAX_CHECKS+:HB_MAX_CHECKS];

  // Each event word is written into its round, with the carry folded into
  // round 0. Once all words are in, every round shifts out six checks per
  // engine word.
  always @(posedge clk) begin
    for (t = 0; t < HB_ROUNDS; t = t + 1) begin
      if (syn_rsp_valid && (rsp_round == t[RoundW-1:0])) begin
        case (rsp_word)
          2'd0: begin
            evt_round[t*HB_MAX_CHECKS+:HB_WORD_W] <= syn_rsp_data ^
                ((t == 0) ? ld_carry[0+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          2'd1: begin
            evt_round[t*HB_MAX_CHECKS+HB_WORD_W+:HB_WORD_W] <= syn_rsp_data ^
                ((t == 0) ? ld_carry[HB_WORD_W+:HB_WORD_W] : {HB_WORD_W{1'b0}});
          end
          default: begin
            evt_round[t*HB_MAX_CHECKS+2*HB_WORD_W+:LastWordBits] <= syn_rsp_data[0+:LastWordBits] ^
                ((t == 0) ? ld_carry[2*HB_WORD_W+:LastWordBits] : {LastWordBits{1'b0}});
          end
        endcase
      end else if (wr_local && local_syn) begin
        evt_round[t*HB_MAX_CHECKS+:HB_MAX_CHECKS] <=
            evt_round[t*HB_MAX_CHECKS+:HB_MAX_CHECKS] >> HB_CHECK_LANES;
      end
    end
  end

  generate
    genvar lane;
    genvar round;
    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin : g_syn_lane
      for (round = 0; round < HB_ROUNDS; round = round + 1) begin : g_syn_round
        assign syn_word_bits[lane*HB_ROUNDS+round] = evt_round[round*HB_MAX_CHECKS+lane];
      end
    end
  endgenerate

  // Table responses are written in the cycle after they arrive and have
  // priority. WIN0, WIN1 and the event words fill the free cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_wr_s1 <= 1'b0;
    end else begin
      tab_wr_s1 <= tab_rsp_valid && (ctx_state == CtxLoad) && !tab_rsp_tag_err;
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
  assign local_syn = (local_count != LocalTotal) && !local_win && syn_complete;
  assign wr_local  = (ctx_state == CtxLoad) && !tab_wr_s1 && (local_win || local_syn);

  // engine write select
  always @(*) begin
    wr_addr_next = tab_wr_addr_s1;
    wr_data_next = tab_wr_data_s1;
    if (!tab_wr_s1) begin
      if (local_count == LocalWin0) begin
        wr_addr_next = HB_EA_WIN0;
        wr_data_next = {
          ld_erase,
          {WinPadCopy{1'b0}},
          ld_copy,
          {WinPadSol{1'b0}},
          ld_solutions,
          ld_cap,
          ld_wseq,
          ld_epoch,
          {WinPadStream{1'b0}},
          ld_stream
        };
      end else if (local_count == LocalWin1) begin
        wr_addr_next = HB_EA_WIN1;
        wr_data_next = {{(HB_WORD_W - HB_SEED_W) {1'b0}}, ld_seed};
      end else begin
        wr_addr_next = HB_EA_SYN + {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, local_count} -
            {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, LocalSynFirst};
        wr_data_next = {{(HB_WORD_W - HB_SYN_BITS_W) {1'b0}}, syn_word_bits};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_count <= {LocalCountW{1'b0}};
      wr_valid_q  <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      if (ctx_accept) begin
        local_count <= {LocalCountW{1'b0}};
      end else if (wr_local) begin
        local_count <= local_count + 1'b1;
      end
      if ((ctx_state == CtxLoad) && !ld_error && (tab_wr_s1 || wr_local)) begin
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
      if (ctx_accept) begin
        ld_dirty <= 1'b0;
        if (!disp_held) begin
          held_valid[disp_engine] <= 1'b0;
        end
      end else if ((ctx_state != CtxIdle) && ctab_copy_dirty[ld_copy]) begin
        ld_dirty <= 1'b1;
      end
      if ((ctx_state == CtxLoad) && load_written && ld_sched && !ld_dirty &&
          !ctab_copy_dirty[ld_copy] &&
          !((syn_rsp_valid && syn_rsp_tag_err) || (tab_rsp_valid && tab_rsp_tag_err))) begin
        held_valid[ld_engine] <= 1'b1;
        held_copy[ld_engine*HB_COPY_W+:HB_COPY_W] <= ld_copy;
      end
    end
  end

  // outputs
  assign disp_ready = ctx_state == CtxIdle;
  assign ref_set_valid = ctx_accept;
  assign ref_set_stream = disp_stream;
  assign ref_set_copy = disp_copy;

  assign tab_rd_valid = tab_valid_q;
  assign tab_rd_stream = ld_stream;
  assign tab_rd_copy = ld_copy;
  assign tab_rd_word = tab_word_q;

  assign syn_rd_valid = syn_valid_q;
  assign syn_rd_stream = ld_stream;
  assign syn_rd_epoch = ld_epoch;
  assign syn_rd_slot = {ld_wseq[1:0], 2'b00} + {{(HB_RING_W - RoundW) {1'b0}}, syn_round_q};
  assign syn_rd_word = syn_word_q;

  assign eng_wr_valid = wr_valid_q;
  assign eng_wr_addr = wr_addr_q;
  assign eng_wr_data = wr_data_q;
  assign eng_start = start_q;
  assign eng_resume = {HB_NUM_ENGINES{1'b0}};

  assign ctx_halt_set = halt_q;
  assign ctx_load_abort = abort_q;
  assign ctx_err_valid = err_q;
  assign ctx_err_code = HB_ERR_TAG_MISMATCH;
  assign ctx_err_stream = ld_stream;
  assign ctx_err_detail = ld_wseq;

endmodule
