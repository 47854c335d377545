// Bound checker of hb_ctx, which also logs the context-path cycle counts
module hb_ctx_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  3:0] disp_stream,
    input logic [  1:0] disp_engine,
    input logic         disp_resume,
    input logic         trunc_valid,
    input logic         trunc_ready,
    input logic [  3:0] trunc_stream,
    input logic         trunc_saved,
    input logic [ 15:0] cfg_enabled,
    input logic [ 15:0] cfg_enable_pulse,
    input logic [ 15:0] cfg_disable_pulse,
    input logic [127:0] cfg_epoch,
    input logic [ 15:0] cfg_soft,
    input logic         ref_set_valid,
    input logic         tab_rd_valid,
    input logic         tab_rd_ready,
    input logic [  3:0] tab_rd_stream,
    input logic [  2:0] tab_rd_copy,
    input logic [  7:0] tab_rd_word,
    input logic         syn_rd_valid,
    input logic [  3:0] syn_rd_stream,
    input logic [  7:0] syn_rd_epoch,
    input logic         code_rd_valid,
    input logic         code_rd_ready,
    input logic [  3:0] code_rd_stream,
    input logic [  7:0] code_rd_epoch,
    input logic [  3:0] code_rd_slot,
    input logic [  3:0] eng_wr_valid,
    input logic [ 43:0] eng_wr_addr,
    input logic [  3:0] eng_cx_wr_valid,
    input logic [ 31:0] eng_cx_wr_row,
    input logic [  3:0] eng_start,
    input logic [  3:0] eng_resume,
    input logic [  7:0] eng_state,
    input logic [  3:0] ctx_rd_valid,
    input logic [  3:0] eng_cx_rd_valid,
    input logic [  3:0] eng_cx_rd_data_valid,
    input logic [  3:0] ctx_eng_release,
    input logic         save_done_valid,
    input logic [  3:0] save_done_stream,
    input logic         ctx_drop_valid,
    input logic         ctxc_valid,
    input logic         ctxc_ready,
    input logic [  3:0] ctxc_stream,
    input logic [  7:0] ctxc_epoch,
    input logic [ 15:0] ctxc_wseq,
    input logic [  7:0] ctxc_erase,
    input logic [ 23:0] ctxc_result,
    input logic         ctxc_carry_done,
    input logic         ctxc_word_valid,
    input logic         ctxc_drop,
    input logic [ 15:0] ctx_halt_set,
    input logic [  3:0] load_abort_req,
    input logic [  3:0] ctx_load_abort,
    input logic         ctx_err_valid,
    input logic [  3:0] ctx_err_stream,

    // internal signals
    input logic [ 15:0] ctx_owner_valid_q,
    input logic [  7:0] ctx_owner_epoch_q[16],
    input logic [ 15:0] own_clr,
    input logic [  8:0] bank_bid_valid,
    input logic [107:0] bank_bid_mask,
    input logic [  8:0] bank_bid_write,
    input logic [ 35:0] bank_bid_stream,
    input logic [ 71:0] bank_bid_epoch,
    input logic [  8:0] bank_bid_ok,
    input logic [  8:0] bank_grant,
    input logic [  8:0] mem_exe_valid,
    input logic [107:0] mem_exe_mask,
    input logic [ 11:0] mem_bank_en,
    input logic         syn_overrun,
    input logic         tab_overrun,
    input logic         code_overrun,
    input logic [  3:0] seq_busy,
    input logic [  3:0] seq_restore,
    input logic [  3:0] seq_error,
    input logic [  3:0] seq_quiet,
    input logic [ 15:0] seq_stream,
    input logic [ 11:0] seq_dec_count,
    input logic [  3:0] seq_dec_arrive,
    input logic [255:0] seq_rec_win0,
    input logic [  3:0] sv_busy,
    input logic         tr_busy,
    input logic         tr_quiet,
    input logic [  8:0] rep_valid,
    input logic [  8:0] rep_ack
);
  `include "hb_defs.vh"

  localparam int Engines = 4;
  localparam int Streams = 16;
  localparam int Banks = 12;
  localparam int Clients = 9;
  localparam int PackedWords = 36;
  localparam int NewWrites = 29;
  localparam int RestoreWrites = 33;
  localparam int RestoreRows = 72;
  localparam int SoftWrites = 3;
  localparam int CodeRows = 8;
  localparam int RdLatency = 3;
  localparam int TruncBit = 19;
  localparam int UnconvBit = 16;
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRunning = 2'd1;
  localparam logic [1:0] StateStopped = 2'd3;
  localparam logic [10:0] AddrSynFirst = 11'h0A0;
  localparam logic [10:0] AddrClsLast = 11'h0C4;
  localparam logic [10:0] AddrSoftLast = 11'h0C7;
  localparam logic [7:0] RowCodeFirst = 8'hC0;
  localparam logic [7:0] RowCodeLast = 8'hC7;
  localparam logic [7:0] RowDecFirst = 8'h40;
  localparam logic [10:0] AddrWin0 = 11'h0C0;

  // The engine prefetches the schedule rows of WIN0's copy, which is ready
  // for a start or resume pulsed this many cycles after the WIN0 write.
  localparam int PrefetchCycles = 5;

  // The load allowance of the window budget: from the dispatch, or from the
  // release of the engine when it was dispatched while stopped, to the start
  // or resume.
  localparam int LoadAllowance = 200;


  logic disp_take;
  logic trunc_take;
  assign disp_take  = disp_valid && disp_ready;
  assign trunc_take = trunc_valid && trunc_ready;

  function automatic longint now();
    return longint'($floor($realtime / 12.5));
  endfunction

  // held requests
  // verilog_format: off
  a_disp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=> disp_valid && $stable({disp_stream, disp_engine, disp_resume}))
  else $error("%m: dispatch withdrawn or changed while waiting");

  a_trunc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_valid && !trunc_ready |=> trunc_valid && $stable({trunc_stream, trunc_saved}))
  else $error("%m: commit request withdrawn or changed while waiting");

  a_tab_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid && !tab_rd_ready |=> tab_rd_valid &&
      $stable({tab_rd_stream, tab_rd_copy, tab_rd_word}))
  else $error("%m: table read withdrawn or changed while waiting");

  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_valid && !code_rd_ready |=> code_rd_valid &&
      $stable({code_rd_stream, code_rd_epoch, code_rd_slot}))
  else $error("%m: code ring read withdrawn or changed while waiting");

  a_ctxc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid && !ctxc_ready |=> ctxc_valid &&
      $stable({ctxc_stream, ctxc_epoch, ctxc_wseq, ctxc_erase, ctxc_result, ctxc_carry_done}))
  else $error("%m: commit hand-over withdrawn or changed while waiting");
  // verilog_format: on

  a_ref_set :
  assert property (@(posedge clk) disable iff (!rst_n) ref_set_valid == (disp_take && !disp_resume))
  else $error("%m: reference set without a new dispatch");

  a_ring_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid |-> syn_rd_epoch == cfg_epoch[syn_rd_stream*8+:8])
  else $error("%m: ring read with a stale epoch");

  // Only soft streams read the code ring. The mode cannot change while the
  // stream is enabled, and a read of a disabled stream fails its tag check.
  a_code_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_valid && cfg_enabled[code_rd_stream] |-> cfg_soft[code_rd_stream])
  else $error("%m: code ring read for a hard stream");

  // response routing FIFOs
  a_port_fifos :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_overrun && !tab_overrun && !code_overrun)
  else $error("%m: port response without a request, or request into a full owner FIFO");

  // Bank arbitration: grants go to bidders, granted accesses never share a
  // bank, a bid that fails its owner check takes no bank, and every check is
  // the record of the bid's stream.
  logic [  Banks-1:0] granted_banks;
  logic               grant_overlap;
  logic [  Banks-1:0] exe_banks;
  logic               exe_overlap;
  logic [Clients-1:0] check_expected;

  always_comb begin
    granted_banks = '0;
    grant_overlap = 1'b0;
    exe_banks = '0;
    exe_overlap = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      logic [3:0] s;
      s = bank_bid_stream[4*c+:4];
      check_expected[c] = bank_bid_write[c] ? !ctx_owner_valid_q[s] :
          (ctx_owner_valid_q[s] && ctx_owner_epoch_q[s] == bank_bid_epoch[8*c+:8]);
      if (bank_grant[c] && bank_bid_ok[c]) begin
        if ((granted_banks & bank_bid_mask[Banks*c+:Banks]) != '0) grant_overlap = 1'b1;
        granted_banks |= bank_bid_mask[Banks*c+:Banks];
      end
      if (mem_exe_valid[c]) begin
        if ((exe_banks & mem_exe_mask[Banks*c+:Banks]) != '0) exe_overlap = 1'b1;
        exe_banks |= mem_exe_mask[Banks*c+:Banks];
      end
    end
  end

  a_grant_bidder :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_grant & ~bank_bid_valid) == '0)
  else $error("%m: bank grant without a bid");

  a_grant_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_overlap && !exe_overlap)
  else $error("%m: two granted context accesses on one bank");

  a_owner_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_bid_ok ^ check_expected) & bank_bid_valid) == '0)
  else $error("%m: context access checked against the wrong owner record");

  // One round robin serves the engines, each with its save or its restore,
  // which relies on an engine never bidding with both.
  a_one_client_per_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_bid_valid[Engines-1:0] & bank_bid_valid[2*Engines-1:Engines]) == '0)
  else $error("%m: an engine bids for the banks with its save and its restore at once");

  a_bank_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n) mem_bank_en == $past(exe_banks))
  else $error("%m: bank enabled without a granted access");

  // engine port use by state
  generate
    for (genvar e = 0; e < Engines; e++) begin : g_engine
      logic [ 1:0] estate;
      logic [10:0] waddr;
      logic [ 7:0] wrow;
      logic        code_row;
      bit          load_soft;
      assign estate   = eng_state[2*e+:2];
      assign waddr    = eng_wr_addr[11*e+:11];
      assign wrow     = eng_cx_wr_row[8*e+:8];
      assign code_row = wrow >= RowCodeFirst && wrow <= RowCodeLast;

      a_write_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_wr_valid[e] |-> estate == StateIdle ||
          (estate == StateStopped && waddr >= AddrSynFirst &&
           (waddr <= AddrClsLast || (load_soft && waddr <= AddrSoftLast))))
      else $error("%m: engine write to an engine that does not take it");

      // code rows also go beside a save, the context rows only to an idle engine
      a_wide_write_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_cx_wr_valid[e] |-> estate == StateIdle || (estate == StateStopped && code_row))
      else $error("%m: wide context write to an engine that is not idle");

      a_start_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          (eng_start[e] || eng_resume[e]) |-> estate == StateIdle)
      else $error("%m: start or resume of an engine that is not idle");

      a_read_stopped :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ctx_rd_valid[e] || eng_cx_rd_valid[e] || ctx_eng_release[e]) |-> estate == StateStopped)
      else $error("%m: save read or release of an engine that is not stopped");

      a_wide_read_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_cx_rd_valid[e] |-> ##RdLatency eng_cx_rd_data_valid[e])
      else $error("%m: wide read data not back after the read latency");

      // A decision group lands in the restore's row buffer only when the
      // buffer is empty or writes its last row in that cycle.
      a_row_buffer :
      assert property (@(posedge clk) disable iff (!rst_n)
          seq_dec_arrive[e] |-> seq_dec_count[3*e+:3] == 3'd0 ||
          (seq_dec_count[3*e+:3] == 3'd1 && eng_cx_wr_valid[e] &&
           eng_cx_wr_row[8*e+:8] >= RowDecFirst))
      else $error("%m: decision group overruns the restore's row buffer");

      // WIN0 is written early enough for the schedule prefetch
      logic [PrefetchCycles-2:0] win0_recent;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) win0_recent <= '0;
        else win0_recent <= {win0_recent[PrefetchCycles-3:0], eng_wr_valid[e] && waddr == AddrWin0};
      end

      a_win0_early :
      assert property (@(posedge clk) disable iff (!rst_n)
          (eng_start[e] || eng_resume[e]) |-> win0_recent == '0)
      else $error("%m: start or resume less than %0d cycles after the WIN0 write", PrefetchCycles);

      // writes of one load
      int           writes;
      int           rows;
      longint       load_from;
      longint       take_cycle;
      bit           load_open;
      bit           load_restore;
      bit           load_stopped;
      int           load_stream;
      logic   [7:0] load_epoch;
      longint       stop_cycle;
      logic   [1:0] estate_before;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          writes        <= 0;
          rows          <= 0;
          load_open     <= 1'b0;
          load_from     <= 0;
          estate_before <= StateIdle;
        end else begin
          estate_before <= estate;
          if (disp_take && disp_engine == e) begin
            writes       <= 0;
            rows         <= 0;
            load_open    <= 1'b1;
            load_restore <= disp_resume;
            load_soft    <= cfg_soft[disp_stream];
            load_stream  <= int'(disp_stream);
            load_epoch   <= cfg_epoch[8*disp_stream+:8];
            load_stopped <= estate != StateIdle;
            take_cycle   <= now();
            load_from    <= now();
          end else begin
            if (eng_wr_valid[e]) writes <= writes + 1;
            if (eng_cx_wr_valid[e]) rows <= rows + 1;
            if (load_stopped && estate == StateIdle && estate_before != StateIdle)
              load_from <= now();
            if (eng_start[e] || eng_resume[e] || ctx_load_abort[e]) load_open <= 1'b0;
          end
          if (estate == StateStopped && estate_before != StateStopped) stop_cycle <= now();
          if (eng_start[e] || eng_resume[e]) begin
            $display("CTX_LOAD engine %0d stream %0d %0s cycles %0d%0s", e, load_stream,
                     eng_resume[e] ? "restore" : "new", now() - load_from, load_stopped ? $sformatf
                     (" (from the release, %0d from the dispatch)", now() - take_cycle) : "");
          end
          if (ctx_eng_release[e]) begin
            $display("CTX_SAVE engine %0d stream %0d %0s cycles %0d", e, seq_rec_win0[64*e+:4],
                     save_done_valid ? "saved" : "dropped", now() - stop_cycle);
          end
        end
      end

      // In the first idle cycle after the release, load_from still holds the
      // dispatch cycle, so the count restarts there by hand.
      logic released_now;
      assign released_now = load_stopped && estate == StateIdle && estate_before != StateIdle;

      a_load_allowance :
      assert property (@(posedge clk) disable iff (!rst_n)
          load_open && !(load_stopped && estate != StateIdle) |->
          (released_now ? 0 : now() - load_from) <= longint'(LoadAllowance))
      else $error("%m: load of engine %0d past the %0d-cycle load allowance", e, LoadAllowance);

      // proven bounds of Cycle counts, on every load, restore and save
      a_load_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          load_open && !(load_stopped && estate != StateIdle) |->
          (released_now ? 0 : now() - load_from) <=
          (load_restore ? longint'(HB_CTX_RESTORE_BOUND) : longint'(HB_CTX_LOAD_BOUND)))
      else $error("%m: %0s of engine %0d past its proven bound", load_restore ? "restore" : "load", e);

      bit save_open;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) save_open <= 1'b0;
        else if (estate == StateStopped && estate_before != StateStopped) save_open <= 1'b1;
        else if (ctx_eng_release[e]) save_open <= 1'b0;
      end

      a_save_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          save_open && estate == StateStopped |-> now() - stop_cycle <= longint'(HB_CTX_SAVE_BOUND))
      else $error("%m: save of engine %0d past its proven bound of %0d cycles", e, HB_CTX_SAVE_BOUND);

      // Load aborts. The scheduler holds its request until the answer or the
      // start pulse, and drops it in the cycle after the start at the latest.
      // Only a new window is aborted on request, and a window whose stream is
      // disabled or re-enabled during its load never starts, unless the
      // disable falls in the cycle the load finishes.
      int abort_wait;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) abort_wait <= 0;
        else if (load_abort_req[e] && load_open && !eng_start[e] && !ctx_load_abort[e])
          abort_wait <= abort_wait + 1;
        else abort_wait <= 0;
      end

      a_abort_req_in_load :
      assert property (@(posedge clk) disable iff (!rst_n)
          load_abort_req[e] |-> (load_open && !load_restore) || $past(eng_start[e]))
      else $error("%m: load abort request on engine %0d outside a new window's load", e);

      // The simulator (Verilator 5.052) evaluates $past, $rose, $fell, $stable,
      // $changed and |=> of a variable declared in a generate block from the
      // first iteration's copy, so these checks read registers of their own
      // engine instead. abort_wait is non-zero exactly when the request was
      // open and unanswered in the cycle before.
      a_abort_req_held :
      assert property (@(posedge clk) disable iff (!rst_n) abort_wait != 0 |-> load_abort_req[e])
      else $error("%m: load abort request on engine %0d withdrawn before its answer", e);

      a_abort_answer :
      assert property (@(posedge clk) disable iff (!rst_n) abort_wait <= HB_CTX_ABORT_LAT)
      else $error("%m: load abort on engine %0d not answered within %0d cycles", e, HB_CTX_ABORT_LAT);

      a_abort_or_start :
      assert property (@(posedge clk) disable iff (!rst_n) !(ctx_load_abort[e] && (eng_start[e] || eng_resume[e])))
      else $error("%m: engine %0d aborted and started in one cycle", e);

      // stream enabled and in its epoch, two cycles back
      logic [1:0] live_history;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) live_history <= '0;
        else
          live_history <= {
            live_history[0], cfg_enabled[load_stream] && cfg_epoch[8*load_stream+:8] == load_epoch
          };
      end

      a_start_live :
      assert property (@(posedge clk) disable iff (!rst_n) eng_start[e] |-> live_history[1])
      else $error("%m: new window started on engine %0d after its stream was disabled", e);

      a_start_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_start[e] |-> load_open && !load_restore &&
          writes == NewWrites + (load_soft ? SoftWrites : 0) && rows == (load_soft ? CodeRows : 0))
      else $error("%m: start without a complete load of a new window");

      a_resume_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_resume[e] |-> load_open && load_restore &&
          writes == RestoreWrites + (load_soft ? SoftWrites : 0) &&
          rows == RestoreRows + (load_soft ? CodeRows : 0))
      else $error("%m: resume without a complete restore");

      a_code_row_soft :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_cx_wr_valid[e] && code_row |-> load_open && load_soft)
      else $error("%m: code row written outside the load of a soft window");

      a_start_no_error :
      assert property (@(posedge clk) disable iff (!rst_n)
          (eng_start[e] || eng_resume[e]) |-> !seq_error[e] && !seq_quiet[e])
      else $error("%m: start or resume after a tag error or a disable");

      a_abort_reason :
      assert property (@(posedge clk) disable iff (!rst_n) ctx_load_abort[e] |-> $past(
          seq_error[e] || seq_quiet[e]
      ))
      else $error("%m: load abort without a tag error or a disable");
    end
  endgenerate

  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) disp_take |-> !seq_busy[disp_engine])
  else $error("%m: dispatch taken by a busy load sequencer");

  // hand-over and packed words
  int     words_due;
  longint trunc_from;
  int     trunc_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_due <= 0;
    end else begin
      if (trunc_take) begin
        trunc_from <= now();
        trunc_stream_q <= int'(trunc_stream);
      end
      if (ctxc_valid && ctxc_ready) words_due <= PackedWords;
      else if (ctxc_drop) words_due <= 0;
      else if (ctxc_word_valid) words_due <= words_due - 1;
      if ((ctxc_word_valid && words_due == 1) || ctxc_drop) begin
        $display("CTX_COMMIT stream %0d %0s cycles %0d", trunc_stream_q,
                 ctxc_drop ? "dropped" : "committed", now() - trunc_from);
      end
    end
  end

  // Engine-less commit bound, from the request handshake to the 36th word or
  // the drop. Cycles in which the commit unit holds the hand-over back are
  // left out, because only output backpressure fills its frame slots.
  bit     trunc_open;
  bit     trunc_finished;
  bit     trunc_saved_q;
  longint trunc_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_open     <= 1'b0;
      trunc_finished <= 1'b0;
      trunc_saved_q  <= 1'b0;
      trunc_wait     <= 0;
    end else if (trunc_take) begin
      trunc_open     <= 1'b1;
      trunc_finished <= 1'b0;
      trunc_saved_q  <= trunc_saved;
      trunc_wait     <= 0;
    end else begin
      if (ctxc_valid && !ctxc_ready) trunc_wait <= trunc_wait + 1;
      if ((ctxc_word_valid && words_due == 1) || ctxc_drop) trunc_finished <= 1'b1;
      if (!tr_busy) trunc_open <= 1'b0;
    end
  end

  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_open && !trunc_finished |->
      now() - trunc_from - trunc_wait <=
      (trunc_saved_q ? longint'(HB_CTX_COMMIT_BOUND) : longint'(HB_CTX_FOLD_BOUND)))
  else $error("%m: engine-less commit past its proven bound");

  a_words_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_word_valid |-> words_due != 0)
  else $error("%m: commit word without a hand-over");

  a_drop_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_drop |-> words_due != 0 && !ctxc_word_valid)
  else $error("%m: commit drop outside a hand-over or beside a word");

  a_handover_after_words :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_valid && ctxc_ready |-> words_due == 0)
  else $error("%m: hand-over before the previous window's words");

  a_handover_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid |-> ctxc_result[TruncBit] &&
      (!ctxc_carry_done || ctxc_result == ((24'd1 << TruncBit) | (24'd1 << UnconvBit))))
  else $error("%m: hand-over without the truncated flag or with counts for a fresh window");

  // outcome reports and halts
  a_report_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rep_ack
  ) && ((rep_ack & ~rep_valid) == '0))
  else $error("%m: more than one outcome report taken");

  a_error_halts :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_err_valid |-> ctx_halt_set == (16'd1 << ctx_err_stream))
  else $error("%m: TAG_MISMATCH logged without halting its stream");

  a_save_release :
  assert property (@(posedge clk) disable iff (!rst_n) save_done_valid |-> ctx_eng_release != 4'b0)
  else $error("%m: save done without releasing its engine");

  a_save_drop_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(save_done_valid && ctx_drop_valid))
  else $error("%m: a save reported done and dropped at once");

  // Owner records. A record is set only by a finished save and cleared only
  // by disable, enable or the end of a restore or a commit from the context.
  generate
    for (genvar s = 0; s < Streams; s++) begin : g_owner
      a_owner_set :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          ctx_owner_valid_q[s]
      ) |-> $past(
          save_done_valid && save_done_stream == s
      ))
      else $error("%m: owner record set without a save");

      a_owner_clear :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          ctx_owner_valid_q[s]
      ) |-> $past(
          own_clr[s]
      ))
      else $error("%m: owner record cleared without a disable, restore or commit");

      a_owner_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_owner_valid_q[s] |-> ctx_owner_epoch_q[s] == cfg_epoch[8*s+:8])
      else $error("%m: owner record of an older epoch");

      // a window is either in the context memory or in an engine
      for (genvar e = 0; e < Engines; e++) begin : g_engine
        a_owner_not_running :
        assert property (@(posedge clk) disable iff (!rst_n)
            ctx_owner_valid_q[s] && eng_state[2*e+:2] == StateRunning &&
            seq_rec_win0[64*e+:4] == s |-> seq_rec_win0[64*e+8+:8] != ctx_owner_epoch_q[s])
        else $error("%m: stream context owned while its window runs");
      end
    end
  endgenerate

endmodule

bind hb_ctx hb_ctx_chk u_hb_ctx_chk (.*);
