// Context manager. Each engine has its own load sequencer and its own save,
// and one more unit commits windows truncated without an engine. They share
// the twelve lane-interleaved context banks, the syndrome ring, the code ring
// and the code tables through arbiters. Every context access is checked against the owner
// record of its stream, and a mismatch aborts the window, logs TAG_MISMATCH
// and halts the stream.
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
    input wire [ 15:0] cfg_soft,

    // class copies
    input  wire [ 3:0] ctab_active_index,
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

    // code ring
    output wire         code_rd_valid,
    input  wire         code_rd_ready,
    output wire [  3:0] code_rd_stream,
    output wire [  7:0] code_rd_epoch,
    output wire [  3:0] code_rd_slot,
    input  wire         code_rsp_valid,
    input  wire [575:0] code_rsp_data,
    input  wire         code_rsp_tag_err,

    // carry from the commit unit
    input wire         carry_wr_valid,
    input wire [  3:0] carry_wr_stream,
    input wire [  7:0] carry_wr_epoch,
    input wire [143:0] carry_wr_data,

    // engine loads and restores
    output wire [   3:0] eng_wr_valid,
    output wire [  43:0] eng_wr_addr,
    output wire [ 255:0] eng_wr_data,
    output wire [   3:0] eng_cx_wr_valid,
    output wire [  31:0] eng_cx_wr_row,
    output wire [3071:0] eng_cx_wr_data,
    output wire [   3:0] eng_start,
    output wire [   3:0] eng_resume,
    output wire [   3:0] ctx_leglen_load,
    output wire [  27:0] ctx_leglen_next,

    // engine saves
    input  wire [   7:0] eng_state,
    input  wire [  95:0] eng_result,
    output wire [   3:0] ctx_rd_valid,
    output wire [  43:0] ctx_rd_addr,
    input  wire [   3:0] eng_rd_data_valid,
    input  wire [ 255:0] eng_rd_data,
    output wire [   3:0] eng_cx_rd_valid,
    output wire [  31:0] eng_cx_rd_row,
    input  wire [   3:0] eng_cx_rd_data_valid,
    input  wire [3071:0] eng_cx_rd_data,
    output wire [   3:0] ctx_eng_release,
    output wire          save_done_valid,
    output wire [   3:0] save_done_stream,
    output wire          ctx_drop_valid,
    output wire [   3:0] ctx_drop_stream,

    // context commits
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
    output wire        ctxc_drop,

    // load aborts
    input  wire [ 3:0] load_abort_req,
    output wire [15:0] ctx_halt_set,
    output wire [ 3:0] ctx_load_abort,

    output wire        ctx_err_valid,
    output wire [ 4:0] ctx_err_code,
    output wire [ 3:0] ctx_err_stream,
    output wire [15:0] ctx_err_detail
);
  `include "hb_defs.vh"

  localparam integer Engines = HB_NUM_ENGINES;
  localparam integer BankClients = 2 * HB_NUM_ENGINES + 1;
  localparam integer TruncClient = 2 * HB_NUM_ENGINES;
  localparam integer BankDataW = HB_CTX_BANKS * HB_WORD_W;
  localparam integer Reporters = 2 * HB_NUM_ENGINES + 1;
  localparam integer RowCountW = 3;
  localparam integer WinPadSoft = HB_WIN0_ERASE_LSB - HB_WIN0_SOFT_BIT - 1;
  localparam integer WinPadCopy = HB_WIN0_SOFT_BIT - HB_WIN0_COPY_LSB - HB_COPY_W;
  localparam integer WinPadSol = HB_WIN0_COPY_LSB - HB_WIN0_SOL_LSB - HB_SOL_W;
  localparam integer WinPadStream = HB_WIN0_EPOCH_LSB - HB_WIN0_STREAM_LSB - HB_STREAM_W;

  // owner record of every stream
  reg [HB_NUM_STREAMS-1:0] ctx_owner_valid_q;
  reg [HB_EPOCH_W-1:0] ctx_owner_epoch_q[0:HB_NUM_STREAMS-1];
  reg [HB_NUM_STREAMS-1:0] own_clr;
  integer stream;
  integer unit;
  integer clearer;

  // dispatched window
  wire [HB_CLASS_W-1:0] disp_class = cfg_class[disp_stream*HB_CLASS_W+:HB_CLASS_W];
  wire [HB_COPY_W-1:0] disp_copy = {disp_class, ctab_active_index[disp_class]};
  wire [HB_EPOCH_W-1:0] disp_epoch = cfg_epoch[disp_stream*HB_EPOCH_W+:HB_EPOCH_W];
  wire [HB_WORD_W-1:0] disp_win0;
  wire [HB_NUM_ENGINES-1:0] seq_busy;
  wire disp_take = disp_valid && disp_ready;

  assign disp_win0 = {
    disp_erase,
    {WinPadSoft{1'b0}},
    cfg_soft[disp_stream],
    {WinPadCopy{1'b0}},
    disp_copy,
    {WinPadSol{1'b0}},
    cfg_solutions[disp_stream*HB_SOL_W+:HB_SOL_W],
    cfg_cap[disp_stream*HB_ITER_W+:HB_ITER_W],
    disp_wseq,
    disp_epoch,
    {WinPadStream{1'b0}},
    disp_stream
  };

  // per-engine wiring
  wire [        Engines*HB_STREAM_W-1:0] seq_stream;
  wire [         Engines*HB_EPOCH_W-1:0] seq_epoch;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             HB_NUM_ENGINES-1:0] seq_restore;
  wire [             HB_NUM_ENGINES-1:0] seq_quiet;
  wire [             HB_NUM_ENGINES-1:0] seq_error;
  wire [             HB_NUM_ENGINES-1:0] sv_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             HB_NUM_ENGINES-1:0] seq_own_clr;
  wire [             HB_NUM_ENGINES-1:0] seq_rep_valid;
  wire [             HB_NUM_ENGINES-1:0] seq_rep_err;
  wire [    Engines*HB_ERR_DETAIL_W-1:0] seq_rep_detail;
  wire [             HB_NUM_ENGINES-1:0] sv_rep_valid;
  wire [             HB_NUM_ENGINES-1:0] sv_rep_done;
  wire [             HB_NUM_ENGINES-1:0] sv_rep_drop;
  wire [             HB_NUM_ENGINES-1:0] sv_rep_err;
  wire [        Engines*HB_STREAM_W-1:0] sv_rep_stream;
  wire [         Engines*HB_EPOCH_W-1:0] sv_rep_epoch;
  wire [    Engines*HB_ERR_DETAIL_W-1:0] sv_rep_detail;

  // ring and code-table clients
  wire [             HB_NUM_ENGINES-1:0] seq_rd_valid;
  wire [          Engines*HB_RING_W-1:0] seq_rd_slot;
  wire [                  Engines*2-1:0] seq_rd_word;
  wire [             HB_NUM_ENGINES-1:0] seq_rd_ready;
  wire [             HB_NUM_ENGINES-1:0] seq_code_rd_valid;
  wire [          Engines*HB_RING_W-1:0] seq_code_rd_slot;
  wire [             HB_NUM_ENGINES-1:0] seq_code_rd_ready;
  wire [             HB_NUM_ENGINES-1:0] code_rsp_client;
  wire [             HB_NUM_ENGINES-1:0] seq_tab_valid;
  wire [          Engines*HB_COPY_W-1:0] seq_tab_copy;
  wire [                  Engines*8-1:0] seq_tab_word;
  wire [             HB_NUM_ENGINES-1:0] seq_tab_ready;
  wire                                   tr_rd_valid;
  wire [                  HB_RING_W-1:0] tr_rd_slot;
  wire [                            1:0] tr_rd_word;
  wire                                   tr_rd_ready;
  wire [                HB_STREAM_W-1:0] tr_stream;
  wire [                 HB_EPOCH_W-1:0] tr_epoch;
  wire [               HB_NUM_ENGINES:0] syn_rsp_client;
  wire [             HB_NUM_ENGINES-1:0] tab_rsp_client;

  // carry reads
  wire [  (Engines+1)*HB_MAX_CHECKS-1:0] carry_rd_data;
  wire                                   tr_fold_valid;
  wire [              HB_MAX_CHECKS-1:0] tr_fold_data;

  // context banks
  wire [                BankClients-1:0] bank_bid_valid;
  wire [   BankClients*HB_CTX_BANKS-1:0] bank_bid_mask;
  wire [                BankClients-1:0] bank_bid_write;
  wire [    BankClients*HB_STREAM_W-1:0] bank_bid_stream;
  wire [     BankClients*HB_EPOCH_W-1:0] bank_bid_epoch;
  reg  [                BankClients-1:0] bank_bid_ok;
  wire [                BankClients-1:0] bank_grant;
  wire [                BankClients-1:0] mem_exe_valid;
  wire [   BankClients*HB_CTX_BANKS-1:0] mem_exe_mask;
  wire [BankClients*HB_CTX_OFFSET_W-1:0] mem_exe_offset;
  wire [    BankClients*HB_STREAM_W-1:0] mem_exe_stream;
  wire [          Engines*BankDataW-1:0] mem_exe_wdata;
  wire [                  BankDataW-1:0] mem_rdata;

  // engine-less commits
  wire                                   tr_own_clr;
  wire                                   tr_rep_valid;
  wire                                   tr_rep_drop;
  wire                                   tr_rep_err;
  wire [                HB_STREAM_W-1:0] tr_rep_stream;
  wire [            HB_ERR_DETAIL_W-1:0] tr_rep_detail;

  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  Reporters-1:0] rep_valid;
  wire [               HB_CTX_BANKS-1:0] mem_bank_en;
  wire                                   syn_overrun;
  wire                                   tab_overrun;
  wire                                   code_overrun;
  wire                                   tr_busy;
  wire                                   tr_quiet;
  wire [          Engines*RowCountW-1:0] seq_dec_count;
  wire [          Engines*HB_WORD_W-1:0] seq_rec_win0;
  wire [             HB_NUM_ENGINES-1:0] seq_dec_arrive;
  /* verilator lint_on UNUSEDSIGNAL */

  // outcome reports, one a cycle
  wire [                  Reporters-1:0] rep_ack;
  wire [                HB_STREAM_W-1:0] rep_stream;
  wire [                 HB_EPOCH_W-1:0] rep_epoch;

  // Only the named engine's sequencer has to be free. The scheduler makes an
  // offer only while ready is high, so ready is also high with no offer.
  assign disp_ready = !disp_valid || !seq_busy[disp_engine];
  assign ref_set_valid = disp_take && !disp_resume;
  assign ref_set_stream = disp_stream;
  assign ref_set_copy = disp_copy;

  // sequencers and saves
  hb_ctx_engines u_engines (
      .clk                 (clk),
      .rst_n               (rst_n),
      .disp_take           (disp_take),
      .disp_engine         (disp_engine),
      .disp_resume         (disp_resume),
      .disp_stream         (disp_stream),
      .disp_epoch          (disp_epoch),
      .disp_wseq           (disp_wseq),
      .disp_win0           (disp_win0),
      .seq_busy            (seq_busy),
      .cfg_enabled         (cfg_enabled),
      .cfg_disable_pulse   (cfg_disable_pulse),
      .cfg_epoch           (cfg_epoch),
      .cfg_seed            (cfg_seed),
      .cfg_soft            (cfg_soft),
      .load_abort_req      (load_abort_req),
      .eng_release         (ctx_eng_release),
      .seq_rd_valid        (seq_rd_valid),
      .seq_rd_slot         (seq_rd_slot),
      .seq_rd_word         (seq_rd_word),
      .seq_rd_ready        (seq_rd_ready),
      .syn_rsp_client      (syn_rsp_client[Engines-1:0]),
      .syn_rsp_data        (syn_rsp_data),
      .syn_rsp_tag_err     (syn_rsp_tag_err),
      .carry_rd_data       (carry_rd_data[Engines*HB_MAX_CHECKS-1:0]),
      .seq_code_rd_valid   (seq_code_rd_valid),
      .seq_code_rd_slot    (seq_code_rd_slot),
      .seq_code_rd_ready   (seq_code_rd_ready),
      .code_rsp_client     (code_rsp_client),
      .code_rsp_data       (code_rsp_data),
      .code_rsp_tag_err    (code_rsp_tag_err),
      .seq_tab_valid       (seq_tab_valid),
      .seq_tab_copy        (seq_tab_copy),
      .seq_tab_word        (seq_tab_word),
      .seq_tab_ready       (seq_tab_ready),
      .tab_rsp_client      (tab_rsp_client),
      .tab_rsp_data        (tab_rsp_data),
      .tab_rsp_tag_err     (tab_rsp_tag_err),
      .unit_bid_valid      (bank_bid_valid[TruncClient-1:0]),
      .unit_bid_mask       (bank_bid_mask[TruncClient*HB_CTX_BANKS-1:0]),
      .unit_bid_write      (bank_bid_write[TruncClient-1:0]),
      .unit_bid_stream     (bank_bid_stream[TruncClient*HB_STREAM_W-1:0]),
      .unit_bid_epoch      (bank_bid_epoch[TruncClient*HB_EPOCH_W-1:0]),
      .unit_grant          (bank_grant[TruncClient-1:0]),
      .unit_grant_ok       (bank_bid_ok[TruncClient-1:0]),
      .unit_exe_valid      (mem_exe_valid[TruncClient-1:0]),
      .unit_exe_mask       (mem_exe_mask[TruncClient*HB_CTX_BANKS-1:0]),
      .unit_exe_offset     (mem_exe_offset[TruncClient*HB_CTX_OFFSET_W-1:0]),
      .unit_exe_stream     (mem_exe_stream[TruncClient*HB_STREAM_W-1:0]),
      .mem_exe_wdata       (mem_exe_wdata),
      .mem_rdata           (mem_rdata),
      .eng_wr_valid        (eng_wr_valid),
      .eng_wr_addr         (eng_wr_addr),
      .eng_wr_data         (eng_wr_data),
      .eng_cx_wr_valid     (eng_cx_wr_valid),
      .eng_cx_wr_row       (eng_cx_wr_row),
      .eng_cx_wr_data      (eng_cx_wr_data),
      .eng_start           (eng_start),
      .eng_resume          (eng_resume),
      .ctx_leglen_load     (ctx_leglen_load),
      .ctx_leglen_next     (ctx_leglen_next),
      .eng_state           (eng_state),
      .eng_result          (eng_result),
      .ctx_rd_valid        (ctx_rd_valid),
      .ctx_rd_addr         (ctx_rd_addr),
      .eng_rd_data_valid   (eng_rd_data_valid),
      .eng_rd_data         (eng_rd_data),
      .eng_cx_rd_valid     (eng_cx_rd_valid),
      .eng_cx_rd_row       (eng_cx_rd_row),
      .eng_cx_rd_data_valid(eng_cx_rd_data_valid),
      .eng_cx_rd_data      (eng_cx_rd_data),
      .seq_stream          (seq_stream),
      .seq_epoch           (seq_epoch),
      .seq_rec_win0        (seq_rec_win0),
      .seq_own_clr         (seq_own_clr),
      .seq_rep_valid       (seq_rep_valid),
      .seq_rep_err         (seq_rep_err),
      .seq_rep_detail      (seq_rep_detail),
      .sv_rep_valid        (sv_rep_valid),
      .sv_rep_done         (sv_rep_done),
      .sv_rep_drop         (sv_rep_drop),
      .sv_rep_err          (sv_rep_err),
      .sv_rep_stream       (sv_rep_stream),
      .sv_rep_epoch        (sv_rep_epoch),
      .sv_rep_detail       (sv_rep_detail),
      .rep_ack             (rep_ack[TruncClient-1:0]),
      .seq_restore         (seq_restore),
      .seq_quiet           (seq_quiet),
      .seq_error           (seq_error),
      .seq_dec_count       (seq_dec_count),
      .seq_dec_arrive      (seq_dec_arrive),
      .sv_busy             (sv_busy)
  );

  // engine-less commits
  hb_ctx_trunc u_trunc (
      .clk              (clk),
      .rst_n            (rst_n),
      .trunc_valid      (trunc_valid),
      .trunc_ready      (trunc_ready),
      .trunc_stream     (trunc_stream),
      .trunc_wseq       (trunc_wseq),
      .trunc_erase      (trunc_erase),
      .trunc_saved      (trunc_saved),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_epoch        (cfg_epoch),
      .tr_bid_valid     (bank_bid_valid[TruncClient]),
      .tr_bid_mask      (bank_bid_mask[TruncClient*HB_CTX_BANKS+:HB_CTX_BANKS]),
      .tr_bid_stream    (tr_stream),
      .tr_bid_epoch     (tr_epoch),
      .tr_grant         (bank_grant[TruncClient]),
      .tr_grant_ok      (bank_bid_ok[TruncClient]),
      .tr_exe_valid     (mem_exe_valid[TruncClient]),
      .tr_exe_mask      (mem_exe_mask[TruncClient*HB_CTX_BANKS+:HB_CTX_BANKS]),
      .tr_exe_offset    (mem_exe_offset[TruncClient*HB_CTX_OFFSET_W+:HB_CTX_OFFSET_W]),
      .tr_exe_stream    (mem_exe_stream[TruncClient*HB_STREAM_W+:HB_STREAM_W]),
      .mem_rdata        (mem_rdata),
      .tr_rd_valid      (tr_rd_valid),
      .tr_rd_slot       (tr_rd_slot),
      .tr_rd_word       (tr_rd_word),
      .tr_rd_ready      (tr_rd_ready),
      .tr_rsp_valid     (syn_rsp_client[Engines]),
      .tr_rsp_data      (syn_rsp_data),
      .tr_rsp_tag_err   (syn_rsp_tag_err),
      .tr_carry         (carry_rd_data[Engines*HB_MAX_CHECKS+:HB_MAX_CHECKS]),
      .tr_fold_valid    (tr_fold_valid),
      .tr_fold_data     (tr_fold_data),
      .tr_own_clr       (tr_own_clr),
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
      .ctxc_drop        (ctxc_drop),
      .tr_rep_valid     (tr_rep_valid),
      .tr_rep_drop      (tr_rep_drop),
      .tr_rep_err       (tr_rep_err),
      .tr_rep_stream    (tr_rep_stream),
      .tr_rep_detail    (tr_rep_detail),
      .tr_rep_ack       (rep_ack[TruncClient]),
      .tr_busy          (tr_busy),
      .tr_quiet         (tr_quiet)
  );

  assign bank_bid_write[TruncClient] = 1'b0;
  assign bank_bid_stream[TruncClient*HB_STREAM_W+:HB_STREAM_W] = tr_stream;
  assign bank_bid_epoch[TruncClient*HB_EPOCH_W+:HB_EPOCH_W] = tr_epoch;

  // Owner checks. A read needs a valid record of its window's epoch, and a
  // save's write needs a free record.
  always @(*) begin
    for (unit = 0; unit < BankClients; unit = unit + 1) begin
      if (bank_bid_write[unit]) begin
        bank_bid_ok[unit] = !ctx_owner_valid_q[bank_bid_stream[unit*HB_STREAM_W+:HB_STREAM_W]];
      end else begin
        bank_bid_ok[unit] = ctx_owner_valid_q[bank_bid_stream[unit*HB_STREAM_W+:HB_STREAM_W]] &&
            (ctx_owner_epoch_q[bank_bid_stream[unit*HB_STREAM_W+:HB_STREAM_W]] ==
             bank_bid_epoch[unit*HB_EPOCH_W+:HB_EPOCH_W]);
      end
    end
  end

  hb_ctx_bankarb u_bankarb (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_bid_valid(bank_bid_valid),
      .bank_bid_mask (bank_bid_mask),
      .bank_bid_ok   (bank_bid_ok),
      .bank_grant    (bank_grant)
  );

  hb_ctx_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .mem_exe_valid (mem_exe_valid),
      .mem_exe_mask  (mem_exe_mask),
      .mem_exe_offset(mem_exe_offset),
      .mem_exe_stream(mem_exe_stream),
      .mem_exe_wdata (mem_exe_wdata),
      .mem_rdata     (mem_rdata),
      .mem_bank_en   (mem_bank_en)
  );

  // ring, code-table and carry reads
  hb_ctx_ports u_ports (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_epoch        (cfg_epoch),
      .seq_stream       (seq_stream),
      .seq_epoch        (seq_epoch),
      .seq_rd_valid     (seq_rd_valid),
      .seq_rd_slot      (seq_rd_slot),
      .seq_rd_word      (seq_rd_word),
      .seq_rd_ready     (seq_rd_ready),
      .tr_rd_valid      (tr_rd_valid),
      .tr_stream        (tr_stream),
      .tr_epoch         (tr_epoch),
      .tr_rd_slot       (tr_rd_slot),
      .tr_rd_word       (tr_rd_word),
      .tr_rd_ready      (tr_rd_ready),
      .syn_rd_valid     (syn_rd_valid),
      .syn_rd_ready     (syn_rd_ready),
      .syn_rd_stream    (syn_rd_stream),
      .syn_rd_epoch     (syn_rd_epoch),
      .syn_rd_slot      (syn_rd_slot),
      .syn_rd_word      (syn_rd_word),
      .syn_rsp_valid    (syn_rsp_valid),
      .syn_rsp_client   (syn_rsp_client),
      .syn_overrun      (syn_overrun),
      .seq_code_rd_valid(seq_code_rd_valid),
      .seq_code_rd_slot (seq_code_rd_slot),
      .seq_code_rd_ready(seq_code_rd_ready),
      .code_rd_valid    (code_rd_valid),
      .code_rd_ready    (code_rd_ready),
      .code_rd_stream   (code_rd_stream),
      .code_rd_epoch    (code_rd_epoch),
      .code_rd_slot     (code_rd_slot),
      .code_rsp_valid   (code_rsp_valid),
      .code_rsp_client  (code_rsp_client),
      .code_overrun     (code_overrun),
      .seq_tab_valid    (seq_tab_valid),
      .seq_tab_copy     (seq_tab_copy),
      .seq_tab_word     (seq_tab_word),
      .seq_tab_ready    (seq_tab_ready),
      .tab_rd_valid     (tab_rd_valid),
      .tab_rd_ready     (tab_rd_ready),
      .tab_rd_stream    (tab_rd_stream),
      .tab_rd_copy      (tab_rd_copy),
      .tab_rd_word      (tab_rd_word),
      .tab_rsp_valid    (tab_rsp_valid),
      .tab_rsp_client   (tab_rsp_client),
      .tab_overrun      (tab_overrun),
      .carry_wr_valid   (carry_wr_valid),
      .carry_wr_stream  (carry_wr_stream),
      .carry_wr_epoch   (carry_wr_epoch),
      .carry_wr_data    (carry_wr_data),
      .tr_fold_valid    (tr_fold_valid),
      .tr_fold_data     (tr_fold_data),
      .trunc_stream     (trunc_stream),
      .carry_rd_data    (carry_rd_data)
  );

  // outcome reports, one a cycle
  assign rep_valid = {tr_rep_valid, sv_rep_valid, seq_rep_valid};

  hb_ctx_report u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_rep_valid (seq_rep_valid),
      .seq_rep_err   (seq_rep_err),
      .seq_rep_stream(seq_stream),
      .seq_rep_detail(seq_rep_detail),
      .sv_rep_valid  (sv_rep_valid),
      .sv_rep_done   (sv_rep_done),
      .sv_rep_drop   (sv_rep_drop),
      .sv_rep_err    (sv_rep_err),
      .sv_rep_stream (sv_rep_stream),
      .sv_rep_epoch  (sv_rep_epoch),
      .sv_rep_detail (sv_rep_detail),
      .tr_rep_valid  (tr_rep_valid),
      .tr_rep_drop   (tr_rep_drop),
      .tr_rep_err    (tr_rep_err),
      .tr_rep_stream (tr_rep_stream),
      .tr_rep_detail (tr_rep_detail),
      .rep_ack       (rep_ack),
      .rep_abort     (ctx_load_abort),
      .rep_release   (ctx_eng_release),
      .rep_halt      (ctx_halt_set),
      .rep_err       (ctx_err_valid),
      .rep_done      (save_done_valid),
      .rep_drop      (ctx_drop_valid),
      .rep_stream    (rep_stream),
      .rep_epoch     (rep_epoch),
      .rep_detail    (ctx_err_detail)
  );

  // Owner records. Disable and enable clear a record at once, a finished
  // save sets it and the end of a restore or a commit from the context
  // clears it.
  always @(*) begin
    own_clr = cfg_disable_pulse | cfg_enable_pulse;
    for (clearer = 0; clearer < Engines; clearer = clearer + 1) begin
      if (seq_own_clr[clearer]) begin
        own_clr[seq_stream[clearer*HB_STREAM_W+:HB_STREAM_W]] = 1'b1;
      end
    end
    if (tr_own_clr) begin
      own_clr[tr_stream] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_owner_valid_q <= {HB_NUM_STREAMS{1'b0}};
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        ctx_owner_epoch_q[stream] <= {HB_EPOCH_W{1'b0}};
      end
    end else begin
      for (stream = 0; stream < HB_NUM_STREAMS; stream = stream + 1) begin
        if (own_clr[stream]) begin
          ctx_owner_valid_q[stream] <= 1'b0;
        end else if (save_done_valid && (rep_stream == stream[HB_STREAM_W-1:0])) begin
          ctx_owner_valid_q[stream] <= 1'b1;
          ctx_owner_epoch_q[stream] <= rep_epoch;
        end
      end
    end
  end

  // outputs
  assign save_done_stream = rep_stream;
  assign ctx_drop_stream = rep_stream;
  assign ctx_err_code = HB_ERR_TAG_MISMATCH;
  assign ctx_err_stream = rep_stream;

endmodule
