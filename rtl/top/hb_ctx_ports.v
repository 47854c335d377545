// Shared read ports of the context manager: the syndrome ring, taken by the
// four load sequencers round robin with the engine-less commit ahead of them,
// the code ring of soft windows and the code-table port of the sequencers'
// class words, both round robin. Each answer is routed back to its
// requester. The carry store sits here too, since the sequencers and the
// commit read it beside their ring words.
module hb_ctx_ports (
    input wire clk,
    input wire rst_n,

    // stream lifetime
    input wire [ 15:0] cfg_enable_pulse,
    input wire [127:0] cfg_epoch,

    // windows of the sequencers
    input wire [15:0] seq_stream,
    input wire [31:0] seq_epoch,

    // ring reads of the sequencers
    input  wire [ 3:0] seq_rd_valid,
    input  wire [15:0] seq_rd_slot,
    input  wire [ 7:0] seq_rd_word,
    output wire [ 3:0] seq_rd_ready,

    // ring reads of the engine-less commit
    input  wire       tr_rd_valid,
    input  wire [3:0] tr_stream,
    input  wire [7:0] tr_epoch,
    input  wire [3:0] tr_rd_slot,
    input  wire [1:0] tr_rd_word,
    output wire       tr_rd_ready,

    // syndrome ring
    output wire       syn_rd_valid,
    input  wire       syn_rd_ready,
    output wire [3:0] syn_rd_stream,
    output wire [7:0] syn_rd_epoch,
    output wire [3:0] syn_rd_slot,
    output wire [1:0] syn_rd_word,
    input  wire       syn_rsp_valid,
    output wire [4:0] syn_rsp_client,
    output wire       syn_overrun,

    // code ring reads of the sequencers
    input  wire [ 3:0] seq_code_rd_valid,
    input  wire [15:0] seq_code_rd_slot,
    output wire [ 3:0] seq_code_rd_ready,

    // code ring
    output wire       code_rd_valid,
    input  wire       code_rd_ready,
    output wire [3:0] code_rd_stream,
    output wire [7:0] code_rd_epoch,
    output wire [3:0] code_rd_slot,
    input  wire       code_rsp_valid,
    output wire [3:0] code_rsp_client,
    output wire       code_overrun,

    // class words of the sequencers
    input  wire [ 3:0] seq_tab_valid,
    input  wire [11:0] seq_tab_copy,
    input  wire [31:0] seq_tab_word,
    output wire [ 3:0] seq_tab_ready,

    // code tables
    output wire       tab_rd_valid,
    input  wire       tab_rd_ready,
    output wire [3:0] tab_rd_stream,
    output wire [2:0] tab_rd_copy,
    output wire [7:0] tab_rd_word,
    input  wire       tab_rsp_valid,
    output wire [3:0] tab_rsp_client,
    output wire       tab_overrun,

    // carry writes and folds
    input wire         carry_wr_valid,
    input wire [  3:0] carry_wr_stream,
    input wire [  7:0] carry_wr_epoch,
    input wire [143:0] carry_wr_data,
    input wire         tr_fold_valid,
    input wire [143:0] tr_fold_data,

    // carry reads, the commit's last
    input  wire [  3:0] trunc_stream,
    output wire [719:0] carry_rd_data
);
  `include "hb_defs.vh"

  localparam integer Engines = HB_NUM_ENGINES;
  localparam integer SynPayloadW = HB_STREAM_W + HB_EPOCH_W + HB_RING_W + 2;
  localparam integer TabPayloadW = HB_STREAM_W + HB_COPY_W + 8;
  localparam integer CodePayloadW = HB_STREAM_W + HB_EPOCH_W + HB_RING_W;

  wire [           HB_NUM_ENGINES:0] syn_req_valid;
  wire [(Engines+1)*SynPayloadW-1:0] syn_req_payload;
  wire [           HB_NUM_ENGINES:0] syn_req_ready;
  wire [    Engines*TabPayloadW-1:0] tab_req_payload;
  wire [   Engines*CodePayloadW-1:0] code_req_payload;
  wire [            TabPayloadW-1:0] tab_payload;

  // request payloads
  genvar e;
  generate
    for (e = 0; e < Engines; e = e + 1) begin : g_engine
      assign syn_req_payload[e*SynPayloadW+:SynPayloadW] = {
        seq_stream[e*HB_STREAM_W+:HB_STREAM_W],
        seq_epoch[e*HB_EPOCH_W+:HB_EPOCH_W],
        seq_rd_slot[e*HB_RING_W+:HB_RING_W],
        seq_rd_word[e*2+:2]
      };
      assign code_req_payload[e*CodePayloadW+:CodePayloadW] = {
        seq_stream[e*HB_STREAM_W+:HB_STREAM_W],
        seq_epoch[e*HB_EPOCH_W+:HB_EPOCH_W],
        seq_code_rd_slot[e*HB_RING_W+:HB_RING_W]
      };
      assign tab_req_payload[e*TabPayloadW+:TabPayloadW] = {
        seq_stream[e*HB_STREAM_W+:HB_STREAM_W],
        seq_tab_copy[e*HB_COPY_W+:HB_COPY_W],
        seq_tab_word[e*8+:8]
      };
    end
  endgenerate

  // syndrome ring, engine-less commit first
  assign syn_req_valid = {tr_rd_valid, seq_rd_valid};
  assign syn_req_payload[Engines*SynPayloadW+:SynPayloadW] = {
    tr_stream, tr_epoch, tr_rd_slot, tr_rd_word
  };
  assign seq_rd_ready = syn_req_ready[Engines-1:0];
  assign tr_rd_ready = syn_req_ready[Engines];

  hb_ctx_portarb #(
      .CLIENTS   (Engines + 1),
      .CLIENT_W  (3),
      .PAYLOAD_W (SynPayloadW),
      .FIRST_LAST(1),
      .DEPTH     (4),
      .DEPTH_W   (2)
  ) u_synarb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req_valid  (syn_req_valid),
      .arb_req_payload(syn_req_payload),
      .arb_req_ready  (syn_req_ready),
      .arb_out_valid  (syn_rd_valid),
      .arb_out_payload({syn_rd_stream, syn_rd_epoch, syn_rd_slot, syn_rd_word}),
      .arb_out_ready  (syn_rd_ready),
      .arb_rsp_valid  (syn_rsp_valid),
      .arb_rsp_client (syn_rsp_client),
      .arb_overrun    (syn_overrun)
  );

  // code ring of soft windows
  hb_ctx_portarb #(
      .CLIENTS   (Engines),
      .CLIENT_W  (2),
      .PAYLOAD_W (CodePayloadW),
      .FIRST_LAST(0),
      .DEPTH     (4),
      .DEPTH_W   (2)
  ) u_codearb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req_valid  (seq_code_rd_valid),
      .arb_req_payload(code_req_payload),
      .arb_req_ready  (seq_code_rd_ready),
      .arb_out_valid  (code_rd_valid),
      .arb_out_payload({code_rd_stream, code_rd_epoch, code_rd_slot}),
      .arb_out_ready  (code_rd_ready),
      .arb_rsp_valid  (code_rsp_valid),
      .arb_rsp_client (code_rsp_client),
      .arb_overrun    (code_overrun)
  );

  // code table class words
  hb_ctx_portarb #(
      .CLIENTS   (Engines),
      .CLIENT_W  (2),
      .PAYLOAD_W (TabPayloadW),
      .FIRST_LAST(0),
      .DEPTH     (8),
      .DEPTH_W   (3)
  ) u_tabarb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req_valid  (seq_tab_valid),
      .arb_req_payload(tab_req_payload),
      .arb_req_ready  (seq_tab_ready),
      .arb_out_valid  (tab_rd_valid),
      .arb_out_payload(tab_payload),
      .arb_out_ready  (tab_rd_ready),
      .arb_rsp_valid  (tab_rsp_valid),
      .arb_rsp_client (tab_rsp_client),
      .arb_overrun    (tab_overrun)
  );

  assign {tab_rd_stream, tab_rd_copy, tab_rd_word} = tab_payload;

  // carry store
  hb_ctx_carry u_carry (
      .clk              (clk),
      .cfg_enable_pulse (cfg_enable_pulse),
      .cfg_epoch        (cfg_epoch),
      .carry_wr_valid   (carry_wr_valid),
      .carry_wr_stream  (carry_wr_stream),
      .carry_wr_epoch   (carry_wr_epoch),
      .carry_wr_data    (carry_wr_data),
      .carry_fold_valid (tr_fold_valid),
      .carry_fold_stream(tr_stream),
      .carry_fold_epoch (tr_epoch),
      .carry_fold_data  (tr_fold_data),
      .carry_rd_stream  ({trunc_stream, seq_stream}),
      .carry_rd_data    (carry_rd_data)
  );

endmodule
