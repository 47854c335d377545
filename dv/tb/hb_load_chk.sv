// Load allowance and context-path activity, bound into hb_ctx
module hb_load_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        disp_valid,
    input logic        disp_ready,
    input logic [ 3:0] disp_stream,
    input logic [ 1:0] disp_engine,
    input logic [15:0] disp_wseq,
    input logic        disp_resume,
    input logic [15:0] cfg_soft,
    input logic        trunc_valid,
    input logic        trunc_ready,
    input logic [ 3:0] trunc_stream,
    input logic        trunc_saved,
    input logic [ 3:0] eng_start,
    input logic [ 3:0] eng_resume,
    input logic [ 7:0] eng_state,
    input logic [ 3:0] eng_cx_wr_valid,
    input logic [31:0] eng_cx_wr_row,
    input logic [ 3:0] ctx_eng_release,
    input logic [ 3:0] ctx_load_abort,
    input logic        ctxc_valid,
    input logic        ctxc_ready,
    input logic [ 3:0] ctxc_stream,
    input logic        ctxc_word_valid,
    input logic        ctxc_drop,
    input logic        ctx_drop_valid,
    input logic [ 3:0] ctx_drop_stream
);
  import hb_trace_pkg::*;
  `include "hb_defs.vh"

  localparam int LoadAllowance = 200;
  localparam int CommitWords = 36;
  localparam logic [1:0] StateStopped = 2'd3;

  // A load runs from its dispatch handshake to the engine's start or resume
  // pulse, or ends without a pulse when the context manager aborts it. Every
  // load, save and commit without an engine is kept as an interval, so that
  // a test can ask for two of them to overlap.
  logic   [Engines-1:0] load_busy;
  int                   load_stream  [Engines];
  int                   load_wseq    [Engines];
  bit                   load_restore [Engines];
  bit                   load_soft    [Engines];
  longint               load_begin   [Engines];
  longint               load_count_from[Engines];
  int                   running_stream[Engines];
  longint               load_offer   [Engines];

  // the first cycle of the offer that the next handshake takes, so that a
  // dispatch held back by disp_ready shows in the printed figures
  bit                   offer_open;
  longint               offer_begin;

  // saves, from the stop to the release
  logic   [Engines-1:0] save_busy;
  longint               save_begin   [Engines];
  logic   [Engines-1:0] stopped_before;

  // a commit from a context or without an engine, from its request to its
  // last word
  bit                   commit_busy;
  bit                   commit_handed;
  int                   commit_stream;
  bit                   commit_saved;
  int                   commit_words;
  longint               commit_begin;

  wire                  dispatch = disp_valid && disp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_busy = '0;
      save_busy = '0;
      stopped_before = '0;
      commit_busy = 0;
      commit_handed = 0;
      offer_open = 0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        bit ended;
        ended = eng_start[e] || eng_resume[e];

        // a load ends with its pulse, or without one when it is aborted
        if (load_busy[e] && (ended || ctx_load_abort[e])) begin
          record_load(e, !ended);
          load_busy[e] = 1'b0;
        end
        if (ended) running_stream[e] = load_stream[e];

        if (dispatch && int'(disp_engine) == e) begin
          load_offer[e] = offer_open ? offer_begin : now();
          load_busy[e] = 1'b1;
          load_stream[e] = int'(disp_stream);
          load_wseq[e] = int'(disp_wseq);
          load_restore[e] = disp_resume;
          load_soft[e] = cfg_soft[disp_stream];
          load_begin[e] = now();
          load_count_from[e] = now();
          if (!disp_resume) dispatched[int'(disp_stream)][int'(disp_wseq)] = now();
          if (disp_resume) restore_open[disp_stream] = 1;
          else if (save_busy[e] || eng_state[2*e+:2] == StateStopped)
            beside_save_open[disp_stream] = 1;
        end

        // saves
        if (eng_state[2*e+:2] == StateStopped && !stopped_before[e]) begin
          save_busy[e] = 1'b1;
          save_begin[e] = now();
        end
        // A load dispatched to a stopped engine counts from the release.
        if (save_busy[e] && ctx_eng_release[e]) begin
          if (load_busy[e]) load_count_from[e] = now();
          if (load_busy[e] && !load_restore[e]) beside_save_open[load_stream[e]] = 0;
          record_interval(KindSave, running_stream[e], e, save_begin[e], now());
          save_cycles.push_back(now() - save_begin[e]);
          $display("%0d: save of stream %0d on engine %0d took %0d cycles from the stop to the release",
                   now(), running_stream[e], e, now() - save_begin[e]);
          save_busy[e] = 1'b0;
        end
        stopped_before[e] = eng_state[2*e+:2] == StateStopped;
      end

      if (!disp_valid || dispatch) offer_open = 0;
      else if (!offer_open) begin
        offer_open  = 1;
        offer_begin = now();
      end

      // commits without an engine
      if (commit_busy && commit_handed && ctxc_word_valid) commit_words++;
      // A commit that leaves before its hand-over ends with a drop to the
      // scheduler rather than to the commit unit.
      if (commit_busy && ((commit_handed && commit_words == CommitWords) || ctxc_drop ||
                          (ctx_drop_valid && int'(ctx_drop_stream) == commit_stream))) begin
        record_commit();
        commit_open_kind[commit_stream] = -1;
        commit_busy = 0;
      end
      if (ctxc_valid && ctxc_ready) commit_handed = 1;
      if (trunc_valid && trunc_ready) begin
        commit_busy = 1;
        commit_handed = 0;
        commit_words = 0;
        commit_stream = int'(trunc_stream);
        commit_saved = trunc_saved;
        commit_begin = now();
        commit_open_kind[commit_stream] = trunc_saved ? KindContextCommit : KindFoldCommit;
      end
    end
  end

  function automatic void record_commit();
    string what;
    string ending;
    what  = "commit of a window never dispatched";
    ending = "last word";
    if (commit_saved) what = "commit from the context";
    if (ctxc_drop) ending = "drop";
    else if (!commit_handed) ending = "drop before the hand-over";
    record_interval(commit_saved ? KindContextCommit : KindFoldCommit, commit_stream, -1,
                    commit_begin, now());
    $display("%0d: %s of stream %0d took %0d cycles from its request to its %s", now(), what,
             commit_stream, now() - commit_begin, ending);
  endfunction

  function automatic void record_load(input int engine, input bit aborted);
    int kind;
    int cycles;
    string what;
    string ending;
    string offered;
    string counted;
    kind = load_restore[engine] ? KindRestore : KindLoad;
    what = "load";
    ending = "start";
    if (load_restore[engine]) begin
      what  = "restore";
      ending = "resume";
    end
    if (load_soft[engine]) what = {"soft ", what};
    cycles = int'(now() - load_count_from[engine]);
    restore_open[load_stream[engine]] = 0;
    if (!load_restore[engine]) beside_save_open[load_stream[engine]] = 0;
    if (aborted) begin
      record_interval(kind, load_stream[engine], engine, load_begin[engine], now(), 1);
      $display("%0d: %s of stream %0d on engine %0d aborted after %0d cycles", now(), what,
               load_stream[engine], engine, cycles);
      return;
    end
    record_interval(kind, load_stream[engine], engine, load_begin[engine], now());
    load_cycles[kind].push_back(cycles);
    if (kind == KindLoad) record_start(load_stream[engine], load_wseq[engine], load_begin[engine]);
    counted = "dispatch";
    if (load_count_from[engine] > load_begin[engine])
      counted = $sformatf("the release (%0d from the dispatch)", now() - load_begin[engine]);
    offered = "";
    if (load_offer[engine] < load_begin[engine])
      offered = $sformatf(", offered %0d cycles before the handshake",
                          load_begin[engine] - load_offer[engine]);
    $display("%0d: %s of stream %0d on engine %0d took %0d cycles from %s to %s%s", now(),
             what, load_stream[engine], engine, cycles, counted, ending, offered);
  endfunction

  // The allowance on every load. The age counts the cycles since the
  // dispatch handshake, or for a dispatch to an engine that is still stopped
  // since the engine left the stopped state, because a window loaded beside
  // a save can start only after the release.
  for (genvar e = 0; e < Engines; e++) begin : g_engine
    logic       open_q;
    logic [8:0] age_q;
    logic       soft_q;
    logic       restore_q;
    logic [8:0] code_age_q;
    logic [3:0] code_rows_q;
    logic       code_row;

    // Code rows are counted from the dispatch, since they may go beside a
    // save.
    assign code_row = eng_cx_wr_valid[e] && eng_cx_wr_row[8*e+:8] >= HB_ECX_CODE &&
        eng_cx_wr_row[8*e+:8] < HB_ECX_CODE + 8'(HB_ROUNDS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        soft_q      <= 1'b0;
        restore_q   <= 1'b0;
        code_age_q  <= '0;
        code_rows_q <= '0;
      end else if (dispatch && disp_engine == 2'(e)) begin
        soft_q      <= cfg_soft[disp_stream];
        restore_q   <= disp_resume;
        code_age_q  <= 9'd1;
        code_rows_q <= '0;
      end else begin
        if (code_age_q != '1) code_age_q <= code_age_q + 9'd1;
        if (code_row) code_rows_q <= code_rows_q + 4'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        age_q  <= '0;
      end else if (dispatch && disp_engine == 2'(e)) begin
        open_q <= 1'b1;
        age_q  <= 9'd1;
      end else if (open_q && (eng_start[e] || eng_resume[e] || ctx_load_abort[e])) begin
        open_q <= 1'b0;
      end else if (open_q && eng_state[2*e+:2] == StateStopped) begin
        age_q <= 9'd1;
      end else if (open_q && age_q != '1) begin
        age_q <= age_q + 9'd1;
      end
    end

    a_load_allowance :
    assert property (@(posedge clk) disable iff (!rst_n) open_q |-> age_q <= 9'(LoadAllowance));

    // bounds of soft windows
    a_soft_load_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_q && soft_q && !restore_q |-> age_q <= 9'(HB_CTX_SOFT_LOAD_BOUND))
    else $error("%m: soft load of engine %0d past its bound of %0d cycles", e, HB_CTX_SOFT_LOAD_BOUND);

    a_soft_restore_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_q && soft_q && restore_q |-> age_q <= 9'(HB_CTX_SOFT_RESTORE_BOUND))
    else $error("%m: soft restore of engine %0d past its bound of %0d cycles", e,
                HB_CTX_SOFT_RESTORE_BOUND);

    a_soft_code_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_q && soft_q && code_rows_q != 4'(HB_ROUNDS) |->
        code_age_q <= 9'(restore_q ? HB_CTX_SOFT_RESTORE_CODE_BOUND : HB_CTX_SOFT_CODE_BOUND))
    else $error("%m: code rows of a soft window on engine %0d late", e);

    a_code_rows_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        code_row |-> open_q && soft_q && code_rows_q != 4'(HB_ROUNDS))
    else $error("%m: code row on engine %0d outside a soft load, or more than %0d", e, HB_ROUNDS);

    a_one_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_q && dispatch && disp_engine == 2'(e) |-> eng_start[e] || eng_resume[e] || ctx_load_abort[e]);
  end

endmodule

bind hb_ctx hb_load_chk u_hb_load_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .disp_valid     (disp_valid),
    .disp_ready     (disp_ready),
    .disp_stream    (disp_stream),
    .disp_engine    (disp_engine),
    .disp_wseq      (disp_wseq),
    .disp_resume    (disp_resume),
    .cfg_soft       (cfg_soft),
    .trunc_valid    (trunc_valid),
    .trunc_ready    (trunc_ready),
    .trunc_stream   (trunc_stream),
    .trunc_saved    (trunc_saved),
    .eng_start      (eng_start),
    .eng_resume     (eng_resume),
    .eng_state      (eng_state),
    .eng_cx_wr_valid(eng_cx_wr_valid),
    .eng_cx_wr_row  (eng_cx_wr_row),
    .ctx_eng_release(ctx_eng_release),
    .ctx_load_abort (ctx_load_abort),
    .ctxc_valid     (ctxc_valid),
    .ctxc_ready     (ctxc_ready),
    .ctxc_stream    (ctxc_stream),
    .ctxc_word_valid(ctxc_word_valid),
    .ctxc_drop      (ctxc_drop),
    .ctx_drop_valid (ctx_drop_valid),
    .ctx_drop_stream(ctx_drop_stream)
);
