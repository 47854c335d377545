// Context manager. The load channel loads new windows, restores preempted
// ones and commits windows without an engine, while the save channel copies
// stopped engines into the context banks. Every context access is checked
// against the owner record of its stream slot, and a mismatch aborts the
// window, logs TAG_MISMATCH and halts the stream.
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

  // owner record of every stream slot
  reg     [          HB_NUM_STREAMS-1:0] ctx_owner_valid_q;
  reg     [              HB_EPOCH_W-1:0] ctx_owner_epoch_q [0:HB_NUM_STREAMS-1];
  integer                                stream;

  // window events
  wire                                   ev_start;
  wire                                   ev_short;
  wire                                   ev_issue_en;
  wire    [             HB_STREAM_W-1:0] ev_stream;
  wire    [              HB_EPOCH_W-1:0] ev_epoch;
  wire    [                         1:0] ev_wseq_low;
  wire                                   ev_shift;
  wire                                   ev_fold;
  wire    [           HB_SYN_BITS_W-1:0] ev_bits;
  wire                                   ev_complete;
  wire                                   ev_drained;
  wire                                   ev_tag_err;

  // engine side of the load
  wire                                   fill_go;
  wire                                   fill_go_sched;
  wire    [             HB_ENGINE_W-1:0] fill_go_engine;
  wire                                   fill_busy;
  wire                                   fill_body;
  wire                                   fill_load;
  wire                                   fill_error;
  wire                                   fill_error_now;
  wire                                   fill_restore;
  wire                                   fill_sched;
  wire    [             HB_ENGINE_W-1:0] fill_engine;
  wire    [             HB_STREAM_W-1:0] fill_stream;
  wire    [               HB_WORD_W-1:0] fill_win0;
  wire    [               HB_SEED_W-1:0] fill_seed;
  wire                                   fill_body_valid;
  wire    [          HB_EACC_ADDR_W-1:0] fill_body_addr;
  wire    [               HB_WORD_W-1:0] fill_body_data;
  wire                                   fill_written;
  wire                                   fill_tab_err;
  wire                                   fill_tab_drained;
  wire    [          HB_NUM_ENGINES-1:0] fill_held_valid;
  wire    [HB_NUM_ENGINES*HB_COPY_W-1:0] fill_held_copy;

  // load channel context reads
  wire                                   ldm_req_valid;
  wire    [             HB_STREAM_W-1:0] ldm_req_stream;
  wire    [              HB_EPOCH_W-1:0] ldm_req_epoch;
  wire    [                         9:0] ldm_req_word;
  wire                                   ldm_req_ready;
  wire                                   ldm_req_ok;
  wire                                   ldm_rsp_valid;
  wire    [               HB_WORD_W-1:0] ldm_rsp_data;
  wire                                   ldm_rsp_tag_err;
  wire                                   ld_own_clr;
  wire    [             HB_STREAM_W-1:0] ld_own_stream;

  // save channel context writes
  wire                                   svm_req_valid;
  wire    [             HB_STREAM_W-1:0] svm_req_stream;
  wire    [                         9:0] svm_req_word;
  wire    [               HB_WORD_W-1:0] svm_req_data;
  wire                                   svm_req_ready;
  wire                                   svm_req_ok;
  wire                                   sv_own_set;
  wire    [             HB_STREAM_W-1:0] sv_own_stream;
  wire    [              HB_EPOCH_W-1:0] sv_own_epoch;

  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            HB_CTX_BANKS-1:0] mem_bank_en;
  wire                                   sv_fifo_overrun;
  wire                                   ld_quiet;
  wire                                   ld_tag_word_bad;
  /* verilator lint_on UNUSEDSIGNAL */

  // per-engine record of the loaded window
  wire    [HB_NUM_ENGINES*HB_WORD_W-1:0] ld_rec_win0;
  wire    [HB_NUM_ENGINES*HB_SEED_W-1:0] ld_rec_seed;

  // outcomes of both channels
  wire                                   ld_err_valid;
  wire    [             HB_STREAM_W-1:0] ld_err_stream;
  wire    [         HB_ERR_DETAIL_W-1:0] ld_err_detail;
  wire    [          HB_NUM_STREAMS-1:0] ld_halt_set;
  wire                                   ld_drop_valid;
  wire    [             HB_STREAM_W-1:0] ld_drop_stream;
  wire                                   sv_err_valid;
  wire    [             HB_STREAM_W-1:0] sv_err_stream;
  wire    [         HB_ERR_DETAIL_W-1:0] sv_err_detail;
  wire    [          HB_NUM_STREAMS-1:0] sv_halt_set;
  wire                                   sv_drop_valid;
  wire    [             HB_STREAM_W-1:0] sv_drop_stream;

  // second of two reports in one cycle
  reg                                    err_held;
  reg     [             HB_STREAM_W-1:0] err_held_stream;
  reg     [         HB_ERR_DETAIL_W-1:0] err_held_detail;
  reg                                    drop_held;
  reg     [             HB_STREAM_W-1:0] drop_held_stream;

  // Owner records. Disable and enable clear a record at once, a finished save
  // sets it and the end of a restore or a commit from the context clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_owner_valid_q <= {HB_NUM_STREAMS{1'b0}};
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        ctx_owner_epoch_q[stream] <= {HB_EPOCH_W{1'b0}};
      end
    end else begin
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (cfg_disable_pulse[stream] || cfg_enable_pulse[stream] ||
            (ld_own_clr && (ld_own_stream == stream[HB_STREAM_W-1:0]))) begin
          ctx_owner_valid_q[stream] <= 1'b0;
        end else if (sv_own_set && (sv_own_stream == stream[HB_STREAM_W-1:0])) begin
          ctx_owner_valid_q[stream] <= 1'b1;
          ctx_owner_epoch_q[stream] <= sv_own_epoch;
        end
      end
    end
  end

  // Every context access is checked against the record before it reaches a
  // bank: a read needs a valid record of its epoch, a write a free slot.
  assign ldm_req_ok = ctx_owner_valid_q[ldm_req_stream] &&
      (ctx_owner_epoch_q[ldm_req_stream] == ldm_req_epoch);
  assign svm_req_ok = !ctx_owner_valid_q[svm_req_stream];

  hb_ctx_load u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_valid       (disp_valid),
      .disp_ready       (disp_ready),
      .disp_stream      (disp_stream),
      .disp_engine      (disp_engine),
      .disp_wseq        (disp_wseq),
      .disp_erase       (disp_erase),
      .disp_resume      (disp_resume),
      .trunc_valid      (trunc_valid),
      .trunc_ready      (trunc_ready),
      .trunc_stream     (trunc_stream),
      .trunc_wseq       (trunc_wseq),
      .trunc_erase      (trunc_erase),
      .trunc_saved      (trunc_saved),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_epoch        (cfg_epoch),
      .cfg_class        (cfg_class),
      .cfg_cap          (cfg_cap),
      .cfg_solutions    (cfg_solutions),
      .cfg_seed         (cfg_seed),
      .ctab_active_index(ctab_active_index),
      .ctab_copy_dirty  (ctab_copy_dirty),
      .ref_set_valid    (ref_set_valid),
      .ref_set_stream   (ref_set_stream),
      .ref_set_copy     (ref_set_copy),
      .fill_go          (fill_go),
      .fill_go_sched    (fill_go_sched),
      .fill_go_engine   (fill_go_engine),
      .fill_busy        (fill_busy),
      .fill_body        (fill_body),
      .fill_load        (fill_load),
      .fill_error       (fill_error),
      .fill_error_now   (fill_error_now),
      .fill_restore     (fill_restore),
      .fill_sched       (fill_sched),
      .fill_engine      (fill_engine),
      .fill_stream      (fill_stream),
      .fill_win0        (fill_win0),
      .fill_seed        (fill_seed),
      .fill_body_valid  (fill_body_valid),
      .fill_body_addr   (fill_body_addr),
      .fill_body_data   (fill_body_data),
      .fill_written     (fill_written),
      .fill_tab_err     (fill_tab_err),
      .fill_tab_drained (fill_tab_drained),
      .fill_held_valid  (fill_held_valid),
      .fill_held_copy   (fill_held_copy),
      .ev_start         (ev_start),
      .ev_short         (ev_short),
      .ev_issue_en      (ev_issue_en),
      .ev_stream        (ev_stream),
      .ev_epoch         (ev_epoch),
      .ev_wseq_low      (ev_wseq_low),
      .ev_fold          (ev_fold),
      .ev_complete      (ev_complete),
      .ev_drained       (ev_drained),
      .ev_tag_err       (ev_tag_err),
      .ldm_req_valid    (ldm_req_valid),
      .ldm_req_stream   (ldm_req_stream),
      .ldm_req_epoch    (ldm_req_epoch),
      .ldm_req_word     (ldm_req_word),
      .ldm_req_ready    (ldm_req_ready),
      .ldm_rsp_valid    (ldm_rsp_valid),
      .ldm_rsp_data     (ldm_rsp_data),
      .ldm_rsp_tag_err  (ldm_rsp_tag_err),
      .ld_own_clr       (ld_own_clr),
      .ld_own_stream    (ld_own_stream),
      .ctxc_valid       (ctxc_valid),
      .ctxc_ready       (ctxc_ready),
      .ctxc_stream      (ctxc_stream),
      .ctxc_epoch       (ctxc_epoch),
      .ctxc_wseq        (ctxc_wseq),
      .ctxc_erase       (ctxc_erase),
      .ctxc_result      (ctxc_result),
      .ctxc_carry_done  (ctxc_carry_done),
      .ctxc_word_valid  (ctxc_word_valid),
      .ctxc_word        (ctxc_word),
      .ld_quiet         (ld_quiet),
      .ld_tag_word_bad  (ld_tag_word_bad),
      .ld_err_valid     (ld_err_valid),
      .ld_err_stream    (ld_err_stream),
      .ld_err_detail    (ld_err_detail),
      .ld_halt_set      (ld_halt_set),
      .ld_load_abort    (ctx_load_abort),
      .ld_drop_valid    (ld_drop_valid),
      .ld_drop_stream   (ld_drop_stream)
  );

  hb_ctx_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_go         (fill_go),
      .fill_go_sched   (fill_go_sched),
      .fill_go_engine  (fill_go_engine),
      .fill_busy       (fill_busy),
      .fill_body       (fill_body),
      .fill_load       (fill_load),
      .fill_error      (fill_error),
      .fill_error_now  (fill_error_now),
      .fill_restore    (fill_restore),
      .fill_sched      (fill_sched),
      .fill_engine     (fill_engine),
      .fill_stream     (fill_stream),
      .fill_win0       (fill_win0),
      .fill_seed       (fill_seed),
      .fill_body_valid (fill_body_valid),
      .fill_body_addr  (fill_body_addr),
      .fill_body_data  (fill_body_data),
      .fill_written    (fill_written),
      .fill_tab_err    (fill_tab_err),
      .fill_tab_drained(fill_tab_drained),
      .ctab_copy_dirty (ctab_copy_dirty),
      .fill_held_valid (fill_held_valid),
      .fill_held_copy  (fill_held_copy),
      .tab_rd_valid    (tab_rd_valid),
      .tab_rd_ready    (tab_rd_ready),
      .tab_rd_stream   (tab_rd_stream),
      .tab_rd_copy     (tab_rd_copy),
      .tab_rd_word     (tab_rd_word),
      .tab_rsp_valid   (tab_rsp_valid),
      .tab_rsp_data    (tab_rsp_data),
      .tab_rsp_tag_err (tab_rsp_tag_err),
      .ev_bits         (ev_bits),
      .ev_complete     (ev_complete),
      .ev_shift        (ev_shift),
      .eng_wr_valid    (eng_wr_valid),
      .eng_wr_addr     (eng_wr_addr),
      .eng_wr_data     (eng_wr_data),
      .eng_start       (eng_start),
      .eng_resume      (eng_resume),
      .ctx_eng_leglen  (ctx_eng_leglen),
      .ld_rec_win0     (ld_rec_win0),
      .ld_rec_seed     (ld_rec_seed)
  );

  hb_ctx_events u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .ev_start        (ev_start),
      .ev_short        (ev_short),
      .ev_issue_en     (ev_issue_en),
      .ev_stream       (ev_stream),
      .ev_epoch        (ev_epoch),
      .ev_wseq_low     (ev_wseq_low),
      .ev_shift        (ev_shift),
      .ev_fold         (ev_fold),
      .ev_bits         (ev_bits),
      .ev_complete     (ev_complete),
      .ev_drained      (ev_drained),
      .ev_tag_err      (ev_tag_err),
      .syn_rd_valid    (syn_rd_valid),
      .syn_rd_ready    (syn_rd_ready),
      .syn_rd_stream   (syn_rd_stream),
      .syn_rd_epoch    (syn_rd_epoch),
      .syn_rd_slot     (syn_rd_slot),
      .syn_rd_word     (syn_rd_word),
      .syn_rsp_valid   (syn_rsp_valid),
      .syn_rsp_data    (syn_rsp_data),
      .syn_rsp_tag_err (syn_rsp_tag_err),
      .cfg_enable_pulse(cfg_enable_pulse),
      .cfg_epoch       (cfg_epoch),
      .carry_wr_valid  (carry_wr_valid),
      .carry_wr_stream (carry_wr_stream),
      .carry_wr_epoch  (carry_wr_epoch),
      .carry_wr_data   (carry_wr_data)
  );

  hb_ctx_save u_save (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enabled      (cfg_enabled),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_epoch        (cfg_epoch),
      .eng_state        (eng_state),
      .eng_result       (eng_result),
      .ld_rec_win0      (ld_rec_win0),
      .ld_rec_seed      (ld_rec_seed),
      .ctx_rd_valid     (ctx_rd_valid),
      .ctx_rd_addr      (ctx_rd_addr),
      .eng_rd_data_valid(eng_rd_data_valid),
      .eng_rd_data      (eng_rd_data),
      .ctx_eng_release  (ctx_eng_release),
      .svm_req_valid    (svm_req_valid),
      .svm_req_stream   (svm_req_stream),
      .svm_req_word     (svm_req_word),
      .svm_req_data     (svm_req_data),
      .svm_req_ready    (svm_req_ready),
      .svm_req_ok       (svm_req_ok),
      .sv_own_set       (sv_own_set),
      .sv_own_stream    (sv_own_stream),
      .sv_own_epoch     (sv_own_epoch),
      .save_done_valid  (save_done_valid),
      .save_done_stream (save_done_stream),
      .sv_drop_valid    (sv_drop_valid),
      .sv_drop_stream   (sv_drop_stream),
      .sv_err_valid     (sv_err_valid),
      .sv_err_stream    (sv_err_stream),
      .sv_err_detail    (sv_err_detail),
      .sv_halt_set      (sv_halt_set),
      .sv_fifo_overrun  (sv_fifo_overrun)
  );

  hb_ctx_mem u_mem (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem_ld_valid      (ldm_req_valid),
      .mem_ld_ok         (ldm_req_ok),
      .mem_ld_stream     (ldm_req_stream),
      .mem_ld_word       (ldm_req_word),
      .mem_ld_ready      (ldm_req_ready),
      .mem_ld_rsp_valid  (ldm_rsp_valid),
      .mem_ld_rsp_data   (ldm_rsp_data),
      .mem_ld_rsp_tag_err(ldm_rsp_tag_err),
      .mem_sv_valid      (svm_req_valid),
      .mem_sv_ok         (svm_req_ok),
      .mem_sv_stream     (svm_req_stream),
      .mem_sv_word       (svm_req_word),
      .mem_sv_data       (svm_req_data),
      .mem_sv_ready      (svm_req_ready),
      .mem_bank_en       (mem_bank_en)
  );

  // Errors and drops of the two channels. Each channel reports at most once
  // per window, so one held entry is enough when both report in one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_held         <= 1'b0;
      err_held_stream  <= {HB_STREAM_W{1'b0}};
      err_held_detail  <= {HB_ERR_DETAIL_W{1'b0}};
      drop_held        <= 1'b0;
      drop_held_stream <= {HB_STREAM_W{1'b0}};
    end else begin
      // The entry is kept whenever two reports meet, and it takes the
      // report that was not passed on.
      err_held <= (err_held && (ld_err_valid || sv_err_valid)) || (ld_err_valid && sv_err_valid);
      drop_held <= (drop_held && (ld_drop_valid || sv_drop_valid)) ||
          (ld_drop_valid && sv_drop_valid);
      if (err_held && ld_err_valid) begin
        err_held_stream <= ld_err_stream;
        err_held_detail <= ld_err_detail;
      end else if (sv_err_valid) begin
        err_held_stream <= sv_err_stream;
        err_held_detail <= sv_err_detail;
      end
      if (drop_held && ld_drop_valid) begin
        drop_held_stream <= ld_drop_stream;
      end else if (sv_drop_valid) begin
        drop_held_stream <= sv_drop_stream;
      end
    end
  end

  assign ctx_err_valid = err_held || ld_err_valid || sv_err_valid;
  assign ctx_err_code = HB_ERR_TAG_MISMATCH;
  assign ctx_err_stream = err_held ? err_held_stream : ld_err_valid ? ld_err_stream : sv_err_stream;
  assign ctx_err_detail = err_held ? err_held_detail : ld_err_valid ? ld_err_detail : sv_err_detail;
  assign ctx_halt_set = ld_halt_set | sv_halt_set;
  assign ctx_drop_valid = drop_held || ld_drop_valid || sv_drop_valid;
  assign ctx_drop_stream = drop_held ? drop_held_stream :
      ld_drop_valid ? ld_drop_stream : sv_drop_stream;

endmodule
