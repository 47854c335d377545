// Random packets for the hb_ing_parse harness
module hb_ing_parse_fv_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ing_beat_fire;
  logic [63:0] ing_beat_data;
  logic ing_beat_last;
  logic [3:0] ing_beat_dest;
  logic [31:0] cfg_class;
  logic [31:0] ctab_active_m;
  logic [15:0] cfg_soft;
  logic decision_ok;
  logic [3:0] code_accept_slot;
  logic [127:0] cfg_epoch;
  logic [255:0] st_stored;
  logic [255:0] st_missing;
  logic code_rd_valid;
  logic [3:0] code_rd_stream;
  logic [7:0] code_rd_epoch;
  logic [3:0] code_rd_slot;
  logic [575:0] coderam_rdata;
  int cycles;
  int seed;
  int packets;
  int accepts;
  int extra;
  int stale_writes;

  always #5 clk = ~clk;

  hb_ing_parse_fv u_fv (
      .clk             (clk),
      .rst_n           (rst_n),
      .ing_beat_fire   (ing_beat_fire),
      .ing_beat_data   (ing_beat_data),
      .ing_beat_last   (ing_beat_last),
      .ing_beat_dest   (ing_beat_dest),
      .cfg_class       (cfg_class),
      .ctab_active_m   (ctab_active_m),
      .cfg_soft        (cfg_soft),
      .decision_ok     (decision_ok),
      .code_accept_slot(code_accept_slot),
      .cfg_epoch       (cfg_epoch),
      .st_stored       (st_stored),
      .st_missing      (st_missing),
      .code_rd_valid   (code_rd_valid),
      .code_rd_stream  (code_rd_stream),
      .code_rd_epoch   (code_rd_epoch),
      .code_rd_slot    (code_rd_slot),
      .coderam_rdata   (coderam_rdata)
  );

  // the stale marks give a count of the extra beats that reach a stage word
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.code_accept) accepts++;
      if (u_fv.extra_beat && (u_fv.ing_code_word_s1 < 4'd9)) extra++;
      if (u_fv.u_code.ing_code_wr_s3 && (u_fv.stale != '0)) stale_writes++;
    end
  end

  function automatic int beats_of(input logic [7:0] m, input logic soft_mode);
    beats_of = (int'(m) + 63) / 64 + (soft_mode ? (int'(m) + 15) / 16 : 0);
  endfunction

  // Packets of random streams with idle cycles between and inside them.
  // Most have their right length, the others end early or run on, some
  // past 16 words so that the word number wraps. Check counts are mostly
  // those of real classes, now and then any byte.
  initial begin
    int stream;
    int length;
    int beat;
    int gap;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    ing_beat_fire = 1'b0;
    ing_beat_data = '0;
    ing_beat_last = 1'b0;
    ing_beat_dest = '0;
    cfg_class = 32'($urandom);
    ctab_active_m = {8'd144, 8'd36, 8'd72, 8'd128};
    cfg_soft = 16'($urandom);
    decision_ok = 1'b1;
    code_accept_slot = '0;
    cfg_epoch = '0;
    st_stored = '1;
    st_missing = '0;
    code_rd_valid = 1'b0;
    code_rd_stream = '0;
    code_rd_epoch = '0;
    code_rd_slot = '0;
    coderam_rdata = '0;
    packets = 0;
    accepts = 0;
    extra = 0;
    stale_writes = 0;
    stream = 0;
    length = 0;
    beat = 0;
    gap = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      ing_beat_fire = 1'b0;
      ing_beat_last = 1'b0;
      decision_ok = ($urandom_range(7) != 0);
      code_accept_slot = 4'($urandom);
      if (gap > 0) begin
        gap--;
      end else if ($urandom_range(3) == 0) begin
        gap = $urandom_range(3);
      end else begin
        if (beat == 0) begin
          stream = $urandom_range(15);
          length = beats_of(ctab_active_m[cfg_class[stream*2+:2]*8+:8], cfg_soft[stream]);
          case ($urandom_range(
              9
          ))
            0: length = $urandom_range(length);
            1: length = length + 1 + $urandom_range(2);
            2: length = length + 16 + $urandom_range(6);
            default: ;
          endcase
          ing_beat_data = {32'($urandom), 32'(stream)};
          packets++;
        end else begin
          ing_beat_data = {$urandom, $urandom};
        end
        ing_beat_fire = 1'b1;
        ing_beat_dest = ($urandom_range(49) == 0) ? 4'($urandom) : 4'(stream);
        ing_beat_last = (beat == length);
        beat = (beat == length) ? 0 : beat + 1;
      end
      if ($urandom_range(499) == 0) begin
        cfg_class = 32'($urandom);
        cfg_soft = 16'($urandom);
        ctab_active_m[8*$urandom_range(3)+:8] = ($urandom_range(3) == 0) ? 8'($urandom) :
            8'(4 * $urandom_range(36));
      end
      @(negedge clk);
    end
    if (accepts == 0 || extra == 0) begin
      $error("hb_ing_parse_fv_tb: %0d accepts and %0d extra beats, too few", accepts, extra);
    end
    $write("hb_ing_parse_fv_tb: %0d cycles, %0d packets, %0d soft accepts, ", cycles, packets,
           accepts);
    $display("%0d added beats on stage words, %0d bank writes beside stale words", extra,
             stale_writes);
    $finish;
  end

endmodule
