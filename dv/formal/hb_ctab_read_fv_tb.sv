// Random requests and copy contents for the hb_ctab_read harness
module hb_ctab_read_fv_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tab_rd_valid;
  logic [3:0] tab_rd_stream;
  logic [2:0] tab_rd_copy;
  logic [7:0] tab_rd_word;
  logic [127:0] ref_mask;
  logic [55:0] copy_leglen;
  logic [47:0] copy_gamma0;
  logic [31:0] copy_offset;
  logic [287:0] copy_prior;
  logic [767:0] copy_gamma;
  logic [1151:0] copy_soft;
  logic [63:0] read_ram_data_s2;
  int cycles;
  int seed;
  int sched_reads;
  int class_reads;
  int soft_reads;
  int tag_errors;

  always #5 clk = ~clk;

  hb_ctab_read_fv u_fv (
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
      .read_ram_data_s2(read_ram_data_s2)
  );

  function automatic logic [1151:0] random_bits();
    logic [1151:0] bits;
    for (int part = 0; part < 36; part++) bits[32*part+:32] = $urandom;
    return bits;
  endfunction

  // words 140 to 151 around the flop words, or any word
  function automatic logic [7:0] draw_word();
    if ($urandom_range(9) < 7) return 8'(140 + $urandom_range(11));
    return 8'($urandom_range(255));
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    sched_reads = 0;
    class_reads = 0;
    soft_reads = 0;
    tag_errors = 0;
    tab_rd_valid = 1'b0;
    tab_rd_stream = '0;
    tab_rd_copy = '0;
    tab_rd_word = '0;
    ref_mask = '0;
    {copy_leglen, copy_gamma0, copy_offset, copy_prior} = random_bits();
    copy_gamma = 768'(random_bits());
    copy_soft = random_bits();
    read_ram_data_s2 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      tab_rd_valid = ($urandom_range(9) < 7);
      tab_rd_stream = 4'($urandom);
      tab_rd_copy = 3'($urandom);
      tab_rd_word = draw_word();
      if ($urandom_range(15) == 0) ref_mask = {$urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(31) == 0) begin
        {copy_leglen, copy_gamma0, copy_offset, copy_prior} = random_bits();
        copy_gamma = 768'(random_bits());
        copy_soft = random_bits();
      end
      read_ram_data_s2 = {$urandom, $urandom};
      if (tab_rd_valid) begin
        if (!ref_mask[{tab_rd_copy, tab_rd_stream}]) tag_errors++;
        else if (tab_rd_word < 8'd144) sched_reads++;
        else if (tab_rd_word < 8'd147) class_reads++;
        else if (tab_rd_word < 8'd150) soft_reads++;
      end
      if ($urandom_range(4095) == 0) rst_n = 1'b0;
      else rst_n = 1'b1;
      @(negedge clk);
    end
    $display("hb_ctab_read_fv_tb: %0d cycles, %0d schedule, %0d class and %0d soft reads, %0d tag errors",
             cycles, sched_reads, class_reads, soft_reads, tag_errors);
    if (sched_reads == 0 || class_reads == 0 || soft_reads == 0 || tag_errors == 0)
      $fatal(1, "a kind of read was never made");
    $finish;
  end

endmodule
