// Commit unit cover points
module hb_cmt_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] eng_state,
    input logic [3:0] cmt_rd_valid,
    input logic       ctxc_valid,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic [4:0] lane_slot_free
);

  localparam int Engines = 4;
  localparam int Lanes = 5;
  localparam int StateW = 2;
  localparam logic [1:0] StateDone = 2'd2;

  int unsigned busy_lanes;
  int unsigned full_banks;
  logic output_held;
  logic done_behind_full_bank;
  int unsigned engines_finishing;

  covergroup cg_cmt_lanes;
    cp_lanes: coverpoint busy_lanes {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
    }
    cp_output_held: coverpoint output_held {
      bins flowing = {1'b0};
      bins held = {1'b1};
    }
    x_lanes_output: cross cp_lanes, cp_output_held;
  endgroup

  covergroup cg_cmt_banks;
    cp_full_banks: coverpoint full_banks {
      bins one = {1};
      bins two_or_more = {[2 : Lanes]};
    }
    cp_output_held: coverpoint output_held {
      bins flowing = {1'b0};
      bins held = {1'b1};
    }
    cp_done_waiting: coverpoint done_behind_full_bank {
      bins no = {1'b0};
      bins yes = {1'b1};
    }
    x_full_output: cross cp_full_banks, cp_output_held;
  endgroup

  covergroup cg_cmt_finish;
    cp_engines: coverpoint engines_finishing {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
  endgroup

  cg_cmt_lanes cov_lanes = new();
  cg_cmt_banks cov_banks = new();
  cg_cmt_finish cov_finish = new();

  logic [7:0] eng_state_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_state_q <= 8'd0;
    end else begin
      eng_state_q <= eng_state;
      output_held = m_axis_tvalid && !m_axis_tready;

      // lanes reading at once
      busy_lanes = $countones({ctxc_valid, cmt_rd_valid});
      if (busy_lanes != 0) cov_lanes.sample();

      // full banks, and an engine done behind one
      full_banks = Lanes - $countones(lane_slot_free);
      done_behind_full_bank = 1'b0;
      for (int e = 0; e < Engines; e++) begin
        if (!lane_slot_free[e] && eng_state[e*StateW+:StateW] == StateDone)
          done_behind_full_bank = 1'b1;
      end
      if (full_banks != 0) cov_banks.sample();

      // engines entering DONE in one cycle
      engines_finishing = 0;
      for (int e = 0; e < Engines; e++) begin
        if (eng_state[e*StateW+:StateW] == StateDone && eng_state_q[e*StateW+:StateW] != StateDone)
          engines_finishing++;
      end
      if (engines_finishing != 0) cov_finish.sample();
    end
  end

endmodule
