// Load sequencers and saves of the four engines. Each engine's sequencer and
// save share its access port: a load beside a save writes only once the save
// has read what it needs. Both are clients of the shared ports and the banks
// in the parent.
module hb_ctx_engines (
    input wire clk,
    input wire rst_n,

    // dispatch
    input  wire        disp_take,
    input  wire [ 1:0] disp_engine,
    input  wire        disp_resume,
    input  wire [ 3:0] disp_stream,
    input  wire [ 7:0] disp_epoch,
    input  wire [15:0] disp_wseq,
    input  wire [63:0] disp_win0,
    output wire [ 3:0] seq_busy,

    // stream configuration
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [127:0] cfg_epoch,
    input wire [511:0] cfg_seed,
    input wire [ 15:0] cfg_soft,
    input wire [  3:0] load_abort_req,
    input wire [  3:0] eng_release,

    // ring reads
    output wire [  3:0] seq_rd_valid,
    output wire [ 15:0] seq_rd_slot,
    output wire [  7:0] seq_rd_word,
    input  wire [  3:0] seq_rd_ready,
    input  wire [  3:0] syn_rsp_client,
    input  wire [ 63:0] syn_rsp_data,
    input  wire         syn_rsp_tag_err,
    input  wire [575:0] carry_rd_data,

    // code ring reads
    output wire [  3:0] seq_code_rd_valid,
    output wire [ 15:0] seq_code_rd_slot,
    input  wire [  3:0] seq_code_rd_ready,
    input  wire [  3:0] code_rsp_client,
    input  wire [575:0] code_rsp_data,
    input  wire         code_rsp_tag_err,

    // class words
    output wire [ 3:0] seq_tab_valid,
    output wire [11:0] seq_tab_copy,
    output wire [31:0] seq_tab_word,
    input  wire [ 3:0] seq_tab_ready,
    input  wire [ 3:0] tab_rsp_client,
    input  wire [63:0] tab_rsp_data,
    input  wire        tab_rsp_tag_err,

    // bank clients, the saves first
    output wire [   7:0] unit_bid_valid,
    output wire [  95:0] unit_bid_mask,
    output wire [   7:0] unit_bid_write,
    output wire [  31:0] unit_bid_stream,
    output wire [  63:0] unit_bid_epoch,
    input  wire [   7:0] unit_grant,
    input  wire [   7:0] unit_grant_ok,
    output wire [   7:0] unit_exe_valid,
    output wire [  95:0] unit_exe_mask,
    output wire [  47:0] unit_exe_offset,
    output wire [  31:0] unit_exe_stream,
    output wire [3071:0] mem_exe_wdata,
    input  wire [ 767:0] mem_rdata,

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

    // windows in the engines
    output wire [ 15:0] seq_stream,
    output wire [ 31:0] seq_epoch,
    output wire [255:0] seq_rec_win0,
    output wire [  3:0] seq_own_clr,

    // outcome reports, the sequencers first
    output wire [ 3:0] seq_rep_valid,
    output wire [ 3:0] seq_rep_err,
    output wire [63:0] seq_rep_detail,
    output wire [ 3:0] sv_rep_valid,
    output wire [ 3:0] sv_rep_done,
    output wire [ 3:0] sv_rep_drop,
    output wire [ 3:0] sv_rep_err,
    output wire [15:0] sv_rep_stream,
    output wire [31:0] sv_rep_epoch,
    output wire [63:0] sv_rep_detail,
    input  wire [ 7:0] rep_ack,

    // state for the checker
    output wire [ 3:0] seq_restore,
    output wire [ 3:0] seq_quiet,
    output wire [ 3:0] seq_error,
    output wire [11:0] seq_dec_count,
    output wire [ 3:0] seq_dec_arrive,
    output wire [ 3:0] sv_busy
);
  `include "hb_defs.vh"

  localparam integer Engines = HB_NUM_ENGINES;
  localparam integer BankDataW = HB_CTX_BANKS * HB_WORD_W;
  localparam integer RowCountW = 3;

  wire [HB_NUM_ENGINES-1:0] eng_idle;
  wire [HB_NUM_ENGINES-1:0] eng_stopped;
  wire [HB_NUM_ENGINES-1:0] sv_port_open;
  wire [HB_NUM_ENGINES-1:0] seq_take;
  wire [Engines*HB_SEED_W-1:0] seq_rec_seed;

  genvar e;
  generate
    for (e = 0; e < Engines; e = e + 1) begin : g_engine
      wire [HB_ESTATE_W-1:0] estate = eng_state[e*HB_ESTATE_W+:HB_ESTATE_W];
      wire [HB_STREAM_W-1:0] load_stream = seq_stream[e*HB_STREAM_W+:HB_STREAM_W];
      wire [HB_EPOCH_W-1:0] load_epoch = seq_epoch[e*HB_EPOCH_W+:HB_EPOCH_W];
      wire load_gone = !cfg_enabled[load_stream] ||
          (cfg_epoch[load_stream*HB_EPOCH_W+:HB_EPOCH_W] != load_epoch);

      assign eng_idle[e] = estate == HB_ESTATE_IDLE;
      assign eng_stopped[e] = estate == HB_ESTATE_STOPPED;
      assign seq_take[e] = disp_take && (disp_engine == e);

      hb_ctx_seq u_seq (
          .clk                 (clk),
          .rst_n               (rst_n),
          .seq_take            (seq_take[e]),
          .seq_take_resume     (disp_resume),
          .seq_take_stream     (disp_stream),
          .seq_take_epoch      (disp_epoch),
          .seq_take_wseq       (disp_wseq),
          .seq_take_win0       (disp_win0),
          .seq_take_seed       (cfg_seed[disp_stream*HB_SEED_W+:HB_SEED_W]),
          .seq_take_soft       (cfg_soft[disp_stream]),
          .seq_busy            (seq_busy[e]),
          .seq_abort_req       (load_abort_req[e]),
          .seq_gone            (load_gone),
          .seq_eng_idle        (eng_idle[e]),
          .seq_eng_release     (eng_release[e]),
          .seq_port_open       (eng_idle[e] || (eng_stopped[e] && sv_port_open[e])),
          .seq_row_open        (eng_idle[e] || eng_stopped[e]),
          .seq_rd_valid        (seq_rd_valid[e]),
          .seq_rd_slot         (seq_rd_slot[e*HB_RING_W+:HB_RING_W]),
          .seq_rd_word         (seq_rd_word[e*2+:2]),
          .seq_rd_ready        (seq_rd_ready[e]),
          .seq_rsp_valid       (syn_rsp_client[e]),
          .seq_rsp_data        (syn_rsp_data),
          .seq_rsp_tag_err     (syn_rsp_tag_err),
          .seq_carry           (carry_rd_data[e*HB_MAX_CHECKS+:HB_MAX_CHECKS]),
          .seq_code_rd_valid   (seq_code_rd_valid[e]),
          .seq_code_rd_slot    (seq_code_rd_slot[e*HB_RING_W+:HB_RING_W]),
          .seq_code_rd_ready   (seq_code_rd_ready[e]),
          .seq_code_rsp_valid  (code_rsp_client[e]),
          .seq_code_rsp_data   (code_rsp_data),
          .seq_code_rsp_tag_err(code_rsp_tag_err),
          .seq_tab_valid       (seq_tab_valid[e]),
          .seq_tab_copy        (seq_tab_copy[e*HB_COPY_W+:HB_COPY_W]),
          .seq_tab_word        (seq_tab_word[e*8+:8]),
          .seq_tab_ready       (seq_tab_ready[e]),
          .seq_tab_rsp_valid   (tab_rsp_client[e]),
          .seq_tab_rsp_data    (tab_rsp_data),
          .seq_tab_rsp_tag_err (tab_rsp_tag_err),
          .seq_bid_valid       (unit_bid_valid[Engines+e]),
          .seq_bid_mask        (unit_bid_mask[(Engines+e)*HB_CTX_BANKS+:HB_CTX_BANKS]),
          .seq_grant           (unit_grant[Engines+e]),
          .seq_grant_ok        (unit_grant_ok[Engines+e]),
          .seq_exe_valid       (unit_exe_valid[Engines+e]),
          .seq_exe_mask        (unit_exe_mask[(Engines+e)*HB_CTX_BANKS+:HB_CTX_BANKS]),
          .seq_exe_offset      (unit_exe_offset[(Engines+e)*HB_CTX_OFFSET_W+:HB_CTX_OFFSET_W]),
          .mem_rdata           (mem_rdata),
          .seq_wr_valid        (eng_wr_valid[e]),
          .seq_wr_addr         (eng_wr_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W]),
          .seq_wr_data         (eng_wr_data[e*HB_WORD_W+:HB_WORD_W]),
          .seq_cx_wr_valid     (eng_cx_wr_valid[e]),
          .seq_cx_wr_row       (eng_cx_wr_row[e*HB_ECX_ROW_W+:HB_ECX_ROW_W]),
          .seq_cx_wr_data      (eng_cx_wr_data[e*HB_ECX_DATA_W+:HB_ECX_DATA_W]),
          .seq_start           (eng_start[e]),
          .seq_resume          (eng_resume[e]),
          .seq_rec_win0        (seq_rec_win0[e*HB_WORD_W+:HB_WORD_W]),
          .seq_rec_seed        (seq_rec_seed[e*HB_SEED_W+:HB_SEED_W]),
          .seq_leglen_load     (ctx_leglen_load[e]),
          .seq_leglen_next     (ctx_leglen_next[e*HB_LEGLEN_W+:HB_LEGLEN_W]),
          .seq_own_clr         (seq_own_clr[e]),
          .seq_rep_valid       (seq_rep_valid[e]),
          .seq_rep_err         (seq_rep_err[e]),
          .seq_rep_detail      (seq_rep_detail[e*HB_ERR_DETAIL_W+:HB_ERR_DETAIL_W]),
          .seq_rep_ack         (rep_ack[e]),
          .seq_stream          (seq_stream[e*HB_STREAM_W+:HB_STREAM_W]),
          .seq_epoch           (seq_epoch[e*HB_EPOCH_W+:HB_EPOCH_W]),
          .seq_restore         (seq_restore[e]),
          .seq_quiet           (seq_quiet[e]),
          .seq_error           (seq_error[e]),
          .seq_dec_count       (seq_dec_count[e*RowCountW+:RowCountW]),
          .seq_dec_arrive      (seq_dec_arrive[e])
      );

      assign unit_bid_write[Engines+e] = 1'b0;
      assign unit_bid_stream[(Engines+e)*HB_STREAM_W+:HB_STREAM_W] =
          seq_stream[e*HB_STREAM_W+:HB_STREAM_W];
      assign unit_bid_epoch[(Engines+e)*HB_EPOCH_W+:HB_EPOCH_W] =
          seq_epoch[e*HB_EPOCH_W+:HB_EPOCH_W];
      assign unit_exe_stream[(Engines+e)*HB_STREAM_W+:HB_STREAM_W] =
          seq_stream[e*HB_STREAM_W+:HB_STREAM_W];

      hb_ctx_save u_save (
          .clk                (clk),
          .rst_n              (rst_n),
          .cfg_enabled        (cfg_enabled),
          .cfg_disable_pulse  (cfg_disable_pulse),
          .cfg_epoch          (cfg_epoch),
          .sv_stopped         (eng_stopped[e]),
          .sv_rec_win0        (seq_rec_win0[e*HB_WORD_W+:HB_WORD_W]),
          .sv_rec_seed        (seq_rec_seed[e*HB_SEED_W+:HB_SEED_W]),
          .sv_eng_result      (eng_result[e*HB_RESULT_W+:HB_RESULT_W]),
          .sv_port_open       (sv_port_open[e]),
          .sv_rd_valid        (ctx_rd_valid[e]),
          .sv_rd_addr         (ctx_rd_addr[e*HB_EACC_ADDR_W+:HB_EACC_ADDR_W]),
          .sv_rd_data_valid   (eng_rd_data_valid[e]),
          .sv_rd_data         (eng_rd_data[e*HB_WORD_W+:HB_WORD_W]),
          .sv_cx_rd_valid     (eng_cx_rd_valid[e]),
          .sv_cx_rd_row       (eng_cx_rd_row[e*HB_ECX_ROW_W+:HB_ECX_ROW_W]),
          .sv_cx_rd_data_valid(eng_cx_rd_data_valid[e]),
          .sv_cx_rd_data      (eng_cx_rd_data[e*HB_ECX_DATA_W+:HB_ECX_DATA_W]),
          .sv_bid_valid       (unit_bid_valid[e]),
          .sv_bid_mask        (unit_bid_mask[e*HB_CTX_BANKS+:HB_CTX_BANKS]),
          .sv_bid_stream      (unit_bid_stream[e*HB_STREAM_W+:HB_STREAM_W]),
          .sv_grant           (unit_grant[e]),
          .sv_grant_ok        (unit_grant_ok[e]),
          .sv_exe_valid       (unit_exe_valid[e]),
          .sv_exe_mask        (unit_exe_mask[e*HB_CTX_BANKS+:HB_CTX_BANKS]),
          .sv_exe_offset      (unit_exe_offset[e*HB_CTX_OFFSET_W+:HB_CTX_OFFSET_W]),
          .sv_exe_stream      (unit_exe_stream[e*HB_STREAM_W+:HB_STREAM_W]),
          .sv_exe_wdata       (mem_exe_wdata[e*BankDataW+:BankDataW]),
          .sv_rep_valid       (sv_rep_valid[e]),
          .sv_rep_done        (sv_rep_done[e]),
          .sv_rep_drop        (sv_rep_drop[e]),
          .sv_rep_err         (sv_rep_err[e]),
          .sv_rep_stream      (sv_rep_stream[e*HB_STREAM_W+:HB_STREAM_W]),
          .sv_rep_epoch       (sv_rep_epoch[e*HB_EPOCH_W+:HB_EPOCH_W]),
          .sv_rep_detail      (sv_rep_detail[e*HB_ERR_DETAIL_W+:HB_ERR_DETAIL_W]),
          .sv_rep_ack         (rep_ack[Engines+e]),
          .sv_busy            (sv_busy[e])
      );

      assign unit_bid_write[e] = 1'b1;
      assign unit_bid_epoch[e*HB_EPOCH_W+:HB_EPOCH_W] = sv_rep_epoch[e*HB_EPOCH_W+:HB_EPOCH_W];
    end
  endgenerate

endmodule
