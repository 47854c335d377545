// Random packets and reads for the hb_ing_code harness
module hb_ing_code_fv_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ing_code_s1;
  logic [3:0] ing_code_word_s1;
  logic [63:0] ing_code_data_s1;
  logic code_accept;
  logic [3:0] code_accept_stream;
  logic [3:0] code_accept_slot;
  logic [127:0] cfg_epoch;
  logic [31:0] cfg_class;
  logic [31:0] ctab_active_m;
  logic [255:0] st_stored;
  logic [255:0] st_missing;
  logic code_rd_valid;
  logic [3:0] code_rd_stream;
  logic [7:0] code_rd_epoch;
  logic [3:0] code_rd_slot;
  logic [575:0] bank_other_bits;
  logic [7:0] track_addr;
  logic [9:0] track_bit;
  int cycles;
  int seed;
  int writes;
  int reads;
  int checked;

  always #5 clk = ~clk;

  hb_ing_code_fv u_fv (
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
      .code_rd_stream    (code_rd_stream),
      .code_rd_epoch     (code_rd_epoch),
      .code_rd_slot      (code_rd_slot),
      .bank_other_bits   (bank_other_bits),
      .track_addr        (track_addr),
      .track_bit         (track_bit)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.coderam_en && u_fv.coderam_we) writes++;
      if (u_fv.fire) reads++;
      if (u_fv.code_rsp_valid && u_fv.keep_pipe[2] && u_fv.track_pipe[2]) checked++;
    end
  end

  // Packets of two streams give 1 to 9 code words at random cycles, the last
  // one in the accept cycle or before it, and keep the accept spacing of the
  // parser. Reads of the same slots come in most cycles.
  initial begin
    int words;
    int word;
    int quiet;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    track_addr = {3'd0, 1'($urandom), 4'($urandom)};
    track_bit = 10'($urandom_range(575));
    ing_code_s1 = 1'b0;
    ing_code_word_s1 = '0;
    ing_code_data_s1 = '0;
    code_accept = 1'b0;
    code_accept_stream = '0;
    code_accept_slot = '0;
    cfg_epoch = {16{8'h5A}};
    cfg_class = 32'($urandom);
    ctab_active_m = {8'd144, 8'd36, 8'd72, 8'd128};
    st_stored = '1;
    st_missing = '0;
    code_rd_valid = 1'b0;
    code_rd_stream = '0;
    code_rd_epoch = 8'h5A;
    code_rd_slot = '0;
    bank_other_bits = '0;
    writes = 0;
    reads = 0;
    checked = 0;
    words = 0;
    word = 0;
    quiet = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      ing_code_s1 = 1'b0;
      code_accept = 1'b0;
      if (quiet > 0) begin
        quiet--;
      end else if (words == 0) begin
        words = 1 + $urandom_range(8);
        word = 0;
        code_accept_stream = {3'd0, 1'($urandom)};
        code_accept_slot = 4'($urandom);
      end else if ($urandom_range(3) != 0) begin
        ing_code_s1 = 1'b1;
        ing_code_word_s1 = 4'(word);
        ing_code_data_s1 = {$urandom, $urandom};
        word++;
        if (word == words) begin
          code_accept = ($urandom_range(4) != 0);
          words = 0;
          quiet = 2;
        end
      end
      code_rd_valid  = ($urandom_range(3) != 0);
      code_rd_stream = {3'd0, 1'($urandom)};
      code_rd_slot   = 4'($urandom);
      code_rd_epoch  = ($urandom_range(19) == 0) ? 8'h33 : 8'h5A;
      if ($urandom_range(49) == 0) cfg_class = 32'($urandom);
      st_stored = ~(256'($urandom) << $urandom_range(255));
      st_missing = 256'($urandom) << $urandom_range(255);
      bank_other_bits = {18{$urandom}};
      @(negedge clk);
    end
    if (writes == 0 || checked == 0) begin
      $error("hb_ing_code_fv_tb: %0d writes and %0d checked reads, too few", writes, checked);
    end
    $display("hb_ing_code_fv_tb: %0d cycles, %0d bank writes, %0d reads, %0d tracked bits checked",
             cycles, writes, reads, checked);
    $finish;
  end

endmodule
