// Table reads of the context manager's loads. A read of a referencing
// stream's copy returns a schedule word from the shared SRAM read register, or
// a class or soft prior word built from the copy's flops, exactly two cycles
// after the request. A read of any other copy returns zero with a tag error.
module hb_ctab_read (
    input wire clk,
    input wire rst_n,

    // requests
    input wire       tab_rd_valid,
    input wire [3:0] tab_rd_stream,
    input wire [2:0] tab_rd_copy,
    input wire [7:0] tab_rd_word,

    // copies and their references
    input wire [ 127:0] ref_mask,
    input wire [  55:0] copy_leglen,
    input wire [  47:0] copy_gamma0,
    input wire [  31:0] copy_offset,
    input wire [ 287:0] copy_prior,
    input wire [ 767:0] copy_gamma,
    input wire [1151:0] copy_soft,

    // schedule words from the SRAM, which this read takes first
    output wire        read_sram,
    input  wire [63:0] read_ram_data_s2,

    // responses
    output wire        tab_rsp_valid,
    output wire [63:0] tab_rsp_data,
    output wire        tab_rsp_tag_err
);
  `include "hb_defs.vh"

  localparam integer LEGLEN_W = HB_LEGLEN_W;
  localparam integer PRIORS_W = HB_NUM_TYPES * HB_PRIOR_W;
  localparam integer GAMMAS_W = HB_GAMMA_ENTRIES * HB_GAMMA_W;
  localparam integer SOFT_WORDS = HB_SOFT_WORDS;
  localparam integer SOFT_ENTRIES = HB_SOFT_ENTRIES;
  localparam integer SOFT_PER_WORD = HB_SOFT_PER_WORD;
  localparam integer SOFT_TABLE_W = SOFT_ENTRIES * HB_PRIOR_W;
  localparam integer TABLE_WORD_LIMIT = HB_CTAB_SOFT_WORD + SOFT_WORDS;
  localparam [7:0] CLS_WORD_FIRST = HB_CTAB_CLS_WORD[7:0];
  localparam [7:0] TABLE_WORD_END = TABLE_WORD_LIMIT[7:0];
  // word 144 + i for i = 0..5, found from the low bits because 144 is a multiple of 8
  localparam [2:0] WORD_CLS0 = 3'd0;
  localparam [2:0] WORD_CLS1 = 3'd1;
  localparam [2:0] WORD_CLS2 = 3'd2;
  localparam integer SOFT_OFFSET = HB_CTAB_SOFT_WORD - HB_CTAB_CLS_WORD;
  localparam [2:0] WORD_SOFT0 = SOFT_OFFSET[2:0];
  localparam [2:0] WORD_SOFT1 = WORD_SOFT0 + 3'd1;
  localparam [2:0] WORD_SOFT2 = WORD_SOFT0 + 3'd2;

  wire                       tab_tag_ok = ref_mask[{tab_rd_copy, tab_rd_stream}];
  wire                       tab_in_sched = (tab_rd_word < CLS_WORD_FIRST);
  wire                       tab_in_cls = !tab_in_sched && (tab_rd_word < TABLE_WORD_END);
  wire                       tab_sram_read = tab_rd_valid && tab_tag_ok && tab_in_sched;
  // The copy is picked once, ahead of the word packing, so that each field
  // takes one 8-way select rather than a shifter per entry.
  reg     [    LEGLEN_W-1:0] sel_leglen;
  reg     [  HB_GAMMA_W-1:0] sel_gamma0;
  reg     [ HB_OFFSET_W-1:0] sel_offset;
  reg     [    PRIORS_W-1:0] sel_prior;
  reg     [    GAMMAS_W-1:0] sel_gamma;
  reg     [SOFT_TABLE_W-1:0] sel_soft;
  integer                    sel_copy;
  always @(*) begin
    sel_leglen = {LEGLEN_W{1'b0}};
    sel_gamma0 = {HB_GAMMA_W{1'b0}};
    sel_offset = {HB_OFFSET_W{1'b0}};
    sel_prior  = {PRIORS_W{1'b0}};
    sel_gamma  = {GAMMAS_W{1'b0}};
    sel_soft   = {SOFT_TABLE_W{1'b0}};
    for (sel_copy = 0; sel_copy < HB_NUM_COPIES; sel_copy = sel_copy + 1) begin
      if (tab_rd_copy == sel_copy[HB_COPY_W-1:0]) begin
        sel_leglen = copy_leglen[LEGLEN_W*sel_copy+:LEGLEN_W];
        sel_gamma0 = copy_gamma0[HB_GAMMA_W*sel_copy+:HB_GAMMA_W];
        sel_offset = copy_offset[HB_OFFSET_W*sel_copy+:HB_OFFSET_W];
        sel_prior  = copy_prior[PRIORS_W*sel_copy+:PRIORS_W];
        sel_gamma  = copy_gamma[GAMMAS_W*sel_copy+:GAMMAS_W];
        sel_soft   = copy_soft[SOFT_TABLE_W*sel_copy+:SOFT_TABLE_W];
      end
    end
  end

  wire [HB_WORD_W-1:0] cls0_word = {
    {(HB_WORD_W - HB_CLS0_LEGLEN_LSB - LEGLEN_W) {1'b0}},
    sel_leglen,
    {(HB_CLS0_LEGLEN_LSB - HB_CLS0_GAMMA0_LSB - HB_GAMMA_W) {1'b0}},
    sel_gamma0,
    sel_offset,
    sel_prior
  };

  // gamma entries 0 to 7 and 8 to 15, one a byte
  reg [HB_WORD_W-1:0] cls1_word;
  reg [HB_WORD_W-1:0] cls2_word;
  integer cls_entry;
  always @(*) begin
    cls1_word = {HB_WORD_W{1'b0}};
    cls2_word = {HB_WORD_W{1'b0}};
    for (cls_entry = 0; cls_entry < HB_GAMMA_ENTRIES / 2; cls_entry = cls_entry + 1) begin
      cls1_word[8*cls_entry+:HB_GAMMA_W] = sel_gamma[HB_GAMMA_W*cls_entry+:HB_GAMMA_W];
      cls2_word[8*cls_entry+:HB_GAMMA_W] =
          sel_gamma[HB_GAMMA_W*(cls_entry+HB_GAMMA_ENTRIES/2)+:HB_GAMMA_W];
    end
  end

  // soft prior words, seven entries to a word
  reg [SOFT_WORDS*HB_WORD_W-1:0] soft_words;
  integer soft_word, soft_slot;
  always @(*) begin
    soft_words = {(SOFT_WORDS * HB_WORD_W) {1'b0}};
    for (soft_word = 0; soft_word < SOFT_WORDS; soft_word = soft_word + 1) begin
      for (soft_slot = 0; soft_slot < SOFT_PER_WORD; soft_slot = soft_slot + 1) begin
        if (SOFT_PER_WORD * soft_word + soft_slot < SOFT_ENTRIES) begin
          soft_words[HB_WORD_W*soft_word+HB_PRIOR_W*soft_slot+:HB_PRIOR_W] =
              sel_soft[HB_PRIOR_W*(SOFT_PER_WORD*soft_word+soft_slot)+:HB_PRIOR_W];
        end
      end
    end
  end

  reg [HB_WORD_W-1:0] tab_cls_word;
  always @(*) begin
    case (tab_rd_word[2:0])
      WORD_CLS0: tab_cls_word = cls0_word;
      WORD_CLS1: tab_cls_word = cls1_word;
      WORD_CLS2: tab_cls_word = cls2_word;
      WORD_SOFT0: tab_cls_word = soft_words[0+:HB_WORD_W];
      WORD_SOFT1: tab_cls_word = soft_words[HB_WORD_W+:HB_WORD_W];
      WORD_SOFT2: tab_cls_word = soft_words[2*HB_WORD_W+:HB_WORD_W];
      default: tab_cls_word = {HB_WORD_W{1'b0}};
    endcase
    if (!tab_in_cls || !tab_tag_ok) tab_cls_word = {HB_WORD_W{1'b0}};
  end

  reg                 tab_valid_s1;
  reg                 tab_tag_err_s1;
  reg                 tab_from_ram_s1;
  reg [HB_WORD_W-1:0] tab_cls_s1;
  reg                 tab_valid_s2;
  reg                 tab_tag_err_s2;
  reg                 tab_from_ram_s2;
  reg [HB_WORD_W-1:0] tab_cls_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_s1    <= 1'b0;
      tab_tag_err_s1  <= 1'b0;
      tab_from_ram_s1 <= 1'b0;
      tab_cls_s1      <= {HB_WORD_W{1'b0}};
      tab_valid_s2    <= 1'b0;
      tab_tag_err_s2  <= 1'b0;
      tab_from_ram_s2 <= 1'b0;
      tab_cls_s2      <= {HB_WORD_W{1'b0}};
    end else begin
      tab_valid_s1 <= tab_rd_valid;
      tab_valid_s2 <= tab_valid_s1;
      if (tab_rd_valid) begin
        tab_tag_err_s1  <= !tab_tag_ok;
        tab_from_ram_s1 <= tab_sram_read;
        tab_cls_s1      <= tab_cls_word;
      end
      if (tab_valid_s1) begin
        tab_tag_err_s2  <= tab_tag_err_s1;
        tab_from_ram_s2 <= tab_from_ram_s1;
        tab_cls_s2      <= tab_cls_s1;
      end
    end
  end

  assign read_sram       = tab_sram_read;
  assign tab_rsp_valid   = tab_valid_s2;
  assign tab_rsp_tag_err = tab_tag_err_s2;
  assign tab_rsp_data    = tab_from_ram_s2 ? read_ram_data_s2 : tab_cls_s2;

endmodule
