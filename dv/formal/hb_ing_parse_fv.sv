// Formal harness of the confidence words from hb_ing_parse into the code stage
module hb_ing_parse_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_beat_fire,
    input logic [ 63:0] ing_beat_data,
    input logic         ing_beat_last,
    input logic [  3:0] ing_beat_dest,
    input logic [ 31:0] cfg_class,
    input logic [ 31:0] ctab_active_m,
    input logic [ 15:0] cfg_soft,
    input logic         decision_ok,
    input logic [  3:0] code_accept_slot,
    input logic [127:0] cfg_epoch,
    input logic [255:0] st_stored,
    input logic [255:0] st_missing,
    input logic         code_rd_valid,
    input logic [  3:0] code_rd_stream,
    input logic [  7:0] code_rd_epoch,
    input logic [  3:0] code_rd_slot,
    input logic [575:0] coderam_rdata
);

  localparam int BANKS = 9;

  logic         ing_header_s1;
  logic         ing_last_s1;
  logic [  3:0] ing_stream_s1;
  logic [ 15:0] ing_seq_s1;
  logic         ing_write_s1;
  logic [  1:0] ing_word_s1;
  logic [ 63:0] ing_raw_s1;
  logic [143:0] ing_raw_pkt_s1;
  logic         ing_soft_s1;
  logic         ing_code_s1;
  logic [  3:0] ing_code_word_s1;
  logic [ 63:0] ing_code_data_s1;
  logic [  4:0] ing_fmt_code_s1;
  logic [ 15:0] ing_fmt_detail_s1;

  hb_ing_parse u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_beat_fire    (ing_beat_fire),
      .ing_beat_data    (ing_beat_data),
      .ing_beat_last    (ing_beat_last),
      .ing_beat_dest    (ing_beat_dest),
      .cfg_class        (cfg_class),
      .ctab_active_m    (ctab_active_m),
      .cfg_soft         (cfg_soft),
      .ing_header_s1    (ing_header_s1),
      .ing_last_s1      (ing_last_s1),
      .ing_stream_s1    (ing_stream_s1),
      .ing_seq_s1       (ing_seq_s1),
      .ing_write_s1     (ing_write_s1),
      .ing_word_s1      (ing_word_s1),
      .ing_raw_s1       (ing_raw_s1),
      .ing_raw_pkt_s1   (ing_raw_pkt_s1),
      .ing_soft_s1      (ing_soft_s1),
      .ing_code_s1      (ing_code_s1),
      .ing_code_word_s1 (ing_code_word_s1),
      .ing_code_data_s1 (ing_code_data_s1),
      .ing_fmt_code_s1  (ing_fmt_code_s1),
      .ing_fmt_detail_s1(ing_fmt_detail_s1)
  );

  // hb_ing accepts a packet only on its last beat and never with a format
  // error. Its other checks are left free.
  logic code_accept;

  assign code_accept = ing_last_s1 && (ing_fmt_code_s1 == 5'd0) && decision_ok && ing_soft_s1;

  logic         code_rd_ready;
  logic         code_rsp_valid;
  logic [575:0] code_rsp_data;
  logic         code_rsp_tag_err;
  logic         coderam_en;
  logic         coderam_we;
  logic [  7:0] coderam_addr;
  logic [575:0] coderam_wdata;

  hb_ing_code u_code (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_code_s1       (ing_code_s1),
      .ing_code_word_s1  (ing_code_word_s1),
      .ing_code_data_s1  (ing_code_data_s1),
      .code_accept       (code_accept),
      .code_accept_stream(ing_stream_s1),
      .code_accept_slot  (code_accept_slot),
      .cfg_epoch         (cfg_epoch),
      .cfg_class         (cfg_class),
      .ctab_active_m     (ctab_active_m),
      .st_stored         (st_stored),
      .st_missing        (st_missing),
      .code_rd_valid     (code_rd_valid),
      .code_rd_ready     (code_rd_ready),
      .code_rd_stream    (code_rd_stream),
      .code_rd_epoch     (code_rd_epoch),
      .code_rd_slot      (code_rd_slot),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data),
      .code_rsp_tag_err  (code_rsp_tag_err),
      .coderam_en        (coderam_en),
      .coderam_we        (coderam_we),
      .coderam_addr      (coderam_addr),
      .coderam_wdata     (coderam_wdata),
      .coderam_rdata     (coderam_rdata)
  );

`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);
`endif

  // beat counts of a check count
  function automatic logic [4:0] code_beats_of(input logic [7:0] m);
    code_beats_of = {1'b0, m[7:4]} + {4'd0, (m[3:0] != 4'd0)};
  endfunction

  function automatic logic [2:0] hard_beats_of(input logic [7:0] m);
    hard_beats_of = {1'b0, m[7:6]} + {2'd0, (m[5:0] != 6'd0)};
  endfunction

  // The stage takes the parser's word only on a confidence beat, so the
  // code data of any other cycle is never seen.
  logic         code_s1_q;
  logic [575:0] stage_q;

  always_ff @(posedge clk) begin
    code_s1_q <= ing_code_s1;
    stage_q   <= u_code.ing_stage_row;
  end

  // Mutant m54 replaces the mask of a word at or past the check count. On
  // a confidence beat the word is always below it.
  logic code_count_positive;

  assign code_count_positive = !u_parse.code_count[9] && (u_parse.code_count != 10'd0);

  // Mutant m52 adds confidence beats. Each one that lands on a stage word
  // marks the word stale until a real confidence beat writes it again.
  logic             in_range;
  logic             extra_beat;
  logic [BANKS-1:0] stale;
  logic [BANKS-1:0] stale_next;

  assign in_range = (u_parse.word_index >= u_parse.hard_beats) &&
      (u_parse.word_index < u_parse.data_beats);
  assign extra_beat = (u_parse.data_beat || in_range) && !ing_code_s1;

  always_comb begin
    for (int word = 0; word < BANKS; word++) begin
      stale_next[word] = stale[word];
      if (extra_beat && (ing_code_word_s1 == 4'(word))) stale_next[word] = 1'b1;
      if (ing_code_s1 && (ing_code_word_s1 == 4'(word))) stale_next[word] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale <= '0;
    else stale <= stale_next;
  end

  // check count of an accepted packet, up to its bank write
  logic [7:0] accept_m;
  logic [7:0] write_m_s2;
  logic [7:0] write_m_s3;

  assign accept_m = u_parse.pkt_m;

  always_ff @(posedge clk) begin
    write_m_s2 <= accept_m;
    write_m_s3 <= write_m_s2;
  end

  // open packet of a soft stream whose beats so far fit its length
  logic [7:0] open_m;
  logic [7:0] next_word;
  logic       open_soft;

  assign open_m = u_parse.ing_pkt_m;
  assign next_word = u_parse.ing_pkt_index - 8'd1;
  assign open_soft = !u_parse.ing_expect_header && u_parse.ing_pkt_soft &&
      (u_parse.ing_pkt_index <= 8'(hard_beats_of(
      open_m
  )) + 8'(code_beats_of(
      open_m
  )));

  // words below a check count, and stale words that the open packet has
  // already passed
  logic [BANKS-1:0] below_write_s2;
  logic [BANKS-1:0] below_write_s3;
  logic [BANKS-1:0] stale_behind;
  logic [      7:0] write_beats_s2;

  assign write_beats_s2 = 8'(hard_beats_of(write_m_s2)) + 8'(code_beats_of(write_m_s2));

  always_comb begin
    for (int word = 0; word < BANKS; word++) begin
      below_write_s2[word] = 5'(word) < code_beats_of(write_m_s2);
      below_write_s3[word] = 5'(word) < code_beats_of(write_m_s3);
      stale_behind[word] = open_soft && stale[word] && (5'(word) < code_beats_of(open_m)) &&
          (8'(hard_beats_of(open_m)) + 8'(word) < next_word);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_stage_on_code_beat : assert (code_s1_q || (u_code.ing_stage_row == stage_q));
      if (ing_code_s1) a_code_word_in_count : assert (code_count_positive);
      // the bank write carries no stale word below the packet's check count
      if (u_code.ing_code_wr_s3) a_written_fresh : assert ((stale & below_write_s3) == '0);

      // supporting invariants for the induction
      h_stale_ahead : assert (stale_behind == '0);
      if (u_code.ing_code_wr_s2) begin
        h_accepted_fresh : assert ((stale & below_write_s2) == '0);
        h_after_accept :
        assert (u_parse.ing_expect_header && (u_parse.ing_pkt_index == write_beats_s2 + 8'd1) &&
            (u_parse.ing_pkt_m == write_m_s2));
      end
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // stage, confidence word and bank write
  a_stage_only_on_code_beat :
  assert property (!ing_code_s1 |=> u_code.ing_stage_row == $past(u_code.ing_stage_row));
  a_code_word_below_count :
  assert property (ing_code_s1 |-> code_count_positive);
  a_no_stale_word_written :
  assert property (code_accept |-> ##2 (stale & below_write_s3) == '0);
`endif

endmodule
