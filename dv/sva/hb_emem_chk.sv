// Bound checker of the edge memory
module hb_emem_chk (
    input logic clk,
    input logic rst_n,

    input logic       phase_start,
    input logic [1:0] phase_kind,
    input logic       phase_done,

    input logic       cnu_in_valid,
    input logic [4:0] cnu_in_addr,
    input logic       cnu_out_valid,
    input logic [4:0] cnu_out_addr,

    input logic       var_issue_valid,
    input logic [5:0] var_issue_b,
    input logic       vnu_in_valid,
    input logic [5:0] vnu_in_b,
    input logic       vnu_out_valid,
    input logic [5:0] vnu_out_b,
    input logic       par_valid,

    /* verilator lint_off UNUSEDSIGNAL */
    // not checked here
    input logic [215:0] issue_ports,
    input logic [ 31:0] issue_meas,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         prefetch_valid,
    input logic         sched_fetch,
    input logic [  2:0] sched_slot,
    input logic         sc_wr_valid,
    input logic [  2:0] sc_wr_copy,
    input logic [  5:0] sc_wr_row,

    input logic [47:0] v2c_rd,
    input logic [47:0] v2c_wr,
    input logic [47:0] c2v_rd,
    input logic [47:0] c2v_wr
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LeftLanes = HB_DATA_LANES / 2;
  localparam int LastRow = HB_VAR_CYCLES - 1;
  localparam int CheckReadLat = 2;
  localparam int CheckDone = HB_CHECK_CYCLES - 1 + CheckReadLat + HB_CNU_LAT;
  localparam int VarWriteLat = HB_VAR_RD_LAT + HB_VNU_LAT + 1;

  // phase tracking
  logic phase_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_busy <= 1'b0;
    end else if (phase_start) begin
      phase_busy <= 1'b1;
    end else if (phase_done) begin
      phase_busy <= 1'b0;
    end
  end

  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n) phase_start |-> !phase_busy);

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_done |-> phase_busy);

  a_phase_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start |-> phase_kind inside {HB_PHASE_INIT, HB_PHASE_CHECK, HB_PHASE_VAR});

  // check phase timing
  a_check_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_kind == HB_PHASE_CHECK |-> ##CheckReadLat cnu_in_valid && cnu_in_addr == 0);

  a_check_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_kind == HB_PHASE_CHECK |-> ##CheckDone phase_done);

  a_check_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_in_valid && int'(cnu_in_addr) != HB_CHECK_CYCLES - 1 |=>
      cnu_in_valid && cnu_in_addr == $past(
      cnu_in_addr
  ) + 1);

  a_cnu_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_out_valid == $past(
      cnu_in_valid, HB_CNU_LAT
  ) && (!cnu_out_valid || cnu_out_addr == $past(
      cnu_in_addr, HB_CNU_LAT
  )));

  // variable phase timing
  a_var_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_kind == HB_PHASE_VAR |-> prefetch_valid);

  a_issue_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_kind != HB_PHASE_CHECK && prefetch_valid |->
      var_issue_valid && var_issue_b == 0);

  a_issue_first_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase_kind == HB_PHASE_INIT && !prefetch_valid |->
      ##2 var_issue_valid && var_issue_b == 0);

  a_issue_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      var_issue_valid && int'(var_issue_b) != LastRow |=>
      var_issue_valid && var_issue_b == $past(
      var_issue_b
  ) + 1);

  a_issue_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      var_issue_valid && int'(var_issue_b) == LastRow |-> ##VarWriteLat phase_done);

  a_vnu_in_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_in_valid == $past(
      var_issue_valid, HB_VAR_RD_LAT
  ) && (!vnu_in_valid || vnu_in_b == $past(
      var_issue_b, HB_VAR_RD_LAT
  )));

  a_vnu_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_out_valid == $past(
      vnu_in_valid, HB_VNU_LAT
  ) && (!vnu_out_valid || vnu_out_b == $past(
      vnu_in_b, HB_VNU_LAT
  )));

  a_par_after_vnu :
  assert property (@(posedge clk) disable iff (!rst_n) par_valid == $past(vnu_out_valid));

  // The schedule must name each data bank at most once per cycle, used or
  // not, and stay inside the 6 lanes and 24 addresses.
  for (genvar slot = 0; slot < HB_DATA_SLOTS; slot++) begin : g_slot
    for (genvar first = 0; first < LeftLanes; first++) begin : g_first
      localparam int FirstField = (slot < HB_PORTS) ?
          HB_PORTS * first + slot : HB_PORTS * (LeftLanes + first) + slot - HB_PORTS;
      wire [2:0] first_lane = issue_ports[HB_SCHED_FIELD_W*FirstField+HB_SCHED_LANE_LSB+:HB_LANE_W];
      wire [4:0] first_addr = issue_ports[HB_SCHED_FIELD_W*FirstField+HB_SCHED_ADDR_LSB+:HB_ADDR_W];

      a_field_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          var_issue_valid |-> int'(first_lane) < HB_CHECK_LANES && int'(first_addr) < HB_CHECK_CYCLES);

      for (genvar second = first + 1; second < LeftLanes; second++) begin : g_second
        localparam int SecondField = (slot < HB_PORTS) ?
            HB_PORTS * second + slot : HB_PORTS * (LeftLanes + second) + slot - HB_PORTS;

        a_bank_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            var_issue_valid |-> first_lane !=
            issue_ports[HB_SCHED_FIELD_W*SecondField+HB_SCHED_LANE_LSB+:HB_LANE_W]);
      end
    end
  end

  for (genvar first = 0; first < HB_MEAS_LANES; first++) begin : g_meas
    for (genvar second = first + 1; second < HB_MEAS_LANES; second++) begin : g_second
      a_meas_bank_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          var_issue_valid |-> issue_meas[HB_LANE_W*first+:HB_LANE_W] !=
          issue_meas[HB_LANE_W*second+:HB_LANE_W]);
    end
  end

  // bank port use
  a_v2c_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (v2c_rd & v2c_wr) == '0);

  a_c2v_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (c2v_rd & c2v_wr) == '0);

  a_one_memory_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(|v2c_rd && |c2v_rd));

  // A broadcast never writes the slot that a phase is reading, and a phase
  // never changes its slot.
  a_sched_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_wr_valid && sched_fetch |-> sc_wr_copy != sched_slot);

  a_sched_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) sched_fetch && $past(
      sched_fetch
  ) |-> $stable(
      sched_slot
  ));

  a_sched_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_wr_valid |-> int'(sc_wr_row) < HB_VAR_CYCLES);

endmodule

bind hb_emem hb_emem_chk u_emem_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase_start    (phase_start),
    .phase_kind     (phase_kind),
    .phase_done     (phase_done),
    .cnu_in_valid   (cnu_in_valid),
    .cnu_in_addr    (cnu_in_addr),
    .cnu_out_valid  (cnu_out_valid),
    .cnu_out_addr   (cnu_out_addr),
    .var_issue_valid(var_issue_valid),
    .var_issue_b    (var_issue_b),
    .vnu_in_valid   (vnu_in_valid),
    .vnu_in_b       (vnu_in_b),
    .vnu_out_valid  (vnu_out_valid),
    .vnu_out_b      (vnu_out_b),
    .par_valid      (par_valid),
    .issue_ports    (emem_ports_s0),
    .issue_meas     (emem_meas_s0),
    .prefetch_valid (u_sched.emem_prefetch_valid),
    .sched_fetch    (u_sched.emem_fetch_rd),
    .sched_slot     (sched_slot),
    .sc_wr_valid    (sc_wr_valid),
    .sc_wr_copy     (sc_wr_copy),
    .sc_wr_row      (sc_wr_row),
    .v2c_rd         (emem_v2c_rd),
    .v2c_wr         (emem_v2c_wr),
    .c2v_rd         (emem_c2v_rd),
    .c2v_wr         (emem_c2v_wr)
);
