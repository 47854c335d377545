// Formal harness of hb_cmt_arb
module hb_cmt_arb_fv (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] lane_req,
    input logic [  4:0] lane_discard,
    input logic [  4:0] lane_dropped,
    input logic [  4:0] lane_carry_done,
    input logic [ 19:0] lane_stream,
    input logic [ 39:0] lane_epoch,
    input logic [ 79:0] lane_wseq,
    input logic [ 39:0] lane_erase,
    input logic [119:0] lane_result,
    input logic [719:0] lane_carry,
    input logic [ 44:0] lane_n,
    input logic [ 39:0] lane_m,
    input logic [  9:0] lane_slot,
    input logic [ 15:0] cfg_enabled,
    input logic [127:0] cfg_epoch,
    input logic [ 15:0] stream_late
);

  localparam int LANES = 5;
  // A lane that asks waits for at most the four others, so its commit cycle
  // comes by the cycle after its fifth cycle of asking.
  localparam int COMMIT_WAIT_MAX = LANES;

  logic [  4:0] lane_done;
  logic [  4:0] lane_framed;
  logic         hdr_wr_valid;
  logic [  2:0] hdr_wr_lane;
  logic [  7:0] hdr_wr_addr;
  logic [ 63:0] hdr_wr_data;
  logic         order_push;
  logic [  2:0] order_lane;
  logic [  8:0] order_n;
  logic [  7:0] order_m;
  logic         release_valid;
  logic [  3:0] release_stream;
  logic [  7:0] release_epoch;
  logic         carry_wr_valid;
  logic [  3:0] carry_wr_stream;
  logic [  7:0] carry_wr_epoch;
  logic [143:0] carry_wr_data;
  logic [ 15:0] cmt_ref_clr;
  logic [ 15:0] cmt_halt_set;
  logic         cmt_done_valid;
  logic [  3:0] cmt_done_stream;
  logic [ 15:0] cnt_window_inc;
  logic [ 15:0] cnt_miss_inc;
  logic [ 15:0] cnt_unconv_inc;
  logic         cmt_irq_integrity;
  logic         cmt_err_valid;
  logic [  4:0] cmt_err_code;
  logic [  3:0] cmt_err_stream;
  logic [ 15:0] cmt_err_detail;

  hb_cmt_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_req         (lane_req),
      .lane_discard     (lane_discard),
      .lane_dropped     (lane_dropped),
      .lane_carry_done  (lane_carry_done),
      .lane_stream      (lane_stream),
      .lane_epoch       (lane_epoch),
      .lane_wseq        (lane_wseq),
      .lane_erase       (lane_erase),
      .lane_result      (lane_result),
      .lane_carry       (lane_carry),
      .lane_n           (lane_n),
      .lane_m           (lane_m),
      .lane_slot        (lane_slot),
      .lane_done        (lane_done),
      .lane_framed      (lane_framed),
      .cfg_enabled      (cfg_enabled),
      .cfg_epoch        (cfg_epoch),
      .stream_late      (stream_late),
      .hdr_wr_valid     (hdr_wr_valid),
      .hdr_wr_lane      (hdr_wr_lane),
      .hdr_wr_addr      (hdr_wr_addr),
      .hdr_wr_data      (hdr_wr_data),
      .order_push       (order_push),
      .order_lane       (order_lane),
      .order_n          (order_n),
      .order_m          (order_m),
      .release_valid    (release_valid),
      .release_stream   (release_stream),
      .release_epoch    (release_epoch),
      .carry_wr_valid   (carry_wr_valid),
      .carry_wr_stream  (carry_wr_stream),
      .carry_wr_epoch   (carry_wr_epoch),
      .carry_wr_data    (carry_wr_data),
      .cmt_ref_clr      (cmt_ref_clr),
      .cmt_halt_set     (cmt_halt_set),
      .cmt_done_valid   (cmt_done_valid),
      .cmt_done_stream  (cmt_done_stream),
      .cnt_window_inc   (cnt_window_inc),
      .cnt_miss_inc     (cnt_miss_inc),
      .cnt_unconv_inc   (cnt_unconv_inc),
      .cmt_irq_integrity(cmt_irq_integrity),
      .cmt_err_valid    (cmt_err_valid),
      .cmt_err_code     (cmt_err_code),
      .cmt_err_stream   (cmt_err_stream),
      .cmt_err_detail   (cmt_err_detail)
  );

  // cycles each lane has asked without its commit cycle
  logic [LANES-1:0][3:0] lane_wait;
  logic [LANES-1:0] past_req;
  logic [LANES-1:0] past_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) lane_wait[lane] <= 4'd0;
      past_req  <= '0;
      past_done <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_req[lane] && !lane_done[lane]) lane_wait[lane] <= lane_wait[lane] + 4'd1;
        else lane_wait[lane] <= 4'd0;
      end
      past_req  <= lane_req;
      past_done <= lane_done;
    end
  end

  // lane behaviour
  // A lane keeps asking until its commit cycle and drops its request in the
  // cycle after it.
`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);

  always_ff @(posedge clk) begin
    if (rst_n && !formal_first) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (past_req[lane] && !past_done[lane]) assume (lane_req[lane]);
        if (past_done[lane]) assume (!lane_req[lane]);
      end
    end
  end
`endif

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((lane_done & (lane_done - 5'd1)) == 5'd0);
      assert ((lane_framed & ~lane_done) == 5'd0);
      assert (hdr_wr_valid == (lane_framed != 5'd0));
      if (hdr_wr_valid) assert ((hdr_wr_lane < 3'(LANES)) && lane_framed[hdr_wr_lane]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_done[lane]) assert (lane_req[lane] && past_req[lane]);
        assert (lane_wait[lane] <= COMMIT_WAIT_MAX);
      end
    end
  end

  // the bound is reached by every lane
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cover (lane_done[lane] && lane_wait[lane] == COMMIT_WAIT_MAX);
      end
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_one_commit_cycle :
  assert property ($onehot0(lane_done));
  a_framed_in_commit_cycle :
  assert property ($onehot0(lane_framed) && (lane_framed & ~lane_done) == 5'd0);
  a_header_of_framed_lane :
  assert property (hdr_wr_valid |-> hdr_wr_lane < 3'(LANES) && lane_framed[hdr_wr_lane]);
  a_header_only_when_framed :
  assert property (!hdr_wr_valid |-> lane_framed == 5'd0);

  for (genvar g_lane = 0; g_lane < LANES; g_lane++) begin : g_lane_chk
    a_commit_of_asking_lane :
    assert property (lane_done[g_lane] |-> lane_req[g_lane] && $past(lane_req[g_lane]));
    a_served_within_bound :
    assert property ($rose(lane_req[g_lane]) |-> ##[1:COMMIT_WAIT_MAX] lane_done[g_lane]);
    a_wait_within_bound :
    assert property (lane_req[g_lane] && !lane_done[g_lane] |-> lane_wait[g_lane] < COMMIT_WAIT_MAX);
    m_request_held :
    assume property (lane_req[g_lane] && !lane_done[g_lane] |=> lane_req[g_lane]);
    m_request_dropped :
    assume property (lane_done[g_lane] |=> !lane_req[g_lane]);
    c_longest_wait :
    cover property (lane_done[g_lane] && lane_wait[g_lane] == COMMIT_WAIT_MAX);
  end
`endif

endmodule
