// Code ring of the soft streams. The confidence words of a packet are staged
// in flops as they arrive and written into all code ring banks in one cycle
// once the packet is accepted, so the banks serve whole-round reads in every
// other cycle. A read is answered after a fixed latency with the round's
// codes, after the same owner check as a syndrome ring read.
module hb_ing_code (
    input wire clk,
    input wire rst_n,

    // confidence words of the packet in flight
    input wire        ing_code_s1,
    input wire [ 3:0] ing_code_word_s1,
    input wire [63:0] ing_code_data_s1,

    // accepted soft packet and its ring slot
    input wire       code_accept,
    input wire [3:0] code_accept_stream,
    input wire [3:0] code_accept_slot,

    // ring state
    input wire [127:0] cfg_epoch,
    input wire [ 31:0] cfg_class,
    input wire [ 31:0] ctab_active_m,
    input wire [255:0] st_stored,
    input wire [255:0] st_missing,

    // code reads for engine loads
    input  wire         code_rd_valid,
    output wire         code_rd_ready,
    input  wire [  3:0] code_rd_stream,
    input  wire [  7:0] code_rd_epoch,
    input  wire [  3:0] code_rd_slot,
    output wire         code_rsp_valid,
    output wire [575:0] code_rsp_data,
    output wire         code_rsp_tag_err,

    // code ring banks, one confidence word each
    output wire         coderam_en,
    output wire         coderam_we,
    output wire [  7:0] coderam_addr,
    output wire [575:0] coderam_wdata,
    input  wire [575:0] coderam_rdata
);
  `include "hb_defs.vh"
  `include "hb_ing_owner.vh"

  localparam integer CODES_PER_WORD = HB_WORD_W / HB_CODE_W;

  // staging
  reg     [HB_CODE_ROW_W-1:0] ing_stage_row;
  integer                     word;

  always @(posedge clk) begin
    for (word = 0; word < HB_CODE_BANKS; word = word + 1) begin
      if (ing_code_s1 && (ing_code_word_s1 == word[3:0])) begin
        ing_stage_row[word*HB_WORD_W+:HB_WORD_W] <= ing_code_data_s1;
      end
    end
  end

  // The write goes two cycles after the accept, and the port refuses reads in
  // the cycle between, so a read never meets the write at the banks. The next
  // packet's first confidence word lands in the stage at the earliest three
  // cycles after the accept, after the write has taken the stage.
  reg                      ing_code_wr_s2;
  reg                      ing_code_wr_s3;
  reg [HB_CODE_ADDR_W-1:0] ing_code_wr_addr_s2;
  reg [HB_CODE_ADDR_W-1:0] ing_code_wr_addr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_code_wr_s2 <= 1'b0;
      ing_code_wr_s3 <= 1'b0;
    end else begin
      ing_code_wr_s2 <= code_accept;
      ing_code_wr_s3 <= ing_code_wr_s2;
    end
  end

  always @(posedge clk) begin
    if (code_accept) begin
      ing_code_wr_addr_s2 <= {code_accept_stream, code_accept_slot};
    end
    if (ing_code_wr_s2) begin
      ing_code_wr_addr_s3 <= ing_code_wr_addr_s2;
    end
  end

  // read port
  wire code_rd_fire = code_rd_valid && code_rd_ready;

  assign code_rd_ready = !ing_code_wr_s2;

  // owner check
  wire [HB_CLASS_W-1:0] rd_class = cfg_class[code_rd_stream*HB_CLASS_W+:HB_CLASS_W];
  wire [HB_CHECK_W-1:0] rd_m = ctab_active_m[rd_class*HB_CHECK_W+:HB_CHECK_W];
  wire rd_tag_ok = hb_ing_tag_ok(st_stored, cfg_epoch, code_rd_stream, code_rd_slot, code_rd_epoch);
  wire rd_keep = rd_tag_ok && !st_missing[{code_rd_stream, code_rd_slot}];

  // Confidence words past a packet's last one are not loaded into the stage
  // and still hold another packet's codes, so they are cleared on the way out.
  wire [HB_CODE_BANKS-1:0] rd_word_used;

  genvar j;
  generate
    for (j = 0; j < HB_CODE_BANKS; j = j + 1) begin : g_used
      localparam integer FirstCheck = j * CODES_PER_WORD;
      assign rd_word_used[j] = {1'b0, rd_m} > FirstCheck[HB_CHECK_W:0];
    end
  endgenerate

  reg                      ing_code_rd_s1;
  reg [HB_CODE_ADDR_W-1:0] ing_code_rd_addr_s1;
  reg [ HB_CODE_BANKS-1:0] ing_code_rd_keep_s1;
  reg                      ing_code_rd_tag_err_s1;
  reg                      ing_code_rd_s2;
  reg [ HB_CODE_BANKS-1:0] ing_code_rd_keep_s2;
  reg                      ing_code_rd_tag_err_s2;
  reg                      ing_code_rsp_s3;
  reg [ HB_CODE_BANKS-1:0] ing_code_rsp_keep_s3;
  reg                      ing_code_rsp_tag_err_s3;
  reg [ HB_CODE_ROW_W-1:0] ing_code_rsp_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_code_rd_s1          <= 1'b0;
      ing_code_rd_addr_s1     <= {HB_CODE_ADDR_W{1'b0}};
      ing_code_rd_keep_s1     <= {HB_CODE_BANKS{1'b0}};
      ing_code_rd_tag_err_s1  <= 1'b0;
      ing_code_rd_s2          <= 1'b0;
      ing_code_rd_keep_s2     <= {HB_CODE_BANKS{1'b0}};
      ing_code_rd_tag_err_s2  <= 1'b0;
      ing_code_rsp_s3         <= 1'b0;
      ing_code_rsp_keep_s3    <= {HB_CODE_BANKS{1'b0}};
      ing_code_rsp_tag_err_s3 <= 1'b0;
    end else begin
      ing_code_rd_s1          <= code_rd_fire;
      ing_code_rd_addr_s1     <= {code_rd_stream, code_rd_slot};
      ing_code_rd_keep_s1     <= rd_word_used & {HB_CODE_BANKS{rd_keep}};
      ing_code_rd_tag_err_s1  <= !rd_tag_ok;
      ing_code_rd_s2          <= ing_code_rd_s1;
      ing_code_rd_keep_s2     <= ing_code_rd_keep_s1;
      ing_code_rd_tag_err_s2  <= ing_code_rd_tag_err_s1;
      ing_code_rsp_s3         <= ing_code_rd_s2;
      ing_code_rsp_keep_s3    <= ing_code_rd_keep_s2;
      ing_code_rsp_tag_err_s3 <= ing_code_rd_s2 && ing_code_rd_tag_err_s2;
    end
  end

  // the macro outputs go straight into flops
  always @(posedge clk) begin
    if (ing_code_rd_s2) begin
      ing_code_rsp_data_s3 <= coderam_rdata;
    end
  end

  reg     [HB_CODE_ROW_W-1:0] rsp_mask;
  integer                     bank;

  always @(*) begin
    for (bank = 0; bank < HB_CODE_BANKS; bank = bank + 1) begin
      rsp_mask[bank*HB_WORD_W+:HB_WORD_W] = {HB_WORD_W{ing_code_rsp_keep_s3[bank]}};
    end
  end

  assign code_rsp_valid   = ing_code_rsp_s3;
  assign code_rsp_data    = ing_code_rsp_data_s3 & rsp_mask;
  assign code_rsp_tag_err = ing_code_rsp_tag_err_s3;

  // bank port
  assign coderam_en    = ing_code_rd_s1 || ing_code_wr_s3;
  assign coderam_we    = ing_code_wr_s3;
  assign coderam_addr  = ing_code_wr_s3 ? ing_code_wr_addr_s3 : ing_code_rd_addr_s1;
  assign coderam_wdata = ing_stage_row;

endmodule
