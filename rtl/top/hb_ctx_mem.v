// Context banks: twelve single-port 1024x64 banks, bank l holding marginal
// lane l. Clients present their granted accesses a fixed number of cycles after
// the grant, never two on one bank, and the bank inputs are registered here.
// Read data is registered once more before anything selects from it.
module hb_ctx_mem (
    input wire clk,
    input wire rst_n,

    // accesses: saves 0 to 3, restores 4 to 7, commit 8
    input wire [   8:0] mem_exe_valid,
    input wire [ 107:0] mem_exe_mask,
    input wire [  53:0] mem_exe_offset,
    input wire [  35:0] mem_exe_stream,
    input wire [3071:0] mem_exe_wdata,

    // read data, three cycles later
    output wire [767:0] mem_rdata,

    // bank use, for the checker
    output wire [11:0] mem_bank_en
);
  `include "hb_defs.vh"

  localparam integer Clients = 2 * HB_NUM_ENGINES + 1;
  localparam integer Writers = HB_NUM_ENGINES;
  localparam integer BankDataW = HB_CTX_BANKS * HB_WORD_W;

  reg     [ HB_CTX_BANKS-1:0] bank_en_next;
  reg     [ HB_CTX_BANKS-1:0] bank_we_next;
  reg     [HB_CTX_ADDR_W-1:0] bank_addr_next  [0:HB_CTX_BANKS-1];
  reg     [    BankDataW-1:0] bank_wdata_next;
  integer                     client;
  integer                     bank;
  integer                     lane_in;
  integer                     lane_out;

  // bank inputs, AND-OR of the owner
  always @(*) begin
    bank_en_next    = {HB_CTX_BANKS{1'b0}};
    bank_we_next    = {HB_CTX_BANKS{1'b0}};
    bank_wdata_next = {BankDataW{1'b0}};
    for (bank = 0; bank < HB_CTX_BANKS; bank = bank + 1) begin
      bank_addr_next[bank] = {HB_CTX_ADDR_W{1'b0}};
    end
    for (client = 0; client < Clients; client = client + 1) begin
      for (bank = 0; bank < HB_CTX_BANKS; bank = bank + 1) begin
        if (mem_exe_valid[client] && mem_exe_mask[client*HB_CTX_BANKS+bank]) begin
          bank_en_next[bank] = 1'b1;
          bank_addr_next[bank] = bank_addr_next[bank] |
              {mem_exe_stream[client*HB_STREAM_W+:HB_STREAM_W],
               mem_exe_offset[client*HB_CTX_OFFSET_W+:HB_CTX_OFFSET_W]};
          if (client < Writers) begin
            bank_we_next[bank] = 1'b1;
            bank_wdata_next[bank*HB_WORD_W+:HB_WORD_W] =
                bank_wdata_next[bank*HB_WORD_W+:HB_WORD_W] |
                mem_exe_wdata[client*BankDataW+bank*HB_WORD_W+:HB_WORD_W];
          end
        end
      end
    end
  end

  // registered bank inputs
  reg [ HB_CTX_BANKS-1:0] bank_en_q;
  reg [ HB_CTX_BANKS-1:0] bank_we_q;
  reg [HB_CTX_ADDR_W-1:0] bank_addr_q  [0:HB_CTX_BANKS-1];
  reg [    BankDataW-1:0] bank_wdata_q;
  reg [ HB_CTX_BANKS-1:0] bank_read_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q    <= {HB_CTX_BANKS{1'b0}};
      bank_we_q    <= {HB_CTX_BANKS{1'b0}};
      bank_read_s1 <= {HB_CTX_BANKS{1'b0}};
    end else begin
      bank_en_q    <= bank_en_next;
      bank_we_q    <= bank_we_next;
      bank_read_s1 <= bank_en_q & ~bank_we_q;
    end
  end

  always @(posedge clk) begin
    for (lane_in = 0; lane_in < HB_CTX_BANKS; lane_in = lane_in + 1) begin
      bank_addr_q[lane_in] <= bank_addr_next[lane_in];
    end
    bank_wdata_q <= bank_wdata_next;
  end

  // banks
  wire [BankDataW-1:0] bank_rdata;
  reg  [BankDataW-1:0] bank_rdata_q;

  generate
    genvar lane;
    for (lane = 0; lane < HB_CTX_BANKS; lane = lane + 1) begin : g_bank
      hb_ram_1p #(
          .WORDS (HB_CTX_BANK_WORDS),
          .WIDTH (HB_WORD_W),
          .ADDR_W(HB_CTX_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_en_q[lane]),
          .ram_we   (bank_we_q[lane]),
          .ram_addr (bank_addr_q[lane]),
          .ram_wdata(bank_wdata_q[lane*HB_WORD_W+:HB_WORD_W]),
          .ram_bmask({HB_WORD_W{1'b1}}),
          .ram_rdata(bank_rdata[lane*HB_WORD_W+:HB_WORD_W])
      );
    end
  endgenerate

  // The 1024x64 macro gives its data 7.4 ns after the clock at the slow
  // corner, so every bank output is captured before any client selects.
  always @(posedge clk) begin
    for (lane_out = 0; lane_out < HB_CTX_BANKS; lane_out = lane_out + 1) begin
      if (bank_read_s1[lane_out]) begin
        bank_rdata_q[lane_out*HB_WORD_W+:HB_WORD_W] <= bank_rdata[lane_out*HB_WORD_W+:HB_WORD_W];
      end
    end
  end

  assign mem_rdata   = bank_rdata_q;
  assign mem_bank_en = bank_en_q;

endmodule
