// Syndrome flops, the two parity accumulators and the scan. A decision pass
// XORs its parity updates into the accumulator picked by its pass parity. The
// scan then reads that accumulator one address per cycle, counts the
// unsatisfied checks and presets every word it has read back to the syndrome.
module hb_relay_parity (
    input wire clk,
    input wire rst_n,

    // syndrome load, presets both accumulators
    input wire        rly_syn_wr,
    input wire [ 4:0] rly_syn_addr,
    input wire [47:0] rly_syn_data,

    // syndrome for the check-node array
    input  wire        cnu_in_valid,
    input  wire [ 4:0] cnu_in_addr,
    output wire [47:0] cnu_syn,

    // parity updates
    input wire         rly_pass_active,
    input wire         rly_pass_parity,
    input wire         par_valid,
    input wire [ 47:0] par_en,
    input wire [239:0] par_addr,
    input wire [383:0] par_bits,

    // scan of one accumulator
    input  wire        rly_scan_go,
    input  wire        rly_scan_parity,
    output wire        rly_scan_busy,
    output wire        rly_scan_done,
    output wire [10:0] rly_scan_unsat
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WordW = HB_SYN_BITS_W;
  localparam integer Words = HB_CHECK_CYCLES;
  localparam integer FlopW = WordW * Words;
  localparam integer OnesW = 6;
  localparam integer LastIndex = Words - 1;
  localparam [HB_ADDR_W-1:0] LastWord = LastIndex[HB_ADDR_W-1:0];

  reg [     FlopW-1:0] rly_syn;
  reg [     FlopW-1:0] rly_acc0;
  reg [     FlopW-1:0] rly_acc1;

  // scan control and pipeline
  reg                  rly_scan_run;
  reg [ HB_ADDR_W-1:0] rly_scan_addr;
  reg                  rly_scan_sel;
  reg                  rly_scan_valid_s1;
  reg                  rly_scan_last_s1;
  reg [     WordW-1:0] rly_scan_word_s1;
  reg                  rly_scan_valid_s2;
  reg                  rly_scan_last_s2;
  reg [     OnesW-1:0] rly_scan_ones_s2;
  reg [HB_UNSAT_W-1:0] rly_scan_count;
  reg                  rly_scan_done_r;

  // syndrome to the check-node array
  assign cnu_syn = cnu_in_valid ? rly_syn[cnu_in_addr*WordW+:WordW] : {WordW{1'b0}};

  // parity flips per word
  reg     [FlopW-1:0] rly_par_flip;
  integer             lane;
  integer             slot;
  integer             word;
  integer             bank;

  always @(*) begin
    rly_par_flip = {FlopW{1'b0}};
    for (lane = 0; lane < HB_CHECK_LANES; lane = lane + 1) begin
      for (slot = 0; slot < HB_SLOTS; slot = slot + 1) begin
        bank = HB_SLOTS * lane + slot;
        for (word = 0; word < Words; word = word + 1) begin
          if (par_en[bank] && par_addr[HB_ADDR_W*bank+:HB_ADDR_W] == word[HB_ADDR_W-1:0]) begin
            rly_par_flip[WordW*word+HB_ROUNDS*lane+:HB_ROUNDS] =
                rly_par_flip[WordW*word+HB_ROUNDS*lane+:HB_ROUNDS]
                ^ par_bits[HB_ROUNDS*bank+:HB_ROUNDS];
          end
        end
      end
    end
  end

  wire rly_par_take = par_valid & rly_pass_active;
  wire rly_flip0 = rly_par_take & ~rly_pass_parity;
  wire rly_flip1 = rly_par_take & rly_pass_parity;
  wire rly_preset0 = rly_scan_run & ~rly_scan_sel;
  wire rly_preset1 = rly_scan_run & rly_scan_sel;

  // syndrome and accumulator words
  genvar g_word;
  generate
    for (g_word = 0; g_word < Words; g_word = g_word + 1) begin : g_acc
      wire rly_load = rly_syn_wr && rly_syn_addr == g_word;
      wire rly_scan_here = rly_scan_addr == g_word;

      always @(posedge clk) begin
        if (rly_load) begin
          rly_syn[WordW*g_word+:WordW]  <= rly_syn_data;
          rly_acc0[WordW*g_word+:WordW] <= rly_syn_data;
          rly_acc1[WordW*g_word+:WordW] <= rly_syn_data;
        end else begin
          if (rly_preset0 && rly_scan_here) begin
            rly_acc0[WordW*g_word+:WordW] <= rly_syn[WordW*g_word+:WordW];
          end else if (rly_flip0) begin
            rly_acc0[WordW*g_word+:WordW] <= rly_acc0[WordW*g_word+:WordW]
                ^ rly_par_flip[WordW*g_word+:WordW];
          end
          if (rly_preset1 && rly_scan_here) begin
            rly_acc1[WordW*g_word+:WordW] <= rly_syn[WordW*g_word+:WordW];
          end else if (rly_flip1) begin
            rly_acc1[WordW*g_word+:WordW] <= rly_acc1[WordW*g_word+:WordW]
                ^ rly_par_flip[WordW*g_word+:WordW];
          end
        end
      end
    end
  endgenerate

  // scan address counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_scan_run  <= 1'b0;
      rly_scan_addr <= {HB_ADDR_W{1'b0}};
      rly_scan_sel  <= 1'b0;
    end else if (rly_scan_go) begin
      rly_scan_run  <= 1'b1;
      rly_scan_addr <= {HB_ADDR_W{1'b0}};
      rly_scan_sel  <= rly_scan_parity;
    end else if (rly_scan_run) begin
      rly_scan_run  <= rly_scan_addr != LastWord;
      rly_scan_addr <= rly_scan_addr + 1'b1;
    end
  end

  // count ones
  function automatic [OnesW-1:0] count_ones;
    input [WordW-1:0] bits;
    integer bit_index;
    begin
      count_ones = {OnesW{1'b0}};
      for (bit_index = 0; bit_index < WordW; bit_index = bit_index + 1) begin
        count_ones = count_ones + {{(OnesW - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  wire [WordW-1:0] rly_scan_word = rly_scan_sel ? rly_acc1[rly_scan_addr*WordW+:WordW]
                                                : rly_acc0[rly_scan_addr*WordW+:WordW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rly_scan_valid_s1 <= 1'b0;
      rly_scan_last_s1  <= 1'b0;
      rly_scan_valid_s2 <= 1'b0;
      rly_scan_last_s2  <= 1'b0;
      rly_scan_count    <= {HB_UNSAT_W{1'b0}};
      rly_scan_done_r   <= 1'b0;
    end else begin
      rly_scan_valid_s1 <= rly_scan_run;
      rly_scan_last_s1  <= rly_scan_run && rly_scan_addr == LastWord;
      rly_scan_valid_s2 <= rly_scan_valid_s1;
      rly_scan_last_s2  <= rly_scan_last_s1;
      rly_scan_done_r   <= rly_scan_last_s2;
      if (rly_scan_go) begin
        rly_scan_count <= {HB_UNSAT_W{1'b0}};
      end else if (rly_scan_valid_s2) begin
        rly_scan_count <= rly_scan_count + {{(HB_UNSAT_W - OnesW) {1'b0}}, rly_scan_ones_s2};
      end
    end
  end

  always @(posedge clk) begin
    if (rly_scan_run) begin
      rly_scan_word_s1 <= rly_scan_word;
    end
    if (rly_scan_valid_s1) begin
      rly_scan_ones_s2 <= count_ones(rly_scan_word_s1);
    end
  end

  assign rly_scan_busy  = rly_scan_run | rly_scan_valid_s1 | rly_scan_valid_s2 | rly_scan_done_r;
  assign rly_scan_done  = rly_scan_done_r;
  assign rly_scan_unsat = rly_scan_count;

endmodule
