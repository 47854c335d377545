// Assertions bound into hb_ctx
module hb_ctx_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  3:0] disp_stream,
    input logic [  1:0] disp_engine,
    input logic [ 15:0] disp_wseq,
    input logic         disp_resume,
    input logic         trunc_valid,
    input logic         trunc_ready,
    input logic [  3:0] trunc_stream,
    input logic [ 15:0] trunc_wseq,
    input logic         trunc_saved,
    input logic [ 15:0] cfg_enable_pulse,
    input logic [ 15:0] cfg_disable_pulse,
    input logic [127:0] cfg_epoch,
    input logic         ref_set_valid,
    input logic [  2:0] ref_set_copy,
    input logic         tab_rd_valid,
    input logic         tab_rd_ready,
    input logic [  3:0] tab_rd_stream,
    input logic [  2:0] tab_rd_copy,
    input logic [  7:0] tab_rd_word,
    input logic         tab_rsp_valid,
    input logic         tab_rsp_tag_err,
    input logic         syn_rd_valid,
    input logic         syn_rd_ready,
    input logic [  3:0] syn_rd_stream,
    input logic [  7:0] syn_rd_epoch,
    input logic [  3:0] syn_rd_slot,
    input logic [  1:0] syn_rd_word,
    input logic         syn_rsp_valid,
    input logic         syn_rsp_tag_err,
    input logic [  3:0] eng_wr_valid,
    input logic [  3:0] eng_start,
    input logic [  3:0] eng_resume,
    input logic [  7:0] eng_state,
    input logic [  3:0] ctx_rd_valid,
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
    input logic [ 15:0] ctx_halt_set,
    input logic [  3:0] ctx_load_abort,
    input logic         ctx_err_valid,
    input logic [  3:0] ctx_err_stream,
    input logic [ 15:0] ctx_err_detail,

    // owner records and the context banks
    input logic [ 15:0] ctx_owner_valid_q,
    input logic [  7:0] ctx_owner_epoch_q[16],
    input logic         ldm_req_valid,
    input logic         ldm_req_ready,
    input logic [  3:0] ldm_req_stream,
    input logic [  7:0] ldm_req_epoch,
    input logic [  9:0] ldm_req_word,
    input logic         ldm_rsp_valid,
    input logic         ldm_rsp_tag_err,
    input logic         svm_req_valid,
    input logic         svm_req_ready,
    input logic [  3:0] svm_req_stream,
    input logic [  9:0] svm_req_word,
    input logic [ 63:0] svm_req_data,
    input logic         ld_own_clr,
    input logic [  3:0] ld_own_stream,
    input logic [  5:0] mem_bank_en,
    input logic         sv_fifo_overrun,
    input logic         ld_quiet,
    input logic         ld_tag_word_bad,
    input logic [255:0] ld_rec_win0,
    input logic         ld_err_valid,
    input logic         sv_err_valid,
    input logic         ld_drop_valid,
    input logic         sv_drop_valid,
    input logic         err_held,
    input logic         drop_held
);

  // engine words of one load: 24 event words, WIN0, WIN1, CLS0 to CLS2 and
  // the 144 schedule words when the engine does not hold the copy; a restore
  // also writes the 580 words of the context
  localparam int ShortLoadWords = 29;
  localparam int FullLoadWords = 173;
  localparam int ContextWords = 580;
  localparam int PackedWords = 36;
  localparam int TruncBit = 19;
  localparam int UnconvBit = 16;
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRunning = 2'd1;
  localparam logic [1:0] StateStopped = 2'd3;

  // the window in the load channel
  logic        op_busy;
  logic        op_engine_bound;
  logic        op_restore;
  logic [ 3:0] op_stream;
  logic [ 1:0] op_engine;
  logic [ 7:0] op_epoch;
  logic [15:0] op_wseq;
  logic [ 2:0] op_copy;
  logic        op_error;
  logic [ 9:0] op_writes;
  logic        disp_take;
  logic        trunc_take;
  logic        op_end;
  logic [ 5:0] words_due;
  logic [15:0] owner_set_expected;

  assign disp_take = disp_valid && disp_ready;
  assign trunc_take = trunc_valid && trunc_ready;
  assign op_end = (eng_start != 4'b0) || (eng_resume != 4'b0) || (ctx_load_abort != 4'b0) ||
      ld_drop_valid || (!op_engine_bound && words_due == 6'd1 && ctxc_word_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_busy         <= 1'b0;
      op_engine_bound <= 1'b0;
      op_restore      <= 1'b0;
      op_stream       <= '0;
      op_engine       <= '0;
      op_epoch        <= '0;
      op_wseq         <= '0;
      op_copy         <= '0;
      op_error        <= 1'b0;
      op_writes       <= '0;
    end else begin
      if (disp_take || trunc_take) begin
        op_busy         <= 1'b1;
        op_engine_bound <= disp_take;
        op_restore      <= disp_take && disp_resume;
        op_stream       <= disp_take ? disp_stream : trunc_stream;
        op_engine       <= disp_engine;
        op_epoch        <= cfg_epoch[(disp_take?disp_stream : trunc_stream)*8+:8];
        op_wseq         <= disp_take ? disp_wseq : trunc_wseq;
        op_copy         <= ref_set_copy;
        op_error        <= 1'b0;
        op_writes       <= '0;
      end else begin
        if (op_end) op_busy <= 1'b0;
        if ((syn_rsp_valid && syn_rsp_tag_err) || (tab_rsp_valid && tab_rsp_tag_err) ||
            (ldm_rsp_tag_err && !ld_quiet) || ld_tag_word_bad) begin
          op_error <= 1'b1;
        end
        if (eng_wr_valid != 4'b0) op_writes <= op_writes + 10'd1;
      end
    end
  end

  // one window in the load channel at a time
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      (disp_take || trunc_take) |-> (!op_busy || op_end) && !(disp_take && trunc_take))
  else $error("%m: window taken while the load channel is busy");

  a_ref_set :
  assert property (@(posedge clk) disable iff (!rst_n) ref_set_valid == (disp_take && !disp_resume))
  else $error("%m: reference set without a new dispatch");

  // every request carries the tag of its window
  a_syn_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid |-> op_busy && syn_rd_stream == op_stream && syn_rd_epoch == op_epoch)
  else $error("%m: ring read without the window's stream and epoch");

  a_tab_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid |-> op_busy && op_engine_bound && tab_rd_stream == op_stream &&
      (op_restore || tab_rd_copy == op_copy))
  else $error("%m: table read without the window's stream and copy");

  a_ctx_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_req_valid |-> op_busy && ldm_req_stream == op_stream && ldm_req_epoch == op_epoch)
  else $error("%m: context read without the window's stream and epoch");

  // request handshakes
  // verilog_format: off
  a_disp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=> disp_valid && $stable({disp_stream, disp_engine, disp_resume}))
  else $error("%m: dispatch withdrawn or changed while waiting");

  a_trunc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_valid && !trunc_ready |=> trunc_valid && $stable({trunc_stream, trunc_saved}))
  else $error("%m: commit request withdrawn or changed while waiting");

  a_syn_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid && !syn_rd_ready |=> syn_rd_valid &&
      $stable({syn_rd_stream, syn_rd_epoch, syn_rd_slot, syn_rd_word}))
  else $error("%m: ring read withdrawn or changed while waiting");

  a_tab_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid && !tab_rd_ready |=> tab_rd_valid &&
      $stable({tab_rd_stream, tab_rd_copy, tab_rd_word}))
  else $error("%m: table read withdrawn or changed while waiting");

  a_ctx_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_req_valid && !ldm_req_ready |=> ldm_req_valid &&
      $stable({ldm_req_stream, ldm_req_epoch, ldm_req_word}))
  else $error("%m: context read withdrawn or changed while waiting for its bank");

  a_ctx_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      svm_req_valid && !svm_req_ready |=> svm_req_valid &&
      $stable({svm_req_stream, svm_req_word, svm_req_data}))
  else $error("%m: context write withdrawn or changed while waiting for its bank");

  a_ctxc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid && !ctxc_ready |=> ctxc_valid &&
      $stable({ctxc_stream, ctxc_epoch, ctxc_wseq, ctxc_erase, ctxc_result, ctxc_carry_done}))
  else $error("%m: commit hand-over withdrawn or changed while waiting");
  // verilog_format: on

  // exactly 36 packed words after every hand-over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_due <= '0;
    end else if (ctxc_valid && ctxc_ready) begin
      words_due <= 6'(PackedWords);
    end else if (ctxc_word_valid) begin
      words_due <= words_due - 6'd1;
    end
  end

  a_words_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n) ctxc_word_valid |-> words_due != 6'd0)
  else $error("%m: commit word without a hand-over");

  a_handover_after_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid && ctxc_ready |-> words_due == 6'd0)
  else $error("%m: hand-over before the previous 36 words");

  a_handover_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxc_valid |-> ctxc_result[TruncBit] && ctxc_stream == op_stream &&
      ctxc_epoch == op_epoch && ctxc_wseq == op_wseq &&
      (!ctxc_carry_done || ctxc_result == ((24'd1 << TruncBit) | (24'd1 << UnconvBit))))
  else $error("%m: hand-over without the truncated flag or with counts for a fresh window");

  // engine port: one engine at a time, and only in the state that takes it
  generate
    for (genvar e = 0; e < 4; e++) begin : g_engine
      a_write_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_wr_valid[e] |-> eng_state[2*e+:2] == StateIdle)
      else $error("%m: engine write to an engine that is not idle");

      a_start_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          (eng_start[e] || eng_resume[e]) |-> eng_state[2*e+:2] == StateIdle)
      else $error("%m: start or resume of an engine that is not idle");

      a_read_stopped :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ctx_rd_valid[e] || ctx_eng_release[e]) |-> eng_state[2*e+:2] == StateStopped)
      else $error("%m: save read or release of an engine that is not stopped");
    end
  endgenerate

  a_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      eng_wr_valid
  ) && $onehot0(
      eng_start | eng_resume
  ) && (eng_start & eng_resume) == 4'b0 && $onehot0(
      ctx_rd_valid
  ) && $onehot0(
      ctx_eng_release
  ))
  else $error("%m: engine pulse to more than one engine");

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_wr_valid != 4'b0 |-> op_busy && op_engine_bound && eng_wr_valid == (4'b0001 << op_engine))
  else $error("%m: engine write outside a load or to another engine");

  // start or resume only after a complete load, and never after a tag error
  a_start_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start != 4'b0 |-> op_busy && !op_restore && eng_start == (4'b0001 << op_engine) &&
      (int'(op_writes) == ShortLoadWords || int'(op_writes) == FullLoadWords))
  else $error("%m: start without a complete load of a new window");

  a_resume_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_resume != 4'b0 |-> op_busy && op_restore && eng_resume == (4'b0001 << op_engine) &&
      (int'(op_writes) == ShortLoadWords + ContextWords ||
       int'(op_writes) == FullLoadWords + ContextWords))
  else $error("%m: resume without a complete restore");

  a_start_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_start | eng_resume) != 4'b0 |-> !op_error)
  else $error("%m: start or resume after a tag error");

  a_abort_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load_abort != 4'b0 |-> op_busy && (op_error || ld_quiet) && op_engine_bound &&
      ctx_load_abort == (4'b0001 << op_engine))
  else $error("%m: load abort without a tag error or a disable");

  a_drop_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_drop_valid |-> op_busy && (op_error || ld_quiet) && !op_engine_bound)
  else $error("%m: commit dropped without a tag error or a disable");

  // A tag error of the load channel is logged against the window's stream
  // and halts it.
  a_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_err_valid |-> (ctx_halt_set & (16'd1 << op_stream)) != 16'b0 && op_error)
  else $error("%m: load channel error without a halt or a tag error");

  a_error_halts :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_err_valid |-> ctx_halt_set != 16'b0 || $past(
      ctx_halt_set != 16'b0
  ))
  else $error("%m: TAG_MISMATCH logged without halting a stream");

  // Owner records. A record is set only by the end of a save and cleared
  // only by disable, enable or the end of a restore or commit.
  generate
    for (genvar s = 0; s < 16; s++) begin : g_owner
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
          cfg_disable_pulse[s] || cfg_enable_pulse[s] || (ld_own_clr && ld_own_stream == s)
      ))
      else $error("%m: owner record cleared without a disable, restore or commit");

      a_owner_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_owner_valid_q[s] |-> ctx_owner_epoch_q[s] == cfg_epoch[8*s+:8])
      else $error("%m: owner record of an older epoch");

      // a window is either in the context memory or in an engine
      for (genvar e = 0; e < 4; e++) begin : g_engine
        a_owner_not_running :
        assert property (@(posedge clk) disable iff (!rst_n)
            ctx_owner_valid_q[s] && eng_state[2*e+:2] == StateRunning &&
            ld_rec_win0[64*e+:4] == s |-> ld_rec_win0[64*e+8+:8] != ctx_owner_epoch_q[s])
        else $error("%m: stream context owned while its window runs");
      end
    end
  endgenerate

  // Every context access is checked before it reaches a bank. A read that
  // fails its check returns the tag error and a write that fails is dropped.
  logic ld_read_owned;
  logic sv_write_free;
  assign ld_read_owned = ctx_owner_valid_q[ldm_req_stream] &&
      ctx_owner_epoch_q[ldm_req_stream] == ldm_req_epoch;
  assign sv_write_free = !ctx_owner_valid_q[svm_req_stream];

  a_read_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_req_valid && ldm_req_ready && !ld_read_owned |-> ##2 ldm_rsp_tag_err)
  else $error("%m: context read of a slot it does not own was not refused");

  a_read_suppressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_req_valid && !ld_read_owned && !svm_req_valid |-> mem_bank_en == 6'b0)
  else $error("%m: context read of a slot it does not own reached a bank");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldm_req_valid && ldm_req_ready && ld_read_owned |-> ##2 !ldm_rsp_tag_err)
  else $error("%m: context read of an owned slot refused");

  a_write_suppressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      svm_req_valid && !sv_write_free && !ldm_req_valid |-> mem_bank_en == 6'b0)
  else $error("%m: context write to an owned slot reached a bank");

  a_bank_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_bank_en != 6'b0 |-> (ldm_req_valid && ld_read_owned) || (svm_req_valid && sv_write_free))
  else $error("%m: bank access without a checked request");

  // save channel
  a_save_release :
  assert property (@(posedge clk) disable iff (!rst_n) save_done_valid |-> ctx_eng_release != 4'b0)
  else $error("%m: save done without releasing its engine");

  a_save_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !sv_fifo_overrun)
  else $error("%m: save read returned into a full FIFO");

  // reports of both channels
  a_report_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(err_held && ld_err_valid && sv_err_valid) && !(drop_held && ld_drop_valid && sv_drop_valid))
  else $error("%m: three error or drop reports in flight");

endmodule

bind hb_ctx hb_ctx_chk u_hb_ctx_chk (.*);
