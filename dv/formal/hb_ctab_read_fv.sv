// Formal harness of hb_ctab_read over every request and every copy content
module hb_ctab_read_fv (
    input logic          clk,
    input logic          rst_n,
    input logic          tab_rd_valid,
    input logic [   3:0] tab_rd_stream,
    input logic [   2:0] tab_rd_copy,
    input logic [   7:0] tab_rd_word,
    input logic [ 127:0] ref_mask,
    input logic [  55:0] copy_leglen,
    input logic [  47:0] copy_gamma0,
    input logic [  31:0] copy_offset,
    input logic [ 287:0] copy_prior,
    input logic [ 767:0] copy_gamma,
    input logic [1151:0] copy_soft,
    input logic [  63:0] read_ram_data_s2
);

  localparam int LATENCY = 2;
  localparam int SCHED_WORDS = 144;

  logic        read_sram;
  logic        tab_rsp_valid;
  logic [63:0] tab_rsp_data;
  logic        tab_rsp_tag_err;

  hb_ctab_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .tab_rd_valid    (tab_rd_valid),
      .tab_rd_stream   (tab_rd_stream),
      .tab_rd_copy     (tab_rd_copy),
      .tab_rd_word     (tab_rd_word),
      .ref_mask        (ref_mask),
      .copy_leglen     (copy_leglen),
      .copy_gamma0     (copy_gamma0),
      .copy_offset     (copy_offset),
      .copy_prior      (copy_prior),
      .copy_gamma      (copy_gamma),
      .copy_soft       (copy_soft),
      .read_sram       (read_sram),
      .read_ram_data_s2(read_ram_data_s2),
      .tab_rsp_valid   (tab_rsp_valid),
      .tab_rsp_data    (tab_rsp_data),
      .tab_rsp_tag_err (tab_rsp_tag_err)
  );

  // Reference words of the flops, from the table word list of the
  // microarchitecture: CLS0 = four priors, offset at 36, gamma0 at 40, leg
  // length at 48; CLS1 and CLS2 = gamma entries 0..7 and 8..15, one a byte;
  // SOFT0..SOFT2 = soft entries 7w to 7w + 6, 9 bits each. Any other word
  // above the schedule rows reads 0.
  logic [63:0] copy_words[8][6];
  always_comb begin
    for (int copy = 0; copy < 8; copy++) begin
      for (int index = 0; index < 6; index++) copy_words[copy][index] = 64'd0;
      copy_words[copy][0][35:0]  = copy_prior[36*copy+:36];
      copy_words[copy][0][39:36] = copy_offset[4*copy+:4];
      copy_words[copy][0][45:40] = copy_gamma0[6*copy+:6];
      copy_words[copy][0][54:48] = copy_leglen[7*copy+:7];
      for (int entry = 0; entry < 16; entry++) begin
        copy_words[copy][1+entry/8][8*(entry%8)+:6] = copy_gamma[96*copy+6*entry+:6];
        copy_words[copy][3+entry/7][9*(entry%7)+:9] = copy_soft[144*copy+9*entry+:9];
      end
    end
  end

  logic [63:0] flop_word;
  always_comb begin
    flop_word = 64'd0;
    for (int copy = 0; copy < 8; copy++)
      for (int index = 0; index < 6; index++)
        if (int'(tab_rd_copy) == copy && int'(tab_rd_word) == SCHED_WORDS + index)
          flop_word = copy_words[copy][index];
  end

  // expected answer of each request, two cycles on
  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-1:0] tag_ok_pipe;
  logic [LATENCY-1:0] sched_pipe;
  logic [63:0] word_pipe[LATENCY];
  logic [1:0] age;

  logic tag_ok;
  logic in_sched;
  assign tag_ok   = ref_mask[{tab_rd_copy, tab_rd_stream}];
  assign in_sched = int'(tab_rd_word) < SCHED_WORDS;

  always_ff @(posedge clk) begin
    valid_pipe   <= {valid_pipe[0], tab_rd_valid && rst_n};
    tag_ok_pipe  <= {tag_ok_pipe[0], tag_ok};
    sched_pipe   <= {sched_pipe[0], in_sched};
    word_pipe[0] <= flop_word;
    word_pipe[1] <= word_pipe[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 2'd0;
    else if (age != 2'(LATENCY)) age <= age + 2'd1;
  end

`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);
`endif

  logic settled;
  assign settled = rst_n && (age == 2'(LATENCY));

  // properties, immediate form
  always_comb begin
    if (rst_n) assert (read_sram == (tab_rd_valid && tag_ok && in_sched));
  end

  always_ff @(posedge clk) begin
    if (settled) begin
      assert (tab_rsp_valid == valid_pipe[LATENCY-1]);
      if (tab_rsp_valid) begin
        assert (tab_rsp_tag_err == !tag_ok_pipe[LATENCY-1]);
        if (!tag_ok_pipe[LATENCY-1]) assert (tab_rsp_data == 64'd0);
        else if (sched_pipe[LATENCY-1]) assert (tab_rsp_data == read_ram_data_s2);
        else assert (tab_rsp_data == word_pipe[LATENCY-1]);
      end
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_latency :
  assert property (tab_rd_valid |-> ##LATENCY tab_rsp_valid);
  a_no_extra_response :
  assert property (!tab_rd_valid ##LATENCY 1'b1 |-> !tab_rsp_valid);
  a_tag_error :
  assert property (tab_rd_valid && !tag_ok |-> ##LATENCY tab_rsp_tag_err && tab_rsp_data == 64'd0);
  a_flop_word :
  assert property (tab_rd_valid && tag_ok && !in_sched |-> ##LATENCY !tab_rsp_tag_err &&
      tab_rsp_data == $past(flop_word, LATENCY));
  a_sram_word :
  assert property (tab_rd_valid && tag_ok && in_sched |-> ##LATENCY !tab_rsp_tag_err &&
      tab_rsp_data == read_ram_data_s2);
`endif

endmodule
