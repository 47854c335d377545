// Engine timing stub for the shared variant, with flops on every port

// Kept as its own hierarchy, so its cells can be left out of the shared figure.
(* keep_hierarchy *)
module hb_eng (
    input wire clk,
    input wire rst_n,

    input wire eng_start,
    input wire eng_resume,
    input wire eng_stop_req,
    input wire eng_trunc_req,
    input wire eng_abort_req,
    input wire eng_release,

    input  wire        eng_wr_valid,
    input  wire [10:0] eng_wr_addr,
    input  wire [63:0] eng_wr_data,
    input  wire        eng_rd_valid,
    input  wire [10:0] eng_rd_addr,
    output wire        eng_rd_data_valid,
    output wire [63:0] eng_rd_data,

    input  wire         eng_cx_wr_valid,
    input  wire [  7:0] eng_cx_wr_row,
    input  wire [767:0] eng_cx_wr_data,
    input  wire         eng_cx_rd_valid,
    input  wire [  7:0] eng_cx_rd_row,
    output wire         eng_cx_rd_data_valid,
    output wire [767:0] eng_cx_rd_data,

    input wire        eng_sc_wr_valid,
    input wire [ 2:0] eng_sc_wr_copy,
    input wire [ 5:0] eng_sc_wr_row,
    input wire [ 1:0] eng_sc_wr_word,
    input wire [63:0] eng_sc_wr_data,

    output wire [ 1:0] eng_state,
    output wire [63:0] eng_win,
    output wire        eng_iter_tick,
    output wire        eng_leg_tick,
    output wire        eng_done,
    output wire [23:0] eng_result
);

  localparam integer InputW = 6 + 1 + 11 + 64 + 1 + 11 + 1 + 8 + 768 + 1 + 8 + 1 + 3 + 6 + 2 + 64;
  localparam integer OutputW = 1 + 64 + 1 + 768 + 2 + 64 + 1 + 1 + 1 + 24;

  wire [InputW-1:0] stub_in = {
    eng_start,
    eng_resume,
    eng_stop_req,
    eng_trunc_req,
    eng_abort_req,
    eng_release,
    eng_wr_valid,
    eng_wr_addr,
    eng_wr_data,
    eng_rd_valid,
    eng_rd_addr,
    eng_cx_wr_valid,
    eng_cx_wr_row,
    eng_cx_wr_data,
    eng_cx_rd_valid,
    eng_cx_rd_row,
    eng_sc_wr_valid,
    eng_sc_wr_copy,
    eng_sc_wr_row,
    eng_sc_wr_word,
    eng_sc_wr_data
  };

  // Keep every input flop, because nothing inside the stub reads most of them.
  (* keep *) reg [InputW-1:0] stub_in_q;
  reg [OutputW-1:0] stub_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_in_q <= {InputW{1'b0}};
    end else begin
      stub_in_q <= stub_in;
    end
  end

  // a ring of output flops so that none folds into another
  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < OutputW; out_bit = out_bit + 1) begin : g_out
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stub_out_q[out_bit] <= 1'b0;
        end else begin
          stub_out_q[out_bit] <= stub_in_q[out_bit%InputW] ^ stub_out_q[(out_bit+1)%OutputW];
        end
      end
    end
  endgenerate

  assign {
    eng_rd_data_valid,
    eng_rd_data,
    eng_cx_rd_data_valid,
    eng_cx_rd_data,
    eng_state,
    eng_win,
    eng_iter_tick,
    eng_leg_tick,
    eng_done,
    eng_result
  } = stub_out_q;

endmodule
