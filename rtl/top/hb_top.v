// Humpback-BP top level
module hb_top (
    input wire clk,
    input wire rst_n,

    // syndrome input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire [ 3:0] s_axis_tdest,

    // correction output
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,
    output wire [ 3:0] m_axis_tdest,

    // host
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq
);
  `include "hb_defs.vh"
  `include "hb_regs.vh"

  localparam integer ReadyDelay = 2;

  // reset and readiness
  wire                                      rst_sync_n;
  reg  [                    ReadyDelay-1:0] top_ready_pipe;
  wire                                      top_ready_en;

  // stream configuration
  wire [                HB_NUM_STREAMS-1:0] cfg_enabled;
  wire [                HB_NUM_STREAMS-1:0] cfg_enable_pulse;
  wire [                HB_NUM_STREAMS-1:0] cfg_disable_pulse;
  wire [     HB_NUM_STREAMS*HB_EPOCH_W-1:0] cfg_epoch;
  wire [     HB_NUM_STREAMS*HB_CLASS_W-1:0] cfg_class;
  wire [                HB_NUM_STREAMS-1:0] cfg_soft;
  wire [HB_NUM_STREAMS*HB_WEIGHT_CFG_W-1:0] cfg_weight;
  wire [      HB_NUM_STREAMS*HB_ITER_W-1:0] cfg_cap;
  wire [       HB_NUM_STREAMS*HB_SOL_W-1:0] cfg_solutions;
  wire [    HB_NUM_STREAMS*HB_PERIOD_W-1:0] cfg_period;
  wire [      HB_NUM_STREAMS*HB_SEED_W-1:0] cfg_seed;

  // code tables
  wire                                      host_req_valid;
  wire                                      host_req_ready;
  wire                                      host_req_write;
  wire [                HB_AXIL_ADDR_W-1:0] host_req_addr;
  wire [                HB_AXIL_DATA_W-1:0] host_req_wdata;
  wire                                      host_rsp_valid;
  wire [                HB_AXIL_DATA_W-1:0] host_rsp_rdata;
  wire                                      host_rsp_err;
  wire                                      commit_valid;
  wire [                    HB_CLASS_W-1:0] commit_class;
  wire                                      commit_ready;
  wire [              HB_NUM_CLASSES*8-1:0] class_status;
  wire [ HB_NUM_CLASSES*HB_NUM_CLASSES-1:0] same_graph;
  wire [                HB_NUM_CLASSES-1:0] class_valid;
  wire [     HB_NUM_CLASSES*HB_CHECK_W-1:0] ctab_active_m;
  wire [     HB_NUM_CLASSES*HB_QUBIT_W-1:0] ctab_active_n;
  wire [                HB_NUM_CLASSES-1:0] ctab_active_index;
  wire                                      ref_set_valid;
  wire [                   HB_STREAM_W-1:0] ref_set_stream;
  wire [                     HB_COPY_W-1:0] ref_set_copy;
  wire [                HB_NUM_STREAMS-1:0] ctab_ref_clr;
  wire                                      tab_rd_valid;
  wire                                      tab_rd_ready;
  wire [                   HB_STREAM_W-1:0] tab_rd_stream;
  wire [                     HB_COPY_W-1:0] tab_rd_copy;
  wire [                               7:0] tab_rd_word;
  wire                                      tab_rsp_valid;
  wire [                     HB_WORD_W-1:0] tab_rsp_data;
  wire                                      tab_rsp_tag_err;

  // schedule broadcast
  wire                                      ctab_sc_wr_valid;
  wire [                     HB_COPY_W-1:0] ctab_sc_wr_copy;
  wire [                     HB_VCYC_W-1:0] ctab_sc_wr_row;
  wire [                  HB_SC_WORD_W-1:0] ctab_sc_wr_word;
  wire [                     HB_WORD_W-1:0] ctab_sc_wr_data;

  // code table SRAM
  wire                                      tabram_en;
  wire                                      tabram_we;
  wire [                HB_CTAB_ADDR_W-1:0] tabram_addr;
  wire [                     HB_WORD_W-1:0] tabram_wdata;
  wire [                     HB_WORD_W-1:0] tabram_bmask;
  wire [                     HB_WORD_W-1:0] tabram_rdata;

  // ingest
  wire [                HB_NUM_STREAMS-1:0] ing_halt_set;
  wire [                HB_NUM_STREAMS-1:0] sched_halt_set;
  wire [                HB_NUM_STREAMS-1:0] ing_halted;
  wire                                      win_valid;
  wire [                   HB_STREAM_W-1:0] win_stream;
  wire [                     HB_WSEQ_W-1:0] win_wseq;
  wire [                     HB_ROUNDS-1:0] win_erase;
  wire [                  HB_WIN_LAG_W-1:0] win_lag;
  wire                                      release_valid;
  wire [                   HB_STREAM_W-1:0] release_stream;
  wire [                    HB_EPOCH_W-1:0] release_epoch;
  wire                                      syn_rd_valid;
  wire                                      syn_rd_ready;
  wire [                   HB_STREAM_W-1:0] syn_rd_stream;
  wire [                    HB_EPOCH_W-1:0] syn_rd_epoch;
  wire [                     HB_RING_W-1:0] syn_rd_slot;
  wire [                               1:0] syn_rd_word;
  wire                                      syn_rsp_valid;
  wire [                     HB_WORD_W-1:0] syn_rsp_data;
  wire                                      syn_rsp_tag_err;
  wire                                      ing_drop;
  wire                                      ing_sync_lost;

  // stream halts
  wire [                HB_NUM_STREAMS-1:0] top_lost_halt;
  wire [                HB_NUM_STREAMS-1:0] top_enabled;
  wire [                HB_NUM_STREAMS-1:0] top_disable_pulse;

  // syndrome SRAM
  wire                                      synram_en;
  wire                                      synram_we;
  wire [                 HB_SYN_ADDR_W-1:0] synram_addr;
  wire [                     HB_WORD_W-1:0] synram_wdata;
  wire [                     HB_WORD_W-1:0] synram_rdata;

  // code ring
  wire                                      code_rd_valid;
  wire [                   HB_STREAM_W-1:0] code_rd_stream;
  wire [                    HB_EPOCH_W-1:0] code_rd_epoch;
  wire [                     HB_RING_W-1:0] code_rd_slot;
  wire                                      code_rd_ready;
  wire                                      code_rsp_valid;
  wire [                 HB_CODE_ROW_W-1:0] code_rsp_data;
  wire                                      code_rsp_tag_err;
  wire                                      coderam_en;
  wire                                      coderam_we;
  wire [                HB_CODE_ADDR_W-1:0] coderam_addr;
  wire [                 HB_CODE_ROW_W-1:0] coderam_wdata;
  wire [                 HB_CODE_ROW_W-1:0] coderam_rdata;

  // dispatch
  wire                                      disp_valid;
  wire                                      disp_ready;
  wire [                   HB_STREAM_W-1:0] disp_stream;
  wire [                   HB_ENGINE_W-1:0] disp_engine;
  wire [                     HB_WSEQ_W-1:0] disp_wseq;
  wire [                     HB_ROUNDS-1:0] disp_erase;
  wire                                      disp_resume;

  // commit without an engine
  wire                                      trunc_valid;
  wire                                      trunc_ready;
  wire [                   HB_STREAM_W-1:0] trunc_stream;
  wire [                     HB_WSEQ_W-1:0] trunc_wseq;
  wire [                     HB_ROUNDS-1:0] trunc_erase;
  wire                                      trunc_saved;

  // context saves
  wire [                HB_NUM_ENGINES-1:0] ctx_rd_valid;
  wire [ HB_NUM_ENGINES*HB_EACC_ADDR_W-1:0] ctx_rd_addr;
  wire [                HB_NUM_ENGINES-1:0] ctx_eng_release;
  wire [                HB_NUM_ENGINES-1:0] ctx_leglen_load;
  wire [    HB_NUM_ENGINES*HB_LEGLEN_W-1:0] ctx_leglen_next;
  wire                                      save_done_valid;
  wire [                   HB_STREAM_W-1:0] save_done_stream;
  wire                                      ctx_drop_valid;
  wire [                   HB_STREAM_W-1:0] ctx_drop_stream;

  // commits from the context manager
  wire                                      ctxc_valid;
  wire                                      ctxc_ready;
  wire [                   HB_STREAM_W-1:0] ctxc_stream;
  wire [                    HB_EPOCH_W-1:0] ctxc_epoch;
  wire [                     HB_WSEQ_W-1:0] ctxc_wseq;
  wire [                     HB_ROUNDS-1:0] ctxc_erase;
  wire [                   HB_RESULT_W-1:0] ctxc_result;
  wire                                      ctxc_carry_done;
  wire                                      ctxc_word_valid;
  wire [                   HB_PACKED_W-1:0] ctxc_word;
  wire                                      ctxc_drop;

  // stream status
  wire [                HB_NUM_STREAMS-1:0] stream_late;
  wire [                HB_NUM_STREAMS-1:0] stream_active;
  wire [                HB_NUM_STREAMS-1:0] sched_ref_clr;
  wire [                HB_NUM_STREAMS-1:0] ctx_halt_set;
  wire [                HB_NUM_ENGINES-1:0] load_abort_req;
  wire [                HB_NUM_ENGINES-1:0] ctx_load_abort;

  // carry and commit
  wire                                      carry_wr_valid;
  wire [                   HB_STREAM_W-1:0] carry_wr_stream;
  wire [                    HB_EPOCH_W-1:0] carry_wr_epoch;
  wire [                 HB_MAX_CHECKS-1:0] carry_wr_data;
  wire [                HB_NUM_STREAMS-1:0] cmt_ref_clr;
  wire [                HB_NUM_STREAMS-1:0] cmt_halt_set;
  wire                                      cmt_done_valid;
  wire [                   HB_STREAM_W-1:0] cmt_done_stream;
  wire                                      cmt_irq_integrity;

  // counters
  wire [                HB_NUM_STREAMS-1:0] cnt_window_inc;
  wire [                HB_NUM_STREAMS-1:0] cnt_iter_inc;
  wire [                HB_NUM_STREAMS-1:0] cnt_preempt_inc;
  wire [                HB_NUM_STREAMS-1:0] cnt_miss_inc;
  wire [                HB_NUM_STREAMS-1:0] cnt_unconv_inc;

  // error sources
  wire                                      ing_err_valid;
  wire [                 HB_ERR_CODE_W-1:0] ing_err_code;
  wire [                   HB_STREAM_W-1:0] ing_err_stream;
  wire [               HB_ERR_DETAIL_W-1:0] ing_err_detail;
  wire                                      ctab_err_valid;
  wire [                 HB_ERR_CODE_W-1:0] ctab_err_code;
  wire [                   HB_STREAM_W-1:0] ctab_err_stream;
  wire [               HB_ERR_DETAIL_W-1:0] ctab_err_detail;
  wire                                      ctx_err_valid;
  wire [                 HB_ERR_CODE_W-1:0] ctx_err_code;
  wire [                   HB_STREAM_W-1:0] ctx_err_stream;
  wire [               HB_ERR_DETAIL_W-1:0] ctx_err_detail;
  wire                                      cmt_err_valid;
  wire [                 HB_ERR_CODE_W-1:0] cmt_err_code;
  wire [                   HB_STREAM_W-1:0] cmt_err_stream;
  wire [               HB_ERR_DETAIL_W-1:0] cmt_err_detail;

  // engines
  wire [                HB_NUM_ENGINES-1:0] eng_start;
  wire [                HB_NUM_ENGINES-1:0] eng_resume;
  wire [                HB_NUM_ENGINES-1:0] eng_stop_req;
  wire [                HB_NUM_ENGINES-1:0] eng_trunc_req;
  wire [                HB_NUM_ENGINES-1:0] eng_abort_req;
  wire [                HB_NUM_ENGINES-1:0] eng_release;
  wire [                HB_NUM_ENGINES-1:0] eng_wr_valid;
  wire [ HB_NUM_ENGINES*HB_EACC_ADDR_W-1:0] eng_wr_addr;
  wire [      HB_NUM_ENGINES*HB_WORD_W-1:0] eng_wr_data;
  wire [                HB_NUM_ENGINES-1:0] eng_cx_wr_valid;
  wire [   HB_NUM_ENGINES*HB_ECX_ROW_W-1:0] eng_cx_wr_row;
  wire [  HB_NUM_ENGINES*HB_ECX_DATA_W-1:0] eng_cx_wr_data;
  wire [                HB_NUM_ENGINES-1:0] eng_cx_rd_valid;
  wire [   HB_NUM_ENGINES*HB_ECX_ROW_W-1:0] eng_cx_rd_row;
  wire [                HB_NUM_ENGINES-1:0] eng_cx_rd_data_valid;
  wire [  HB_NUM_ENGINES*HB_ECX_DATA_W-1:0] eng_cx_rd_data;
  wire [                HB_NUM_ENGINES-1:0] eng_rd_valid;
  wire [ HB_NUM_ENGINES*HB_EACC_ADDR_W-1:0] eng_rd_addr;
  wire [                HB_NUM_ENGINES-1:0] cmt_rd_valid;
  wire [ HB_NUM_ENGINES*HB_EACC_ADDR_W-1:0] cmt_rd_addr;
  wire [                HB_NUM_ENGINES-1:0] cmt_eng_release;
  wire [                HB_NUM_ENGINES-1:0] eng_rd_data_valid;
  wire [      HB_NUM_ENGINES*HB_WORD_W-1:0] eng_rd_data;
  wire [    HB_NUM_ENGINES*HB_ESTATE_W-1:0] eng_state;
  wire [      HB_NUM_ENGINES*HB_WORD_W-1:0] eng_win;
  wire [                HB_NUM_ENGINES-1:0] eng_iter_tick;
  wire [                HB_NUM_ENGINES-1:0] eng_leg_tick;
  wire [                HB_NUM_ENGINES-1:0] eng_done;
  wire [    HB_NUM_ENGINES*HB_RESULT_W-1:0] eng_result;
  wire [                HB_NUM_ENGINES-1:0] engine_busy;

  // glue
  assign ing_halt_set      = ctx_halt_set | cmt_halt_set;
  assign sched_halt_set    = ctx_halt_set | cmt_halt_set | top_lost_halt;
  assign ctab_ref_clr      = sched_ref_clr | cmt_ref_clr;

  // The ingest sets its own halt on SYNC_LOST, and the scheduler takes that
  // halt from the log report. The rise of ing_halted is not used, because it
  // would repeat every halt of the context manager and the commit unit.
  assign top_lost_halt     = {{(HB_NUM_STREAMS - 1) {1'b0}}, ing_sync_lost} << ing_err_stream;

  // The context manager and the commit unit treat a halted stream as a
  // disabled one, so its window is dropped without a frame wherever it is.
  assign top_enabled       = cfg_enabled & ~ing_halted;
  assign top_disable_pulse = cfg_disable_pulse | top_lost_halt;

  // The commit unit reads finished engines and the context manager reads
  // stopped ones, so the two never address one engine at once.
  assign eng_rd_valid      = cmt_rd_valid | ctx_rd_valid;
  assign eng_release       = cmt_eng_release | ctx_eng_release;

  // reset synchronizer and readiness delay
  hb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      top_ready_pipe <= {ReadyDelay{1'b0}};
    end else begin
      top_ready_pipe <= {top_ready_pipe[ReadyDelay-2:0], 1'b1};
    end
  end

  assign top_ready_en = top_ready_pipe[ReadyDelay-1];

  // host registers
  hb_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .csr_ready_en     (top_ready_en),
      .cfg_enabled      (cfg_enabled),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_epoch        (cfg_epoch),
      .cfg_class        (cfg_class),
      .cfg_weight       (cfg_weight),
      .cfg_cap          (cfg_cap),
      .cfg_solutions    (cfg_solutions),
      .cfg_period       (cfg_period),
      .cfg_seed         (cfg_seed),
      .cfg_soft         (cfg_soft),
      .stream_active    (stream_active),
      .stream_halted    (ing_halted),
      .host_req_valid   (host_req_valid),
      .host_req_ready   (host_req_ready),
      .host_req_write   (host_req_write),
      .host_req_addr    (host_req_addr),
      .host_req_wdata   (host_req_wdata),
      .host_rsp_valid   (host_rsp_valid),
      .host_rsp_rdata   (host_rsp_rdata),
      .host_rsp_err     (host_rsp_err),
      .commit_valid     (commit_valid),
      .commit_class     (commit_class),
      .commit_ready     (commit_ready),
      .class_status     (class_status),
      .same_graph       (same_graph),
      .class_valid      (class_valid),
      .engine_busy      (engine_busy),
      .cnt_window_inc   (cnt_window_inc),
      .cnt_iter_inc     (cnt_iter_inc),
      .cnt_preempt_inc  (cnt_preempt_inc),
      .cnt_miss_inc     (cnt_miss_inc),
      .cnt_unconv_inc   (cnt_unconv_inc),
      .ev_drop          (ing_drop),
      .ev_sync_lost     (ing_sync_lost),
      .ev_integrity     (cmt_irq_integrity),
      .err_valid        ({cmt_err_valid, ctx_err_valid, ctab_err_valid, ing_err_valid}),
      .err_code         ({cmt_err_code, ctx_err_code, ctab_err_code, ing_err_code}),
      .err_stream       ({cmt_err_stream, ctx_err_stream, ctab_err_stream, ing_err_stream}),
      .err_detail       ({cmt_err_detail, ctx_err_detail, ctab_err_detail, ing_err_detail})
  );

  // syndrome ingest
  hb_ing u_ing (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .ing_ready_en    (top_ready_en),
      .cfg_enabled     (cfg_enabled),
      .cfg_enable_pulse(cfg_enable_pulse),
      .cfg_epoch       (cfg_epoch),
      .cfg_class       (cfg_class),
      .ctab_active_m   (ctab_active_m),
      .cfg_soft        (cfg_soft),
      .halt_set        (ing_halt_set),
      .ing_halted      (ing_halted),
      .win_valid       (win_valid),
      .win_stream      (win_stream),
      .win_wseq        (win_wseq),
      .win_erase       (win_erase),
      .win_lag         (win_lag),
      .release_valid   (release_valid),
      .release_stream  (release_stream),
      .release_epoch   (release_epoch),
      .syn_rd_valid    (syn_rd_valid),
      .syn_rd_ready    (syn_rd_ready),
      .syn_rd_stream   (syn_rd_stream),
      .syn_rd_epoch    (syn_rd_epoch),
      .syn_rd_slot     (syn_rd_slot),
      .syn_rd_word     (syn_rd_word),
      .syn_rsp_valid   (syn_rsp_valid),
      .syn_rsp_data    (syn_rsp_data),
      .syn_rsp_tag_err (syn_rsp_tag_err),
      .synram_en       (synram_en),
      .synram_we       (synram_we),
      .synram_addr     (synram_addr),
      .synram_wdata    (synram_wdata),
      .synram_rdata    (synram_rdata),
      .code_rd_valid   (code_rd_valid),
      .code_rd_ready   (code_rd_ready),
      .code_rd_stream  (code_rd_stream),
      .code_rd_epoch   (code_rd_epoch),
      .code_rd_slot    (code_rd_slot),
      .code_rsp_valid  (code_rsp_valid),
      .code_rsp_data   (code_rsp_data),
      .code_rsp_tag_err(code_rsp_tag_err),
      .coderam_en      (coderam_en),
      .coderam_we      (coderam_we),
      .coderam_addr    (coderam_addr),
      .coderam_wdata   (coderam_wdata),
      .coderam_rdata   (coderam_rdata),
      .ing_drop        (ing_drop),
      .ing_sync_lost   (ing_sync_lost),
      .ing_err_valid   (ing_err_valid),
      .ing_err_code    (ing_err_code),
      .ing_err_stream  (ing_err_stream),
      .ing_err_detail  (ing_err_detail)
  );

  // code tables
  hb_ctab u_ctab (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .host_req_valid  (host_req_valid),
      .host_req_ready  (host_req_ready),
      .host_req_write  (host_req_write),
      .host_req_addr   (host_req_addr),
      .host_req_wdata  (host_req_wdata),
      .host_rsp_valid  (host_rsp_valid),
      .host_rsp_rdata  (host_rsp_rdata),
      .host_rsp_err    (host_rsp_err),
      .commit_valid    (commit_valid),
      .commit_class    (commit_class),
      .commit_ready    (commit_ready),
      .class_status    (class_status),
      .cfg_enabled     (cfg_enabled),
      .cfg_class       (cfg_class),
      .same_graph      (same_graph),
      .class_valid     (class_valid),
      .active_m        (ctab_active_m),
      .active_n        (ctab_active_n),
      .active_index    (ctab_active_index),
      .ref_set_valid   (ref_set_valid),
      .ref_set_stream  (ref_set_stream),
      .ref_set_copy    (ref_set_copy),
      .ref_clr         (ctab_ref_clr),
      .tab_rd_valid    (tab_rd_valid),
      .tab_rd_ready    (tab_rd_ready),
      .tab_rd_stream   (tab_rd_stream),
      .tab_rd_copy     (tab_rd_copy),
      .tab_rd_word     (tab_rd_word),
      .tab_rsp_valid   (tab_rsp_valid),
      .tab_rsp_data    (tab_rsp_data),
      .tab_rsp_tag_err (tab_rsp_tag_err),
      .ctab_sc_wr_valid(ctab_sc_wr_valid),
      .ctab_sc_wr_copy (ctab_sc_wr_copy),
      .ctab_sc_wr_row  (ctab_sc_wr_row),
      .ctab_sc_wr_word (ctab_sc_wr_word),
      .ctab_sc_wr_data (ctab_sc_wr_data),
      .tabram_en       (tabram_en),
      .tabram_we       (tabram_we),
      .tabram_addr     (tabram_addr),
      .tabram_wdata    (tabram_wdata),
      .tabram_bmask    (tabram_bmask),
      .tabram_rdata    (tabram_rdata),
      .ctab_err_valid  (ctab_err_valid),
      .ctab_err_code   (ctab_err_code),
      .ctab_err_stream (ctab_err_stream),
      .ctab_err_detail (ctab_err_detail)
  );

  // shared SRAMs
  hb_top_mem u_mem (
      .clk          (clk),
      .synram_en    (synram_en),
      .synram_we    (synram_we),
      .synram_addr  (synram_addr),
      .synram_wdata (synram_wdata),
      .synram_rdata (synram_rdata),
      .coderam_en   (coderam_en),
      .coderam_we   (coderam_we),
      .coderam_addr (coderam_addr),
      .coderam_wdata(coderam_wdata),
      .coderam_rdata(coderam_rdata),
      .tabram_en    (tabram_en),
      .tabram_we    (tabram_we),
      .tabram_addr  (tabram_addr),
      .tabram_wdata (tabram_wdata),
      .tabram_bmask (tabram_bmask),
      .tabram_rdata (tabram_rdata)
  );

  // scheduler
  hb_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cfg_enabled      (cfg_enabled),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_disable_pulse(cfg_disable_pulse),
      .cfg_weight       (cfg_weight),
      .cfg_cap          (cfg_cap),
      .cfg_period       (cfg_period),
      .win_valid        (win_valid),
      .win_stream       (win_stream),
      .win_wseq         (win_wseq),
      .win_erase        (win_erase),
      .win_lag          (win_lag),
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
      .eng_state        (eng_state),
      .eng_iter_tick    (eng_iter_tick),
      .eng_leg_tick     (eng_leg_tick),
      .eng_done         (eng_done),
      .eng_stop_req     (eng_stop_req),
      .eng_trunc_req    (eng_trunc_req),
      .eng_abort_req    (eng_abort_req),
      .load_abort_req   (load_abort_req),
      .ctx_load_abort   (ctx_load_abort),
      .ctx_leglen_load  (ctx_leglen_load),
      .ctx_leglen_next  (ctx_leglen_next),
      .save_done_valid  (save_done_valid),
      .save_done_stream (save_done_stream),
      .ctx_drop_valid   (ctx_drop_valid),
      .ctx_drop_stream  (ctx_drop_stream),
      .sched_halt_set   (sched_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .stream_late      (stream_late),
      .stream_active    (stream_active),
      .sched_ref_clr    (sched_ref_clr),
      .cnt_iter_inc     (cnt_iter_inc),
      .cnt_preempt_inc  (cnt_preempt_inc)
  );

  // context manager
  hb_ctx u_ctx (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .disp_valid          (disp_valid),
      .disp_ready          (disp_ready),
      .disp_stream         (disp_stream),
      .disp_engine         (disp_engine),
      .disp_wseq           (disp_wseq),
      .disp_erase          (disp_erase),
      .disp_resume         (disp_resume),
      .trunc_valid         (trunc_valid),
      .trunc_ready         (trunc_ready),
      .trunc_stream        (trunc_stream),
      .trunc_wseq          (trunc_wseq),
      .trunc_erase         (trunc_erase),
      .trunc_saved         (trunc_saved),
      .cfg_enabled         (top_enabled),
      .cfg_enable_pulse    (cfg_enable_pulse),
      .cfg_disable_pulse   (top_disable_pulse),
      .cfg_epoch           (cfg_epoch),
      .cfg_class           (cfg_class),
      .cfg_cap             (cfg_cap),
      .cfg_solutions       (cfg_solutions),
      .cfg_seed            (cfg_seed),
      .cfg_soft            (cfg_soft),
      .ctab_active_index   (ctab_active_index),
      .ref_set_valid       (ref_set_valid),
      .ref_set_stream      (ref_set_stream),
      .ref_set_copy        (ref_set_copy),
      .tab_rd_valid        (tab_rd_valid),
      .tab_rd_ready        (tab_rd_ready),
      .tab_rd_stream       (tab_rd_stream),
      .tab_rd_copy         (tab_rd_copy),
      .tab_rd_word         (tab_rd_word),
      .tab_rsp_valid       (tab_rsp_valid),
      .tab_rsp_data        (tab_rsp_data),
      .tab_rsp_tag_err     (tab_rsp_tag_err),
      .code_rd_valid       (code_rd_valid),
      .code_rd_ready       (code_rd_ready),
      .code_rd_stream      (code_rd_stream),
      .code_rd_epoch       (code_rd_epoch),
      .code_rd_slot        (code_rd_slot),
      .code_rsp_valid      (code_rsp_valid),
      .code_rsp_data       (code_rsp_data),
      .code_rsp_tag_err    (code_rsp_tag_err),
      .syn_rd_valid        (syn_rd_valid),
      .syn_rd_ready        (syn_rd_ready),
      .syn_rd_stream       (syn_rd_stream),
      .syn_rd_epoch        (syn_rd_epoch),
      .syn_rd_slot         (syn_rd_slot),
      .syn_rd_word         (syn_rd_word),
      .syn_rsp_valid       (syn_rsp_valid),
      .syn_rsp_data        (syn_rsp_data),
      .syn_rsp_tag_err     (syn_rsp_tag_err),
      .carry_wr_valid      (carry_wr_valid),
      .carry_wr_stream     (carry_wr_stream),
      .carry_wr_epoch      (carry_wr_epoch),
      .carry_wr_data       (carry_wr_data),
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
      .ctx_rd_valid        (ctx_rd_valid),
      .ctx_rd_addr         (ctx_rd_addr),
      .eng_rd_data_valid   (eng_rd_data_valid),
      .eng_rd_data         (eng_rd_data),
      .eng_cx_rd_valid     (eng_cx_rd_valid),
      .eng_cx_rd_row       (eng_cx_rd_row),
      .eng_cx_rd_data_valid(eng_cx_rd_data_valid),
      .eng_cx_rd_data      (eng_cx_rd_data),
      .eng_result          (eng_result),
      .ctx_eng_release     (ctx_eng_release),
      .save_done_valid     (save_done_valid),
      .save_done_stream    (save_done_stream),
      .ctx_drop_valid      (ctx_drop_valid),
      .ctx_drop_stream     (ctx_drop_stream),
      .ctxc_valid          (ctxc_valid),
      .ctxc_ready          (ctxc_ready),
      .ctxc_stream         (ctxc_stream),
      .ctxc_epoch          (ctxc_epoch),
      .ctxc_wseq           (ctxc_wseq),
      .ctxc_erase          (ctxc_erase),
      .ctxc_result         (ctxc_result),
      .ctxc_carry_done     (ctxc_carry_done),
      .ctxc_word_valid     (ctxc_word_valid),
      .ctxc_word           (ctxc_word),
      .ctxc_drop           (ctxc_drop),
      .load_abort_req      (load_abort_req),
      .ctx_halt_set        (ctx_halt_set),
      .ctx_load_abort      (ctx_load_abort),
      .ctx_err_valid       (ctx_err_valid),
      .ctx_err_code        (ctx_err_code),
      .ctx_err_stream      (ctx_err_stream),
      .ctx_err_detail      (ctx_err_detail)
  );

  // window commit and correction output
  hb_cmt u_cmt (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .eng_state        (eng_state),
      .eng_win          (eng_win),
      .eng_result       (eng_result),
      .cmt_rd_valid     (cmt_rd_valid),
      .cmt_rd_addr      (cmt_rd_addr),
      .eng_rd_data_valid(eng_rd_data_valid),
      .eng_rd_data      (eng_rd_data),
      .cmt_eng_release  (cmt_eng_release),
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
      .cfg_enabled      (top_enabled),
      .cfg_epoch        (cfg_epoch),
      .cfg_class        (cfg_class),
      .ctab_active_m    (ctab_active_m),
      .ctab_active_n    (ctab_active_n),
      .stream_late      (stream_late),
      .release_valid    (release_valid),
      .release_stream   (release_stream),
      .release_epoch    (release_epoch),
      .carry_wr_valid   (carry_wr_valid),
      .carry_wr_stream  (carry_wr_stream),
      .carry_wr_epoch   (carry_wr_epoch),
      .carry_wr_data    (carry_wr_data),
      .cmt_ref_clr      (cmt_ref_clr),
      .cmt_halt_set     (cmt_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .cnt_window_inc   (cnt_window_inc),
      .cnt_miss_inc     (cnt_miss_inc),
      .cnt_unconv_inc   (cnt_unconv_inc),
      .cmt_irq_integrity(cmt_irq_integrity),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tdest     (m_axis_tdest),
      .cmt_err_valid    (cmt_err_valid),
      .cmt_err_code     (cmt_err_code),
      .cmt_err_stream   (cmt_err_stream),
      .cmt_err_detail   (cmt_err_detail)
  );

  // engines
  genvar e;
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_eng
      assign engine_busy[e] = |eng_state[e*HB_ESTATE_W+:HB_ESTATE_W];
      assign eng_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W] =
          ctx_rd_valid[e] ? ctx_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W] :
          cmt_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W];

      hb_eng u_eng (
          .clk                 (clk),
          .rst_n               (rst_sync_n),
          .eng_start           (eng_start[e]),
          .eng_resume          (eng_resume[e]),
          .eng_stop_req        (eng_stop_req[e]),
          .eng_trunc_req       (eng_trunc_req[e]),
          .eng_abort_req       (eng_abort_req[e]),
          .eng_release         (eng_release[e]),
          .eng_wr_valid        (eng_wr_valid[e]),
          .eng_wr_addr         (eng_wr_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W]),
          .eng_wr_data         (eng_wr_data[e*HB_WORD_W+:HB_WORD_W]),
          .eng_rd_valid        (eng_rd_valid[e]),
          .eng_rd_addr         (eng_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W]),
          .eng_rd_data_valid   (eng_rd_data_valid[e]),
          .eng_rd_data         (eng_rd_data[e*HB_WORD_W+:HB_WORD_W]),
          .eng_cx_wr_valid     (eng_cx_wr_valid[e]),
          .eng_cx_wr_row       (eng_cx_wr_row[e*HB_ECX_ROW_W+:HB_ECX_ROW_W]),
          .eng_cx_wr_data      (eng_cx_wr_data[e*HB_ECX_DATA_W+:HB_ECX_DATA_W]),
          .eng_cx_rd_valid     (eng_cx_rd_valid[e]),
          .eng_cx_rd_row       (eng_cx_rd_row[e*HB_ECX_ROW_W+:HB_ECX_ROW_W]),
          .eng_cx_rd_data_valid(eng_cx_rd_data_valid[e]),
          .eng_cx_rd_data      (eng_cx_rd_data[e*HB_ECX_DATA_W+:HB_ECX_DATA_W]),
          .eng_sc_wr_valid     (ctab_sc_wr_valid),
          .eng_sc_wr_copy      (ctab_sc_wr_copy),
          .eng_sc_wr_row       (ctab_sc_wr_row),
          .eng_sc_wr_word      (ctab_sc_wr_word),
          .eng_sc_wr_data      (ctab_sc_wr_data),
          .eng_state           (eng_state[e*HB_ESTATE_W+:HB_ESTATE_W]),
          .eng_win             (eng_win[e*HB_WORD_W+:HB_WORD_W]),
          .eng_iter_tick       (eng_iter_tick[e]),
          .eng_leg_tick        (eng_leg_tick[e]),
          .eng_done            (eng_done[e]),
          .eng_result          (eng_result[e*HB_RESULT_W+:HB_RESULT_W])
      );
    end
  endgenerate

endmodule
