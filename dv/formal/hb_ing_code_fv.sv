// Formal harness of hb_ing_code
module hb_ing_code_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_code_s1,
    input logic [  3:0] ing_code_word_s1,
    input logic [ 63:0] ing_code_data_s1,
    input logic         code_accept,
    input logic [  3:0] code_accept_stream,
    input logic [  3:0] code_accept_slot,
    input logic [127:0] cfg_epoch,
    input logic [ 31:0] cfg_class,
    input logic [ 31:0] ctab_active_m,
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

  localparam int LAT = 3;
  localparam int ROW_W = 576;

  logic         code_rd_ready;
  logic         code_rsp_valid;
  logic [575:0] code_rsp_data;
  logic         code_rsp_tag_err;
  logic         coderam_en;
  logic         coderam_we;
  logic [  7:0] coderam_addr;
  logic [575:0] coderam_wdata;
  logic [575:0] coderam_rdata;

  hb_ing_code u_code (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_code_s1       (ing_code_s1),
      .ing_code_word_s1  (ing_code_word_s1),
      .ing_code_data_s1  (ing_code_data_s1),
      .code_accept       (code_accept),
      .code_accept_stream(code_accept_stream),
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

  // What the parser guarantees: soft packets are at least 3 beats, so accepts
  // are 3 or more cycles apart, and the next packet's first confidence word
  // comes 3 or more cycles after an accept.
  logic [1:0] since_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_accept <= 2'd3;
    else if (code_accept) since_accept <= 2'd0;
    else if (since_accept != 2'd3) since_accept <= since_accept + 2'd1;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n && (since_accept < 2'd2)) assume (!code_accept && !ing_code_s1);
    if (ing_code_s1) assume (ing_code_word_s1 < 4'd9);
  end
`endif

  // One tracked bit of one tracked bank address stands for the banks. Every
  // other bit reads as anything.
  logic [7:0] track_addr_q;
  logic [9:0] track_bit_q;

  always_ff @(posedge clk) begin
    track_addr_q <= track_addr;
    track_bit_q  <= track_bit;
  end

`ifdef FORMAL
  always_comb begin
    assume (track_bit < 10'(ROW_W));
    if (!formal_first) assume ((track_addr == track_addr_q) && (track_bit == track_bit_q));
  end
`endif

  logic [3:0] track_word;
  logic [5:0] track_pos;

  assign track_word = track_bit[9:6];
  assign track_pos  = track_bit[5:0];

  logic bank_bit;
  logic bank_rd_hit;

  always_ff @(posedge clk) begin
    if (coderam_en && coderam_we && (coderam_addr == track_addr))
      bank_bit <= coderam_wdata[track_bit];
    bank_rd_hit <= coderam_en && !coderam_we && (coderam_addr == track_addr);
  end

  always_comb begin
    coderam_rdata = bank_other_bits;
    if (bank_rd_hit) coderam_rdata[track_bit] = bank_bit;
  end

  // The tracked bit as the input gave it. The stage starts unknown, so the
  // slot's bit is known only once the input has given the tracked word. A
  // code word in the accept cycle is the packet's last one.
  logic word_in;
  logic stage_bit;
  logic stage_known;
  logic accept_bit;
  logic accept_known;
  logic accept_hit;
  logic expect_bit;
  logic expect_valid;

  assign word_in = ing_code_s1 && (ing_code_word_s1 == track_word);
  assign accept_bit = word_in ? ing_code_data_s1[track_pos] : stage_bit;
  assign accept_known = word_in || stage_known;
  assign accept_hit = code_accept && ({code_accept_stream, code_accept_slot} == track_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_known  <= 1'b0;
      expect_valid <= 1'b0;
    end else begin
      if (word_in) stage_known <= 1'b1;
      if (accept_hit) expect_valid <= accept_known;
    end
  end

  always_ff @(posedge clk) begin
    if (word_in) stage_bit <= ing_code_data_s1[track_pos];
    if (accept_hit) expect_bit <= accept_bit;
  end

  // request as seen at the port
  logic       fire;
  logic       tag_ok;
  logic       word_used;
  logic [7:0] rd_m;

  assign fire = code_rd_valid && code_rd_ready;
  assign tag_ok = st_stored[{code_rd_stream, code_rd_slot}] &&
      (cfg_epoch[code_rd_stream*8+:8] == code_rd_epoch);
  assign rd_m = ctab_active_m[cfg_class[code_rd_stream*2+:2]*8+:8];
  assign word_used = {1'b0, rd_m} > {1'b0, track_word, 4'd0};

  logic [LAT-1:0] fire_pipe;
  logic [LAT-1:0] tag_ok_pipe;
  logic [LAT-1:0] track_pipe;
  logic [LAT-1:0] keep_pipe;
  logic [LAT-1:0] expect_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_pipe <= '0;
    end else begin
      fire_pipe <= {fire_pipe[LAT-2:0], fire};
    end
  end

  always_ff @(posedge clk) begin
    tag_ok_pipe <= {tag_ok_pipe[LAT-2:0], tag_ok};
    track_pipe <= {
      track_pipe[LAT-2:0], expect_valid && ({code_rd_stream, code_rd_slot} == track_addr)
    };
    keep_pipe <= {
      keep_pipe[LAT-2:0], tag_ok && !st_missing[{code_rd_stream, code_rd_slot}] && word_used
    };
    expect_pipe <= {expect_pipe[LAT-2:0], expect_bit};
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // fixed latency, both ways
      a_latency : assert (code_rsp_valid == fire_pipe[LAT-1]);
      // tag error exactly when the owner check failed at the request
      a_tag_rule : assert (code_rsp_tag_err == (fire_pipe[LAT-1] && !tag_ok_pipe[LAT-1]));
      a_tag_err_zero : assert (!code_rsp_tag_err || (code_rsp_data == '0));
      // a read never meets a write at the banks
      a_bank_exclusive : assert (!(coderam_en && coderam_we && fire_pipe[0]));
      // a kept bit is the last one the input gave for the slot, any other is zero
      if (code_rsp_valid && !keep_pipe[LAT-1]) begin
        a_cleared : assert (!code_rsp_data[track_bit]);
      end
      if (code_rsp_valid && keep_pipe[LAT-1] && track_pipe[LAT-1]) begin
        a_data : assert (code_rsp_data[track_bit] == expect_pipe[LAT-1]);
      end
    end
  end

  // Supporting invariants for the induction: the stage and the tracked bank bit
  // agree with the input's bit, with a write of the tracked slot on its way
  // carrying it too.
  logic pending_s2;
  logic pending_s3;

  assign pending_s2 = u_code.ing_code_wr_s2 && (u_code.ing_code_wr_addr_s2 == track_addr);
  assign pending_s3 = u_code.ing_code_wr_s3 && (u_code.ing_code_wr_addr_s3 == track_addr);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (stage_known) h_stage : assert (u_code.ing_stage_row[track_bit] == stage_bit);
      if (expect_valid && (pending_s2 || pending_s3)) begin
        h_pending : assert (u_code.ing_stage_row[track_bit] == expect_bit);
      end
      if (expect_valid && !pending_s2 && !pending_s3) h_bank : assert (bank_bit == expect_bit);
      h_write_s2 : assert (u_code.ing_code_wr_s2 == (since_accept == 2'd0));
      h_write_s3 : assert (u_code.ing_code_wr_s3 == (since_accept == 2'd1));
    end
  end

  // the port refuses only the cycle after an accept
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_ready : assert (code_rd_ready == (since_accept != 2'd0));
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic keep_now;

  assign keep_now = tag_ok && !st_missing[{code_rd_stream, code_rd_slot}] && word_used;

  m_accept_spacing :
  assume property (code_accept |=> !code_accept && !ing_code_s1 ##1 !code_accept && !ing_code_s1);
  m_word_range :
  assume property (ing_code_s1 |-> ing_code_word_s1 < 4'd9);
  m_tracked_bit :
  assume property (track_bit < 10'(ROW_W) && $stable(track_bit) && $stable(track_addr));

  a_answer_after_latency :
  assert property (fire |-> ##LAT code_rsp_valid);
  a_answer_has_request :
  assert property (code_rsp_valid |-> $past(fire, LAT));
  a_tag_error_rule :
  assert property (fire |-> ##LAT code_rsp_tag_err == $past(!tag_ok, LAT));
  a_tag_error_all_zero :
  assert property (code_rsp_tag_err |-> code_rsp_data == '0);
  a_no_read_beside_write :
  assert property (coderam_en && coderam_we |-> !$past(fire));
  a_refused_after_accept :
  assert property (code_accept |=> !code_rd_ready);
  a_refused_only_after_accept :
  assert property (!code_rd_ready |-> $past(code_accept));
  a_cleared_bit :
  assert property (fire && !keep_now |-> ##LAT !code_rsp_data[track_bit]);
  a_input_bit :
  assert property (fire && keep_now && expect_valid &&
      ({code_rd_stream, code_rd_slot} == track_addr) |-> ##LAT
      code_rsp_data[track_bit] == $past(
      expect_bit, LAT
  ));
`endif

endmodule
