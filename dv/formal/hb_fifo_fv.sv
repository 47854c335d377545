// Formal harness of hb_fifo
module hb_fifo_fv #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fifo_push,
    input logic [WIDTH-1:0] fifo_wdata,
    input logic             fifo_pop,
    input logic             track_request
);

  logic [WIDTH-1:0] fifo_rdata;
  logic             fifo_empty;
  logic             fifo_full;
  logic [ ADDR_W:0] fifo_count;

  hb_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fifo_push),
      .fifo_wdata(fifo_wdata),
      .fifo_pop  (fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_empty(fifo_empty),
      .fifo_full (fifo_full),
      .fifo_count(fifo_count)
  );

  // reference occupancy
  // A pop of an empty FIFO is ignored, and a push into a full one is taken
  // only in a cycle that also pops.
  int unsigned ref_count;
  logic ref_pop;
  logic ref_push;

  assign ref_pop  = fifo_pop && (ref_count != 0);
  assign ref_push = fifo_push && ((ref_count < DEPTH) || ref_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= 0;
    end else begin
      ref_count <= ref_count + 32'(ref_push) - 32'(ref_pop);
    end
  end

  // tracked word
  // One accepted push is followed through the queue. The words ahead of it
  // are those stored after this cycle's pop, and it must be the word read
  // out by the pop that finds none ahead.
  logic             track_valid;
  logic [WIDTH-1:0] track_data;
  int unsigned      track_ahead;
  logic             track_start;
  logic             track_out;

  assign track_start = !track_valid && track_request && ref_push;
  assign track_out   = track_valid && ref_pop && (track_ahead == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid <= 1'b0;
      track_data  <= '0;
      track_ahead <= 0;
    end else if (track_start) begin
      track_valid <= 1'b1;
      track_data  <= fifo_wdata;
      track_ahead <= ref_count - 32'(ref_pop);
    end else if (track_out) begin
      track_valid <= 1'b0;
    end else if (track_valid && ref_pop) begin
      track_ahead <= track_ahead - 1;
    end
  end

  // previous cycle, for the immediate form of the flag properties
  logic past_full_push;
  logic past_empty_pop;
  logic [ADDR_W:0] past_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_full_push <= 1'b0;
      past_empty_pop <= 1'b0;
      past_count     <= '0;
    end else begin
      past_full_push <= fifo_full && fifo_push && !fifo_pop;
      past_empty_pop <= fifo_empty && fifo_pop && !fifo_push;
      past_count     <= fifo_count;
    end
  end

`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);
`endif

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (32'(fifo_count) == ref_count);
      assert (fifo_count <= (ADDR_W + 1)'(DEPTH));
      assert (fifo_empty == (ref_count == 0));
      assert (fifo_full == (ref_count == DEPTH));
      if (past_full_push) assert (fifo_full && (fifo_count == past_count));
      if (past_empty_pop) assert (fifo_empty);
      if (track_out) assert (fifo_rdata == track_data);
      if (track_valid) assert (track_ahead < ref_count);
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_count_matches :
  assert property (32'(fifo_count) == ref_count);
  a_no_overflow :
  assert property (fifo_full && fifo_push && !fifo_pop |=> fifo_full && $stable(fifo_count));
  a_never_above_depth :
  assert property (fifo_count <= (ADDR_W + 1)'(DEPTH));
  a_no_underflow :
  assert property (fifo_empty && fifo_pop && !fifo_push |=> fifo_empty);
  a_empty_flag :
  assert property (fifo_empty == (ref_count == 0));
  a_full_flag :
  assert property (fifo_full == (ref_count == DEPTH));
  a_tracked_word_in_order :
  assert property (track_out |-> fifo_rdata == track_data);
  a_tracked_word_stored :
  assert property (track_valid |-> track_ahead < ref_count);

  c_full_push_pop :
  cover property (fifo_full && fifo_push && fifo_pop);
  c_tracked_word_out :
  cover property (track_out && track_ahead == 0 && fifo_full);
`endif

endmodule
