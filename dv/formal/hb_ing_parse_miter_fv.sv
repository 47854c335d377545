// Equivalence of a changed hb_ing_parse with the tree's, seen through the code ring
module hb_ing_parse_miter_fv (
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
    input logic [575:0] bank_other_bits,
    input logic [  7:0] track_addr,
    input logic [  9:0] track_bit
);

  localparam int ROW_W = 576;
  localparam int BANKS = 9;

  logic         ing_header_s1_gold;
  logic         ing_last_s1_gold;
  logic [  3:0] ing_stream_s1_gold;
  logic [ 15:0] ing_seq_s1_gold;
  logic         ing_write_s1_gold;
  logic [  1:0] ing_word_s1_gold;
  logic [ 63:0] ing_raw_s1_gold;
  logic [143:0] ing_raw_pkt_s1_gold;
  logic         ing_soft_s1_gold;
  logic         ing_code_s1_gold;
  logic [  3:0] ing_code_word_s1_gold;
  logic [ 63:0] ing_code_data_s1_gold;
  logic [  4:0] ing_fmt_code_s1_gold;
  logic [ 15:0] ing_fmt_detail_s1_gold;
  logic         code_rd_ready_gold;
  logic         code_rsp_valid_gold;
  logic [575:0] code_rsp_data_gold;
  logic         code_rsp_tag_err_gold;
  logic         coderam_en_gold;
  logic         coderam_we_gold;
  logic [  7:0] coderam_addr_gold;
  logic [575:0] coderam_wdata_gold;
  logic         code_accept_gold;
  logic [575:0] coderam_rdata_gold;

  logic         ing_header_s1_gate;
  logic         ing_last_s1_gate;
  logic [  3:0] ing_stream_s1_gate;
  logic [ 15:0] ing_seq_s1_gate;
  logic         ing_write_s1_gate;
  logic [  1:0] ing_word_s1_gate;
  logic [ 63:0] ing_raw_s1_gate;
  logic [143:0] ing_raw_pkt_s1_gate;
  logic         ing_soft_s1_gate;
  logic         ing_code_s1_gate;
  logic [  3:0] ing_code_word_s1_gate;
  logic [ 63:0] ing_code_data_s1_gate;
  logic [  4:0] ing_fmt_code_s1_gate;
  logic [ 15:0] ing_fmt_detail_s1_gate;
  logic         code_rd_ready_gate;
  logic         code_rsp_valid_gate;
  logic [575:0] code_rsp_data_gate;
  logic         code_rsp_tag_err_gate;
  logic         coderam_en_gate;
  logic         coderam_we_gate;
  logic [  7:0] coderam_addr_gate;
  logic [575:0] coderam_wdata_gate;
  logic         code_accept_gate;
  logic [575:0] coderam_rdata_gate;

  hb_ing_parse u_parse_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_beat_fire    (ing_beat_fire),
      .ing_beat_data    (ing_beat_data),
      .ing_beat_last    (ing_beat_last),
      .ing_beat_dest    (ing_beat_dest),
      .cfg_class        (cfg_class),
      .ctab_active_m    (ctab_active_m),
      .cfg_soft         (cfg_soft),
      .ing_header_s1    (ing_header_s1_gold),
      .ing_last_s1      (ing_last_s1_gold),
      .ing_stream_s1    (ing_stream_s1_gold),
      .ing_seq_s1       (ing_seq_s1_gold),
      .ing_write_s1     (ing_write_s1_gold),
      .ing_word_s1      (ing_word_s1_gold),
      .ing_raw_s1       (ing_raw_s1_gold),
      .ing_raw_pkt_s1   (ing_raw_pkt_s1_gold),
      .ing_soft_s1      (ing_soft_s1_gold),
      .ing_code_s1      (ing_code_s1_gold),
      .ing_code_word_s1 (ing_code_word_s1_gold),
      .ing_code_data_s1 (ing_code_data_s1_gold),
      .ing_fmt_code_s1  (ing_fmt_code_s1_gold),
      .ing_fmt_detail_s1(ing_fmt_detail_s1_gold)
  );

  hb_ing_parse_gate u_parse_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_beat_fire    (ing_beat_fire),
      .ing_beat_data    (ing_beat_data),
      .ing_beat_last    (ing_beat_last),
      .ing_beat_dest    (ing_beat_dest),
      .cfg_class        (cfg_class),
      .ctab_active_m    (ctab_active_m),
      .cfg_soft         (cfg_soft),
      .ing_header_s1    (ing_header_s1_gate),
      .ing_last_s1      (ing_last_s1_gate),
      .ing_stream_s1    (ing_stream_s1_gate),
      .ing_seq_s1       (ing_seq_s1_gate),
      .ing_write_s1     (ing_write_s1_gate),
      .ing_word_s1      (ing_word_s1_gate),
      .ing_raw_s1       (ing_raw_s1_gate),
      .ing_raw_pkt_s1   (ing_raw_pkt_s1_gate),
      .ing_soft_s1      (ing_soft_s1_gate),
      .ing_code_s1      (ing_code_s1_gate),
      .ing_code_word_s1 (ing_code_word_s1_gate),
      .ing_code_data_s1 (ing_code_data_s1_gate),
      .ing_fmt_code_s1  (ing_fmt_code_s1_gate),
      .ing_fmt_detail_s1(ing_fmt_detail_s1_gate)
  );

  // hb_ing accepts a soft packet only on its last beat and never with a
  // format error. Its other checks are left free.
  assign code_accept_gold = ing_last_s1_gold && (ing_fmt_code_s1_gold == 5'd0) && decision_ok &&
      ing_soft_s1_gold;
  assign code_accept_gate = ing_last_s1_gate && (ing_fmt_code_s1_gate == 5'd0) && decision_ok &&
      ing_soft_s1_gate;

  hb_ing_code u_code_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_code_s1       (ing_code_s1_gold),
      .ing_code_word_s1  (ing_code_word_s1_gold),
      .ing_code_data_s1  (ing_code_data_s1_gold),
      .code_accept       (code_accept_gold),
      .code_accept_stream(ing_stream_s1_gold),
      .code_accept_slot  (code_accept_slot),
      .cfg_epoch         (cfg_epoch),
      .cfg_class         (cfg_class),
      .ctab_active_m     (ctab_active_m),
      .st_stored         (st_stored),
      .st_missing        (st_missing),
      .code_rd_valid     (code_rd_valid),
      .code_rd_ready     (code_rd_ready_gold),
      .code_rd_stream    (code_rd_stream),
      .code_rd_epoch     (code_rd_epoch),
      .code_rd_slot      (code_rd_slot),
      .code_rsp_valid    (code_rsp_valid_gold),
      .code_rsp_data     (code_rsp_data_gold),
      .code_rsp_tag_err  (code_rsp_tag_err_gold),
      .coderam_en        (coderam_en_gold),
      .coderam_we        (coderam_we_gold),
      .coderam_addr      (coderam_addr_gold),
      .coderam_wdata     (coderam_wdata_gold),
      .coderam_rdata     (coderam_rdata_gold)
  );

  hb_ing_code u_code_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_code_s1       (ing_code_s1_gate),
      .ing_code_word_s1  (ing_code_word_s1_gate),
      .ing_code_data_s1  (ing_code_data_s1_gate),
      .code_accept       (code_accept_gate),
      .code_accept_stream(ing_stream_s1_gate),
      .code_accept_slot  (code_accept_slot),
      .cfg_epoch         (cfg_epoch),
      .cfg_class         (cfg_class),
      .ctab_active_m     (ctab_active_m),
      .st_stored         (st_stored),
      .st_missing        (st_missing),
      .code_rd_valid     (code_rd_valid),
      .code_rd_ready     (code_rd_ready_gate),
      .code_rd_stream    (code_rd_stream),
      .code_rd_epoch     (code_rd_epoch),
      .code_rd_slot      (code_rd_slot),
      .code_rsp_valid    (code_rsp_valid_gate),
      .code_rsp_data     (code_rsp_data_gate),
      .code_rsp_tag_err  (code_rsp_tag_err_gate),
      .coderam_en        (coderam_en_gate),
      .coderam_we        (coderam_we_gate),
      .coderam_addr      (coderam_addr_gate),
      .coderam_wdata     (coderam_wdata_gate),
      .coderam_rdata     (coderam_rdata_gate)
  );

  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);

  // One tracked bit of one tracked bank address stands for the banks of
  // each side. Every other bit reads the same on both sides.
  logic [7:0] track_addr_q;
  logic [9:0] track_bit_q;

  always_ff @(posedge clk) begin
    track_addr_q <= track_addr;
    track_bit_q  <= track_bit;
  end

  always_comb begin
    assume (track_bit < 10'(ROW_W));
    if (!formal_first) assume ((track_addr == track_addr_q) && (track_bit == track_bit_q));
  end

  logic bank_bit_gold;
  logic bank_bit_gate;
  logic bank_rd_hit;

  always_ff @(posedge clk) begin
    if (coderam_en_gold && coderam_we_gold && (coderam_addr_gold == track_addr))
      bank_bit_gold <= coderam_wdata_gold[track_bit];
    if (coderam_en_gate && coderam_we_gate && (coderam_addr_gate == track_addr))
      bank_bit_gate <= coderam_wdata_gate[track_bit];
    bank_rd_hit <= coderam_en_gold && !coderam_we_gold && (coderam_addr_gold == track_addr);
  end

  always_comb begin
    if (formal_first) assume (bank_bit_gold == bank_bit_gate);
    coderam_rdata_gold = bank_other_bits;
    coderam_rdata_gate = bank_other_bits;
    if (bank_rd_hit) begin
      coderam_rdata_gold[track_bit] = bank_bit_gold;
      coderam_rdata_gate[track_bit] = bank_bit_gate;
    end
  end

  // The register file and the code tables keep an enabled stream's check
  // count, and an enable or a reset clears the stream's ring. A read that
  // passes the owner check therefore finds a slot written since the reset,
  // with the count that its packet was parsed with. We assume this for the
  // tracked slot.
  logic       written;
  logic [7:0] written_m;
  logic       read_kept;
  logic [7:0] read_m;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written <= 1'b0;
    else if (code_accept_gold && ({ing_stream_s1_gold, code_accept_slot} == track_addr))
      written <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (code_accept_gold && ({ing_stream_s1_gold, code_accept_slot} == track_addr))
      written_m <= u_parse_gold.pkt_m;
  end

  assign read_kept = code_rd_valid && code_rd_ready_gold &&
      ({code_rd_stream, code_rd_slot} == track_addr) &&
      st_stored[{code_rd_stream, code_rd_slot}] && !st_missing[{code_rd_stream, code_rd_slot}] &&
      (cfg_epoch[code_rd_stream*8+:8] == code_rd_epoch);
  assign read_m = ctab_active_m[cfg_class[code_rd_stream*2+:2]*8+:8];

  always_comb if (rst_n && read_kept) assume (written && (read_m == written_m));

  // An accepted packet belongs to an enabled stream, whose class has a
  // committed copy, so its check count is never zero.
  always_comb if (rst_n && code_accept_gold) assume (u_parse_gold.pkt_m != 8'd0);

  // Every output that leaves the pair. The confidence words go only to the
  // code ring, so they are compared through it. The codes are read only with
  // their valid, so their data is compared only then.
  always_comb begin
    if (rst_n) begin
      a_ing_header_s1 : assert (ing_header_s1_gold == ing_header_s1_gate);
      a_ing_last_s1 : assert (ing_last_s1_gold == ing_last_s1_gate);
      a_ing_stream_s1 : assert (ing_stream_s1_gold == ing_stream_s1_gate);
      a_ing_seq_s1 : assert (ing_seq_s1_gold == ing_seq_s1_gate);
      a_ing_write_s1 : assert (ing_write_s1_gold == ing_write_s1_gate);
      a_ing_word_s1 : assert (ing_word_s1_gold == ing_word_s1_gate);
      a_ing_raw_s1 : assert (ing_raw_s1_gold == ing_raw_s1_gate);
      a_ing_raw_pkt_s1 : assert (ing_raw_pkt_s1_gold == ing_raw_pkt_s1_gate);
      a_ing_soft_s1 : assert (ing_soft_s1_gold == ing_soft_s1_gate);
      a_ing_fmt_code_s1 : assert (ing_fmt_code_s1_gold == ing_fmt_code_s1_gate);
      a_ing_fmt_detail_s1 : assert (ing_fmt_detail_s1_gold == ing_fmt_detail_s1_gate);
      a_code_rd_ready : assert (code_rd_ready_gold == code_rd_ready_gate);
      a_code_rsp_valid : assert (code_rsp_valid_gold == code_rsp_valid_gate);
      if (code_rsp_valid_gold) a_code_rsp_data : assert (code_rsp_data_gold == code_rsp_data_gate);
      a_code_rsp_tag_err : assert (code_rsp_tag_err_gold == code_rsp_tag_err_gate);
      a_coderam_en : assert (coderam_en_gold == coderam_en_gate);
      a_coderam_we : assert (coderam_we_gold == coderam_we_gate);
      a_coderam_addr : assert (coderam_addr_gold == coderam_addr_gate);
    end
  end

  // Supporting invariants for the induction. Both parsers and the control of
  // both code rings are in the same state. A stage word may differ between the
  // sides only where no accepted packet takes it: at or above the open
  // packet's check count, or ahead of the beats that packet has passed. A
  // tracked bank bit may differ only at or above the check count of the
  // packet that wrote it, and a read in flight keeps no such word.
  function automatic logic [4:0] code_beats_of(input logic [7:0] m);
    code_beats_of = {1'b0, m[7:4]} + {4'd0, (m[3:0] != 4'd0)};
  endfunction

  function automatic logic [2:0] hard_beats_of(input logic [7:0] m);
    hard_beats_of = {1'b0, m[7:6]} + {2'd0, (m[5:0] != 6'd0)};
  endfunction

  logic [BANKS-1:0] differ;
  logic [BANKS-1:0] differ_behind;
  logic [BANKS-1:0] below_write_s2;
  logic [BANKS-1:0] below_write_s3;
  logic [      7:0] open_m;
  logic [      7:0] next_word;
  logic             open_soft;
  logic [      7:0] write_m_s2;
  logic [      7:0] write_m_s3;
  logic [      7:0] write_beats_s2;
  logic             pending_s2;
  logic             pending_s3;
  logic             bank_written;
  logic [      7:0] bank_m;
  logic [      3:0] track_word;

  initial bank_written = 1'b0;

  assign track_word = track_bit[9:6];
  assign open_m = u_parse_gold.ing_pkt_m;
  assign next_word = u_parse_gold.ing_pkt_index - 8'd1;
  assign open_soft = !u_parse_gold.ing_expect_header && u_parse_gold.ing_pkt_soft &&
      (u_parse_gold.ing_pkt_index <= 8'(hard_beats_of(
      open_m
  )) + 8'(code_beats_of(
      open_m
  )));
  assign write_beats_s2 = 8'(hard_beats_of(write_m_s2)) + 8'(code_beats_of(write_m_s2));
  assign pending_s2 = u_code_gold.ing_code_wr_s2 && (u_code_gold.ing_code_wr_addr_s2 == track_addr);
  assign pending_s3 = u_code_gold.ing_code_wr_s3 && (u_code_gold.ing_code_wr_addr_s3 == track_addr);

  always_comb begin
    for (int word = 0; word < BANKS; word++) begin
      differ[word] = u_code_gold.ing_stage_row[word*64+:64] !=
          u_code_gate.ing_stage_row[word*64+:64];
      below_write_s2[word] = 5'(word) < code_beats_of(write_m_s2);
      below_write_s3[word] = 5'(word) < code_beats_of(write_m_s3);
      differ_behind[word] = open_soft && differ[word] && (5'(word) < code_beats_of(open_m)) &&
          (8'(hard_beats_of(open_m)) + 8'(word) < next_word);
    end
  end

  always_ff @(posedge clk) begin
    write_m_s2 <= u_parse_gold.pkt_m;
    write_m_s3 <= write_m_s2;
    if (pending_s3) begin
      bank_written <= 1'b1;
      bank_m       <= write_m_s3;
    end
  end

  always_comb begin
    h_parse_ing_in_valid_s1 : assert (u_parse_gold.ing_in_valid_s1 == u_parse_gate.ing_in_valid_s1);
    h_parse_ing_in_data_s1 : assert (u_parse_gold.ing_in_data_s1 == u_parse_gate.ing_in_data_s1);
    h_parse_ing_in_last_s1 : assert (u_parse_gold.ing_in_last_s1 == u_parse_gate.ing_in_last_s1);
    h_parse_ing_in_dest_s1 : assert (u_parse_gold.ing_in_dest_s1 == u_parse_gate.ing_in_dest_s1);
    h_parse_ing_expect_header :
    assert (u_parse_gold.ing_expect_header == u_parse_gate.ing_expect_header);
    h_parse_ing_pkt_stream : assert (u_parse_gold.ing_pkt_stream == u_parse_gate.ing_pkt_stream);
    h_parse_ing_pkt_m : assert (u_parse_gold.ing_pkt_m == u_parse_gate.ing_pkt_m);
    h_parse_ing_pkt_soft : assert (u_parse_gold.ing_pkt_soft == u_parse_gate.ing_pkt_soft);
    h_parse_ing_pkt_index : assert (u_parse_gold.ing_pkt_index == u_parse_gate.ing_pkt_index);
    h_parse_ing_pkt_dest_bad :
    assert (u_parse_gold.ing_pkt_dest_bad == u_parse_gate.ing_pkt_dest_bad);
    h_parse_ing_pkt_dest_first :
    assert (u_parse_gold.ing_pkt_dest_first == u_parse_gate.ing_pkt_dest_first);
    h_parse_ing_pkt_raw : assert (u_parse_gold.ing_pkt_raw == u_parse_gate.ing_pkt_raw);
    h_code_ing_code_wr_s2 : assert (u_code_gold.ing_code_wr_s2 == u_code_gate.ing_code_wr_s2);
    h_code_ing_code_wr_s3 : assert (u_code_gold.ing_code_wr_s3 == u_code_gate.ing_code_wr_s3);
    h_code_ing_code_wr_addr_s2 :
    assert (u_code_gold.ing_code_wr_addr_s2 == u_code_gate.ing_code_wr_addr_s2);
    h_code_ing_code_wr_addr_s3 :
    assert (u_code_gold.ing_code_wr_addr_s3 == u_code_gate.ing_code_wr_addr_s3);
    h_code_ing_code_rd_s1 : assert (u_code_gold.ing_code_rd_s1 == u_code_gate.ing_code_rd_s1);
    h_code_ing_code_rd_addr_s1 :
    assert (u_code_gold.ing_code_rd_addr_s1 == u_code_gate.ing_code_rd_addr_s1);
    h_code_ing_code_rd_keep_s1 :
    assert (u_code_gold.ing_code_rd_keep_s1 == u_code_gate.ing_code_rd_keep_s1);
    h_code_ing_code_rd_tag_err_s1 :
    assert (u_code_gold.ing_code_rd_tag_err_s1 == u_code_gate.ing_code_rd_tag_err_s1);
    h_code_ing_code_rd_s2 : assert (u_code_gold.ing_code_rd_s2 == u_code_gate.ing_code_rd_s2);
    h_code_ing_code_rd_keep_s2 :
    assert (u_code_gold.ing_code_rd_keep_s2 == u_code_gate.ing_code_rd_keep_s2);
    h_code_ing_code_rd_tag_err_s2 :
    assert (u_code_gold.ing_code_rd_tag_err_s2 == u_code_gate.ing_code_rd_tag_err_s2);
    h_code_ing_code_rsp_s3 : assert (u_code_gold.ing_code_rsp_s3 == u_code_gate.ing_code_rsp_s3);
    h_code_ing_code_rsp_keep_s3 :
    assert (u_code_gold.ing_code_rsp_keep_s3 == u_code_gate.ing_code_rsp_keep_s3);
    h_code_ing_code_rsp_tag_err_s3 :
    assert (u_code_gold.ing_code_rsp_tag_err_s3 == u_code_gate.ing_code_rsp_tag_err_s3);
    h_differ_ahead : assert (differ_behind == '0);
    if (u_code_gold.ing_code_wr_s2) begin
      h_accepted_same : assert ((differ & below_write_s2) == '0);
      h_after_accept :
      assert (u_parse_gold.ing_expect_header &&
          (u_parse_gold.ing_pkt_index == write_beats_s2 + 8'd1) &&
          (u_parse_gold.ing_pkt_m == write_m_s2));
    end
    if (u_code_gold.ing_code_wr_s3) h_written_same : assert ((differ & below_write_s3) == '0);
    if (pending_s2) h_written_m_s2 : assert (write_m_s2 == written_m);
    if (pending_s3) h_written_m_s3 : assert (write_m_s3 == written_m);
    if (written && !pending_s2 && !pending_s3) begin
      h_bank_m : assert (bank_written && (bank_m == written_m));
    end
    if (bank_bit_gold != bank_bit_gate) begin
      h_bank_above : assert (bank_written && (5'(track_word) >= code_beats_of(bank_m)));
    end
    if (u_code_gold.ing_code_rd_s1 && (u_code_gold.ing_code_rd_addr_s1 == track_addr) &&
        u_code_gold.ing_code_rd_keep_s1[track_word] && bank_written) begin
      h_read_s1 : assert (5'(track_word) < code_beats_of(bank_m));
    end
    if (u_code_gold.ing_code_rd_s2 && bank_rd_hit && (bank_bit_gold != bank_bit_gate)) begin
      h_read_s2 : assert (!u_code_gold.ing_code_rd_keep_s2[track_word]);
    end
  end

endmodule
