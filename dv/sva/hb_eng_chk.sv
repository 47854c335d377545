// Bound checker of one engine
module hb_eng_chk (
    input logic clk,
    input logic rst_n,

    input logic        eng_start,
    input logic        eng_resume,
    input logic        eng_wr_valid,
    input logic [10:0] eng_wr_addr,
    input logic        eng_rd_valid,
    input logic        eng_rd_data_valid,
    input logic [ 1:0] eng_state,
    input logic [63:0] eng_win,
    input logic        eng_iter_tick,
    input logic        eng_leg_tick,
    input logic        eng_done,
    input logic [23:0] eng_result,

    input logic         eng_cx_wr_valid,
    input logic [  7:0] eng_cx_wr_row,
    input logic         eng_cx_rd_valid,
    input logic [  7:0] eng_cx_rd_row,
    input logic         eng_cx_rd_data_valid,
    input logic [767:0] eng_cx_rd_data,

    input logic       eng_sc_wr_valid,
    input logic [2:0] eng_sc_wr_copy,

    input logic dec_cx_rd,
    input logic dec_acc_rd,
    input logic dec_ram_we,
    input logic marg_cx_wr,
    input logic marg_phase_wr,
    input logic code_wr,
    input logic [143:0] soft_table,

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

  localparam int RowKindLsb = HB_VCYC_W;

  function automatic logic load_word(input logic [HB_EACC_ADDR_W-1:0] addr);
    return (int'(addr) >= int'(HB_EA_SYN) && int'(addr) < int'(HB_EA_SYN) + HB_CHECK_CYCLES) ||
        (int'(addr) >= int'(HB_EA_WIN0) && int'(addr) <= int'(HB_EA_SOFT2));
  endfunction

  function automatic logic soft_word(input logic [HB_EACC_ADDR_W-1:0] addr);
    return int'(addr) >= int'(HB_EA_SOFT0) && int'(addr) <= int'(HB_EA_SOFT2);
  endfunction

  function automatic logic code_row(input logic [HB_ECX_ROW_W-1:0] row);
    return row[HB_ECX_ROW_W-1:HB_ECX_ROUND_W] == HB_ECX_CODE[HB_ECX_ROW_W-1:HB_ECX_ROUND_W];
  endfunction

  function automatic logic row_legal(input logic [HB_ECX_ROW_W-1:0] row);
    logic [HB_ECX_ROW_W-1:0] kind = row & ~((1 << RowKindLsb) - 1);
    return int'(row[RowKindLsb-1:0]) < HB_VAR_CYCLES &&
        (kind == HB_ECX_MARG || kind == HB_ECX_DEC_SOL || kind == HB_ECX_DEC_UNC);
  endfunction

  wire finished = eng_state inside {HB_ESTATE_DONE, HB_ESTATE_STOPPED};
  wire loadable = eng_state inside {HB_ESTATE_IDLE, HB_ESTATE_STOPPED};

  // access port use: the next window's events and parameters may be written
  // while a stopped window is saved
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_wr_valid |-> eng_state == HB_ESTATE_IDLE ||
      (eng_state == HB_ESTATE_STOPPED && load_word(
      eng_wr_addr
  )));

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

  // wide context port use: code rows may be written beside a save
  a_cx_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cx_wr_valid |-> (eng_state == HB_ESTATE_IDLE && row_legal(
      eng_cx_wr_row
  )) || (loadable && code_row(
      eng_cx_wr_row
  )));

  a_cx_read_finished :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cx_rd_valid |-> finished && (row_legal(
      eng_cx_rd_row
  ) || code_row(
      eng_cx_rd_row
  )));

  a_code_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cx_rd_data_valid && $past(
      code_row(eng_cx_rd_row), HB_ECX_RD_LAT
  ) |-> eng_cx_rd_data == '0);

  a_cx_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cx_rd_data_valid == $past(
      eng_cx_rd_valid, HB_ECX_RD_LAT
  ));

  // one decision memory port
  a_dec_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_cx_rd && dec_acc_rd));

  // Nothing that a save reads changes while the engine is done or stopped,
  // whatever the overlapped load writes.
  a_context_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> !dec_ram_we && !marg_cx_wr && !marg_phase_wr);

  // The code memory and the soft table are taken only while idle or stopped,
  // so a running window looks up exactly what was there at its start.
  a_code_write_loadable :
  assert property (@(posedge clk) disable iff (!rst_n) code_wr |-> loadable);

  a_soft_table_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_state == HB_ESTATE_RUNNING && $past(
      eng_state
  ) == HB_ESTATE_RUNNING |-> $stable(
      soft_table
  ));

  // A soft window starts or resumes only once all eight code rows and the
  // three soft table words have been written since the engine's previous
  // start or resume. A restore or a load that left out a round would
  // otherwise look up the codes of another window.
  logic [HB_ROUNDS-1:0] code_written;
  logic [HB_SOFT_WORDS-1:0] soft_written;
  logic [HB_ROUNDS-1:0] code_written_now;
  logic [HB_SOFT_WORDS-1:0] soft_written_now;
  wire soft_start = (eng_start || eng_resume) && eng_win[HB_WIN0_SOFT_BIT];

  always_comb begin
    code_written_now = code_written;
    soft_written_now = soft_written;
    if (eng_cx_wr_valid && loadable && code_row(eng_cx_wr_row)) begin
      code_written_now[eng_cx_wr_row[HB_ECX_ROUND_W-1:0]] = 1'b1;
    end
    if (eng_wr_valid && loadable && soft_word(eng_wr_addr)) begin
      soft_written_now[int'(eng_wr_addr)-int'(HB_EA_SOFT0)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_written <= '0;
      soft_written <= '0;
    end else if (eng_start || eng_resume) begin
      code_written <= '0;
      soft_written <= '0;
    end else begin
      code_written <= code_written_now;
      soft_written <= soft_written_now;
    end
  end

  a_soft_codes_written :
  assert property (@(posedge clk) disable iff (!rst_n) soft_start |-> &code_written_now);

  a_soft_table_written :
  assert property (@(posedge clk) disable iff (!rst_n) soft_start |-> &soft_written_now);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) finished && $past(
      finished
  ) |-> $stable(
      eng_result
  ));

  // The code tables never broadcast into the slot of the window that the
  // engine holds, from its start or resume until it is released. An
  // overlapped load may change WIN0 while the window is stopped, so the slot
  // is taken at the start.
  logic [HB_COPY_W-1:0] hold_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_slot <= '0;
    else if (eng_state == HB_ESTATE_IDLE && (eng_start || eng_resume))
      hold_slot <= eng_win[HB_WIN0_COPY_LSB+:HB_COPY_W];
  end

  a_sc_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sc_wr_valid && eng_state != HB_ESTATE_IDLE |-> eng_sc_wr_copy != hold_slot);

  a_sc_not_starting :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sc_wr_valid && (eng_start || eng_resume) |->
      eng_sc_wr_copy != eng_win[HB_WIN0_COPY_LSB+:HB_COPY_W]);

  // An abort taken at the end of a variable pass sends the engine to IDLE in
  // the cycle of that pass's tick. The iteration ran, so the tick stands.
  a_tick_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_iter_tick |-> eng_state == HB_ESTATE_RUNNING
      || (eng_state == HB_ESTATE_IDLE && $past(
      eng_state
  ) == HB_ESTATE_RUNNING));

  a_leg_tick_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_leg_tick |-> eng_state == HB_ESTATE_RUNNING);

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
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_start           (eng_start),
    .eng_resume          (eng_resume),
    .eng_wr_valid        (eng_wr_valid),
    .eng_wr_addr         (eng_wr_addr),
    .eng_rd_valid        (eng_rd_valid),
    .eng_rd_data_valid   (eng_rd_data_valid),
    .eng_state           (eng_state),
    .eng_win             (eng_win),
    .eng_iter_tick       (eng_iter_tick),
    .eng_leg_tick        (eng_leg_tick),
    .eng_done            (eng_done),
    .eng_result          (eng_result),
    .eng_cx_wr_valid     (eng_cx_wr_valid),
    .eng_cx_wr_row       (eng_cx_wr_row),
    .eng_cx_rd_valid     (eng_cx_rd_valid),
    .eng_cx_rd_row       (eng_cx_rd_row),
    .eng_cx_rd_data_valid(eng_cx_rd_data_valid),
    .eng_cx_rd_data      (eng_cx_rd_data),
    .eng_sc_wr_valid     (eng_sc_wr_valid),
    .eng_sc_wr_copy      (eng_sc_wr_copy),
    .dec_cx_rd           (u_relay.u_dec.rly_cx_rd),
    .dec_acc_rd          (u_relay.u_dec.rly_acc_rd),
    .dec_ram_we          (u_relay.u_dec.rly_ram_we),
    .marg_cx_wr          (u_vnu.cx_wr_valid),
    .marg_phase_wr       (u_vnu.vnu_marg_write_s5),
    .code_wr             (u_vnu.code_wr_valid),
    .soft_table          (u_vnu.vnu_soft_table),
    .v2c_rd              (u_emem.emem_v2c_rd),
    .v2c_rd_addr         (u_emem.emem_chk_addr_s0),
    .v2c_wr              (u_emem.emem_v2c_wr),
    .v2c_wr_addr         (u_emem.emem_wr_addr_s6),
    .c2v_rd              (u_emem.emem_c2v_rd),
    .c2v_rd_addr         (u_emem.emem_c2v_rd_addr),
    .c2v_wr              (u_emem.emem_c2v_wr),
    .c2v_wr_addr         (u_emem.cnu_out_addr)
);
