// Bound checker of one engine: access port use, edge words written before
// they are read, and iteration spacing
module hb_eng_chk (
    input logic clk,
    input logic rst_n,

    input logic       eng_start,
    input logic       eng_resume,
    input logic       eng_wr_valid,
    input logic       eng_rd_valid,
    input logic       eng_rd_data_valid,
    input logic [1:0] eng_state,
    input logic       eng_iter_tick,
    input logic       eng_leg_tick,
    input logic       eng_done,

    input logic [ 47:0] v2c_rd,
    input logic [  4:0] v2c_rd_addr,
    input logic [ 47:0] v2c_wr,
    input logic [239:0] v2c_wr_addr,
    input logic [ 47:0] c2v_rd,
    input logic [239:0] c2v_rd_addr,
    input logic [ 47:0] c2v_wr,
    input logic [  4:0] c2v_wr_addr
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // access port use
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_wr_valid |-> eng_state == HB_ESTATE_IDLE);

  a_read_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rd_valid |-> eng_state inside {HB_ESTATE_DONE, HB_ESTATE_STOPPED});

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) eng_rd_data_valid == $past(
      eng_rd_valid, HB_EACC_RD_LAT
  ));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start || eng_resume |-> eng_state == HB_ESTATE_IDLE);

  a_tick_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_iter_tick || eng_leg_tick |-> eng_state == HB_ESTATE_RUNNING);

  // Every edge word must be written after the window (or the resumed leg)
  // starts before any phase reads it, or stale data of the previous window
  // would leak into this one.
  logic [HB_CHECK_CYCLES-1:0] v2c_written[HB_BANKS];
  logic [HB_CHECK_CYCLES-1:0] c2v_written[HB_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < HB_BANKS; bank++) begin
        v2c_written[bank] <= '0;
        c2v_written[bank] <= '0;
      end
    end else if (eng_start || eng_resume) begin
      for (int bank = 0; bank < HB_BANKS; bank++) begin
        v2c_written[bank] <= '0;
        c2v_written[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < HB_BANKS; bank++) begin
        if (v2c_wr[bank]) begin
          v2c_written[bank][v2c_wr_addr[HB_ADDR_W*bank+:HB_ADDR_W]] <= 1'b1;
        end
        if (c2v_wr[bank]) begin
          c2v_written[bank][c2v_wr_addr] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < HB_BANKS; bank++) begin : g_bank
    wire [HB_ADDR_W-1:0] c2v_addr = c2v_rd_addr[HB_ADDR_W*bank+:HB_ADDR_W];

    a_v2c_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        v2c_wr[bank] |-> int'(v2c_wr_addr[HB_ADDR_W*bank+:HB_ADDR_W]) < HB_CHECK_CYCLES);

    a_v2c_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        v2c_rd[bank] |-> v2c_written[bank][v2c_rd_addr]);

    a_c2v_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        c2v_rd[bank] |-> c2v_written[bank][c2v_addr]);
  end

  // Iterations inside a leg follow each other within the budget. The spacing
  // is armed by an iteration tick and dropped at a leg boundary or when the
  // engine leaves RUNNING.
  localparam int SpacingW = 16;
  logic spacing_armed;
  logic [SpacingW-1:0] spacing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_armed <= 1'b0;
      spacing <= '0;
    end else if (eng_leg_tick || eng_done || eng_state != HB_ESTATE_RUNNING) begin
      spacing_armed <= 1'b0;
      spacing <= '0;
    end else if (eng_iter_tick) begin
      spacing_armed <= 1'b1;
      spacing <= 1;
    end else if (spacing_armed && spacing != '1) begin
      spacing <= spacing + 1'b1;
    end
  end

  a_iteration_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_iter_tick && spacing_armed |-> int'(spacing) <= HB_ITER_BUDGET);

endmodule

bind hb_eng hb_eng_chk u_eng_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_start        (eng_start),
    .eng_resume       (eng_resume),
    .eng_wr_valid     (eng_wr_valid),
    .eng_rd_valid     (eng_rd_valid),
    .eng_rd_data_valid(eng_rd_data_valid),
    .eng_state        (eng_state),
    .eng_iter_tick    (eng_iter_tick),
    .eng_leg_tick     (eng_leg_tick),
    .eng_done         (eng_done),
    .v2c_rd           (u_emem.emem_v2c_rd),
    .v2c_rd_addr      (u_emem.emem_chk_addr_s0),
    .v2c_wr           (u_emem.emem_v2c_wr),
    .v2c_wr_addr      (u_emem.emem_wr_addr_s6),
    .c2v_rd           (u_emem.emem_c2v_rd),
    .c2v_rd_addr      (u_emem.emem_c2v_rd_addr),
    .c2v_wr           (u_emem.emem_c2v_wr),
    .c2v_wr_addr      (u_emem.cnu_out_addr)
);
