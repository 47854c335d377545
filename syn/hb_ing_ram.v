// Syndrome ingest with its SRAM, one layout block of make pnr
module hb_ing_ram (
    input wire clk,
    input wire rst_n,

    // syndrome input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire [ 3:0] s_axis_tdest,

    // stream configuration
    input wire         ing_ready_en,
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [ 31:0] ctab_active_m,

    // stream halt on a tag or integrity error
    input  wire [15:0] halt_set,
    output wire [15:0] ing_halted,

    // window ready
    output wire        win_valid,
    output wire [ 3:0] win_stream,
    output wire [15:0] win_wseq,
    output wire [ 7:0] win_erase,
    output wire [ 2:0] win_lag,

    // ring release after commit
    input wire       release_valid,
    input wire [3:0] release_stream,
    input wire [7:0] release_epoch,

    // syndrome reads for engine loads
    input  wire        syn_rd_valid,
    output wire        syn_rd_ready,
    input  wire [ 3:0] syn_rd_stream,
    input  wire [ 7:0] syn_rd_epoch,
    input  wire [ 3:0] syn_rd_slot,
    input  wire [ 1:0] syn_rd_word,
    output wire        syn_rsp_valid,
    output wire [63:0] syn_rsp_data,
    output wire        syn_rsp_tag_err,

    // events and errors
    output wire        ing_drop,
    output wire        ing_sync_lost,
    output wire        ing_err_valid,
    output wire [ 4:0] ing_err_code,
    output wire [ 3:0] ing_err_stream,
    output wire [15:0] ing_err_detail
);
  `include "hb_defs.vh"

  localparam integer SynRamWords = 1024;

  wire                      synram_en;
  wire                      synram_we;
  wire [ HB_SYN_ADDR_W-1:0] synram_addr;
  wire [     HB_WORD_W-1:0] synram_wdata;
  wire [     HB_WORD_W-1:0] synram_rdata;

  // The block carries no code ring, so every stream stays in hard mode and the
  // code port is idle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      code_rd_ready;
  wire                      code_rsp_valid;
  wire [ HB_CODE_ROW_W-1:0] code_rsp_data;
  wire                      code_rsp_tag_err;
  wire                      coderam_en;
  wire                      coderam_we;
  wire [HB_CODE_ADDR_W-1:0] coderam_addr;
  wire [ HB_CODE_ROW_W-1:0] coderam_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  hb_ing u_ing (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .ing_ready_en    (ing_ready_en),
      .cfg_enabled     (cfg_enabled),
      .cfg_enable_pulse(cfg_enable_pulse),
      .cfg_epoch       (cfg_epoch),
      .cfg_class       (cfg_class),
      .ctab_active_m   (ctab_active_m),
      .cfg_soft        ({HB_NUM_STREAMS{1'b0}}),
      .halt_set        (halt_set),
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
      .ing_drop        (ing_drop),
      .ing_sync_lost   (ing_sync_lost),
      .ing_err_valid   (ing_err_valid),
      .ing_err_code    (ing_err_code),
      .ing_err_stream  (ing_err_stream),
      .ing_err_detail  (ing_err_detail),
      .synram_en       (synram_en),
      .synram_we       (synram_we),
      .synram_addr     (synram_addr),
      .synram_wdata    (synram_wdata),
      .synram_rdata    (synram_rdata),
      .code_rd_valid   (1'b0),
      .code_rd_ready   (code_rd_ready),
      .code_rd_stream  ({HB_STREAM_W{1'b0}}),
      .code_rd_epoch   ({HB_EPOCH_W{1'b0}}),
      .code_rd_slot    ({HB_RING_W{1'b0}}),
      .code_rsp_valid  (code_rsp_valid),
      .code_rsp_data   (code_rsp_data),
      .code_rsp_tag_err(code_rsp_tag_err),
      .coderam_en      (coderam_en),
      .coderam_we      (coderam_we),
      .coderam_addr    (coderam_addr),
      .coderam_wdata   (coderam_wdata),
      .coderam_rdata   ({HB_CODE_ROW_W{1'b0}})
  );

  hb_ram_1p #(
      .WORDS (SynRamWords),
      .WIDTH (HB_WORD_W),
      .ADDR_W(HB_SYN_ADDR_W)
  ) u_synram (
      .clk      (clk),
      .ram_en   (synram_en),
      .ram_we   (synram_we),
      .ram_addr (synram_addr),
      .ram_wdata(synram_wdata),
      .ram_bmask({HB_WORD_W{1'b1}}),
      .ram_rdata(synram_rdata)
  );

endmodule
