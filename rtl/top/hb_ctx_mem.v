// Context banks. Six single-port 2048x64 banks hold three stream slots each.
// The load channel reads and the save channel writes, and when both want the
// same bank in one cycle a round robin pointer picks one. An access that failed
// its owner check upstream is taken at once without touching a bank, and a
// load read returns zero data with the tag error flag at the usual latency.
module hb_ctx_mem (
    input wire clk,
    input wire rst_n,

    // load channel reads
    input  wire        mem_ld_valid,
    input  wire        mem_ld_ok,
    input  wire [ 3:0] mem_ld_stream,
    input  wire [ 9:0] mem_ld_word,
    output wire        mem_ld_ready,
    output wire        mem_ld_rsp_valid,
    output wire [63:0] mem_ld_rsp_data,
    output wire        mem_ld_rsp_tag_err,

    // save channel writes
    input  wire        mem_sv_valid,
    input  wire        mem_sv_ok,
    input  wire [ 3:0] mem_sv_stream,
    input  wire [ 9:0] mem_sv_word,
    input  wire [63:0] mem_sv_data,
    output wire        mem_sv_ready,

    // bank use, for the checker
    output wire [5:0] mem_bank_en
);
  `include "hb_defs.vh"

  localparam integer WordW = 10;
  localparam integer SlotW = HB_CTX_BANK_W + HB_CTX_ADDR_W;
  localparam integer SlotStride2 = 2 * HB_CTX_SLOT_STRIDE;
  localparam [HB_CTX_ADDR_W-1:0] SlotBase1 = HB_CTX_SLOT_STRIDE[HB_CTX_ADDR_W-1:0];
  localparam [HB_CTX_ADDR_W-1:0] SlotBase2 = SlotStride2[HB_CTX_ADDR_W-1:0];

  // stream slot table: bank floor(s / 3), base 640 x (s mod 3)
  function automatic [SlotW-1:0] slot_of;
    input [HB_STREAM_W-1:0] stream;
    begin
      case (stream)
        4'd0: slot_of = {3'd0, {HB_CTX_ADDR_W{1'b0}}};
        4'd1: slot_of = {3'd0, SlotBase1};
        4'd2: slot_of = {3'd0, SlotBase2};
        4'd3: slot_of = {3'd1, {HB_CTX_ADDR_W{1'b0}}};
        4'd4: slot_of = {3'd1, SlotBase1};
        4'd5: slot_of = {3'd1, SlotBase2};
        4'd6: slot_of = {3'd2, {HB_CTX_ADDR_W{1'b0}}};
        4'd7: slot_of = {3'd2, SlotBase1};
        4'd8: slot_of = {3'd2, SlotBase2};
        4'd9: slot_of = {3'd3, {HB_CTX_ADDR_W{1'b0}}};
        4'd10: slot_of = {3'd3, SlotBase1};
        4'd11: slot_of = {3'd3, SlotBase2};
        4'd12: slot_of = {3'd4, {HB_CTX_ADDR_W{1'b0}}};
        4'd13: slot_of = {3'd4, SlotBase1};
        4'd14: slot_of = {3'd4, SlotBase2};
        default: slot_of = {3'd5, {HB_CTX_ADDR_W{1'b0}}};
      endcase
    end
  endfunction

  wire [SlotW-1:0] ld_slot = slot_of(mem_ld_stream);
  wire [SlotW-1:0] sv_slot = slot_of(mem_sv_stream);
  wire [HB_CTX_BANK_W-1:0] ld_bank = ld_slot[HB_CTX_ADDR_W+:HB_CTX_BANK_W];
  wire [HB_CTX_BANK_W-1:0] sv_bank = sv_slot[HB_CTX_ADDR_W+:HB_CTX_BANK_W];
  wire [HB_CTX_ADDR_W-1:0] ld_addr = ld_slot[HB_CTX_ADDR_W-1:0]
                                     + {{(HB_CTX_ADDR_W - WordW) {1'b0}}, mem_ld_word};
  wire [HB_CTX_ADDR_W-1:0] sv_addr = sv_slot[HB_CTX_ADDR_W-1:0]
                                     + {{(HB_CTX_ADDR_W - WordW) {1'b0}}, mem_sv_word};

  // round robin on a shared bank
  reg rr_save_first;
  wire ld_wants = mem_ld_valid && mem_ld_ok;
  wire sv_wants = mem_sv_valid && mem_sv_ok;
  wire clash = ld_wants && sv_wants && (ld_bank == sv_bank);
  wire ld_grant = ld_wants && !(clash && rr_save_first);
  wire sv_grant = sv_wants && !(clash && !rr_save_first);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_save_first <= 1'b0;
    end else if (clash) begin
      rr_save_first <= !rr_save_first;
    end
  end

  assign mem_ld_ready = !mem_ld_ok || ld_grant;
  assign mem_sv_ready = !mem_sv_ok || sv_grant;

  // banks
  wire [HB_CTX_BANKS*HB_WORD_W-1:0] bank_rdata;
  reg  [HB_CTX_BANKS*HB_WORD_W-1:0] bank_rdata_q;
  wire [          HB_CTX_BANKS-1:0] bank_en;

  generate
    genvar bank;
    for (bank = 0; bank < HB_CTX_BANKS; bank = bank + 1) begin : g_bank
      wire bank_ld = ld_grant && (ld_bank == bank);
      wire bank_sv = sv_grant && (sv_bank == bank);

      assign bank_en[bank] = bank_ld || bank_sv;

      hb_ram_1p #(
          .WORDS (HB_CTX_BANK_WORDS),
          .WIDTH (HB_WORD_W),
          .ADDR_W(HB_CTX_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_en[bank]),
          .ram_we   (bank_sv),
          .ram_addr (bank_sv ? sv_addr : ld_addr),
          .ram_wdata(mem_sv_data),
          .ram_bmask({HB_WORD_W{1'b1}}),
          .ram_rdata(bank_rdata[bank*HB_WORD_W+:HB_WORD_W])
      );
    end
  endgenerate

  // read pipeline: macro, output register, select
  reg                         rd_valid_s1;
  reg                         rd_tag_err_s1;
  reg     [HB_CTX_BANK_W-1:0] rd_bank_s1;
  reg                         rd_valid_s2;
  reg                         rd_tag_err_s2;
  reg     [HB_CTX_BANK_W-1:0] rd_bank_s2;
  integer                     slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1   <= 1'b0;
      rd_tag_err_s1 <= 1'b0;
      rd_bank_s1    <= {HB_CTX_BANK_W{1'b0}};
      rd_valid_s2   <= 1'b0;
      rd_tag_err_s2 <= 1'b0;
      rd_bank_s2    <= {HB_CTX_BANK_W{1'b0}};
    end else begin
      rd_valid_s1   <= mem_ld_valid && mem_ld_ready;
      rd_tag_err_s1 <= !mem_ld_ok;
      rd_bank_s1    <= ld_bank;
      rd_valid_s2   <= rd_valid_s1;
      rd_tag_err_s2 <= rd_tag_err_s1;
      rd_bank_s2    <= rd_bank_s1;
    end
  end

  // The 2048x64 macro gives its data 9.1 ns after the clock at the slow
  // corner, so each bank output is captured before the bank select.
  always @(posedge clk) begin
    for (slot = 0; slot < HB_CTX_BANKS; slot = slot + 1) begin
      if (rd_valid_s1 && !rd_tag_err_s1 && (rd_bank_s1 == slot[HB_CTX_BANK_W-1:0])) begin
        bank_rdata_q[slot*HB_WORD_W+:HB_WORD_W] <= bank_rdata[slot*HB_WORD_W+:HB_WORD_W];
      end
    end
  end

  assign mem_ld_rsp_valid = rd_valid_s2;
  assign mem_ld_rsp_tag_err = rd_valid_s2 && rd_tag_err_s2;
  assign mem_ld_rsp_data = rd_tag_err_s2 ? {HB_WORD_W{1'b0}} :
      bank_rdata_q[rd_bank_s2*HB_WORD_W+:HB_WORD_W];
  assign mem_bank_en = bank_en;

endmodule
