// Bound checker of hb_ctab
module hb_ctab_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [ 127:0] ref_mask,
    input logic [  15:0] ref_clr,
    input logic          ref_set_valid,
    input logic [   3:0] ref_set_stream,
    input logic [   2:0] ref_set_copy,
    input logic [   7:0] copy_referenced,
    input logic [  63:0] copy_m,
    input logic [  71:0] copy_n,
    input logic [  31:0] copy_offset,
    input logic [  47:0] copy_gamma0,
    input logic [  55:0] copy_leglen,
    input logic [ 287:0] copy_prior,
    input logic [ 767:0] copy_gamma,
    input logic [1151:0] copy_soft,
    input logic          tabram_en,
    input logic          tabram_we,
    input logic [  10:0] tabram_addr,
    input logic [  63:0] tabram_wdata,
    input logic [  63:0] tabram_bmask,
    input logic          commit_valid,
    input logic          commit_ready,
    input logic          commit_busy,
    input logic [   1:0] commit_class,
    input logic          commit_end,
    input logic          bcast_start,
    input logic [  15:0] result,
    input logic [   3:0] active_index,
    input logic [   3:0] class_valid,
    input logic          tab_sram_read,
    input logic          sc_wr_valid,
    input logic [   2:0] sc_wr_copy,
    input logic [   5:0] sc_wr_row,
    input logic [   1:0] sc_wr_word,
    input logic [  63:0] sc_wr_data,
    input logic          tab_rd_valid,
    input logic [   3:0] tab_rd_stream,
    input logic [   2:0] tab_rd_copy,
    input logic [   7:0] tab_rd_word,
    input logic          tab_rsp_valid,
    input logic [  63:0] tab_rsp_data,
    input logic          host_req_valid,
    input logic          host_req_ready,
    input logic          host_rsp_valid,
    input logic          host_idle
);

  default clocking cb @(posedge clk);
  endclocking

  // mask bits fall on ref_clr
  for (genvar g_copy = 0; g_copy < 8; g_copy++) begin : g_copy_chk
    for (genvar g_stream = 0; g_stream < 16; g_stream++) begin : g_stream_chk
      a_mask_cleared_by_ref_clr :
      assert property (disable iff (!rst_n) $fell(
          ref_mask[16*g_copy+g_stream]
      ) |-> $past(
          ref_clr[g_stream]
      ));
      a_mask_set_by_ref_set :
      assert property (disable iff (!rst_n) $rose(
          ref_mask[16*g_copy+g_stream]
      ) |-> $past(
          ref_set_valid && ref_set_copy == g_copy && ref_set_stream == g_stream
      ));
    end

    // a referenced copy is never written
    a_params_unchanged_while_referenced :
    assert property (disable iff (!rst_n) copy_referenced[g_copy] |=> $stable(
        copy_m[8*g_copy+:8]
    ) && $stable(
        copy_n[9*g_copy+:9]
    ) && $stable(
        copy_offset[4*g_copy+:4]
    ) && $stable(
        copy_gamma0[6*g_copy+:6]
    ) && $stable(
        copy_leglen[7*g_copy+:7]
    ) && $stable(
        copy_prior[36*g_copy+:36]
    ) && $stable(
        copy_gamma[96*g_copy+:96]
    ));
    a_soft_unchanged_while_referenced :
    assert property (disable iff (!rst_n) copy_referenced[g_copy] |=> $stable(
        copy_soft[144*g_copy+:144]
    ));
  end
  a_sram_write_unreferenced :
  assert property (disable iff (!rst_n) tabram_en && tabram_we |-> !copy_referenced[tabram_addr[10:8]]);

  // commit busy from the request until its result
  a_commit_busy_after_request :
  assert property (disable iff (!rst_n) commit_valid && commit_ready |=> commit_busy);
  a_commit_busy_until_result :
  assert property (disable iff (!rst_n) commit_busy && !commit_end |=> commit_busy);
  a_commit_result_only_at_end :
  assert property (disable iff (!rst_n) !commit_end |=> $stable(result));
  a_active_only_at_end :
  assert property (disable iff (!rst_n) !commit_end |=> $stable(active_index));
  a_no_host_during_commit :
  assert property (disable iff (!rst_n) commit_busy |-> !host_req_ready && host_idle);
  a_no_sram_write_during_commit :
  assert property (disable iff (!rst_n) commit_busy |-> !(tabram_en && tabram_we));

  // fixed host read latency
  a_tab_rd_latency :
  assert property (disable iff (!rst_n) tab_rd_valid |-> ##2 tab_rsp_valid);
  a_tab_rsp_requested :
  assert property (disable iff (!rst_n) tab_rsp_valid |-> $past(tab_rd_valid, 2));
  // Soft prior words 147 to 149 of a referenced copy hold entry e in bits
  // [9(e mod 7)+8 : 9(e mod 7)] of word 147 + e div 7.
  localparam int SOFT_WORD = 147;

  logic [63:0] soft_expect;
  always_comb begin
    soft_expect = 64'd0;
    for (int e = 0; e < 16; e++) begin
      if (int'(tab_rd_word) == SOFT_WORD + e / 7)
        soft_expect[9*(e%7)+:9] = copy_soft[144*tab_rd_copy+9*e+:9];
    end
  end

  // verilog_format: off
  a_soft_word_data :
  assert property (disable iff (!rst_n)
                   tab_rd_valid && (int'(tab_rd_word) inside {[SOFT_WORD:SOFT_WORD+2]}) &&
                   ref_mask[{tab_rd_copy, tab_rd_stream}]
                   |-> ##2 tab_rsp_data == $past(soft_expect, 2));
  // verilog_format: on

  a_host_rsp_after_request :
  assert property (disable iff (!rst_n) host_rsp_valid |-> !$past(host_idle));
  a_host_req_when_idle :
  assert property (disable iff (!rst_n) host_req_valid && host_req_ready |-> host_idle);
  // commit ends apart from host access
  a_commit_end_host_idle :
  assert property (disable iff (!rst_n) commit_end |-> host_idle);

  // Commit time: the check pass, then the broadcast when there is one. A
  // schedule word read by an engine load takes the SRAM from both for a cycle.
  localparam int CHECK_CYCLES = 724;
  localparam int BCAST_CYCLES = 147;
  localparam int SCHED_WORDS = 144;

  logic [11:0] commit_cycles;
  logic [11:0] commit_stolen;
  logic        commit_broadcast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_cycles    <= 12'd0;
      commit_stolen    <= 12'd0;
      commit_broadcast <= 1'b0;
    end else if (commit_valid && commit_ready) begin
      commit_cycles    <= 12'd1;
      commit_stolen    <= 12'd0;
      commit_broadcast <= 1'b0;
    end else if (commit_busy) begin
      commit_cycles <= commit_cycles + 12'd1;
      commit_stolen <= commit_stolen + 12'(tab_sram_read);
      if (bcast_start) commit_broadcast <= 1'b1;
    end
  end

  a_commit_time_min :
  assert property (disable iff (!rst_n) commit_end |->
      commit_cycles >= 12'(CHECK_CYCLES) + (commit_broadcast ? 12'(BCAST_CYCLES) : 12'd0));
  a_commit_time_max :
  assert property (disable iff (!rst_n) commit_end |-> commit_cycles <= 12'(CHECK_CYCLES) +
      (commit_broadcast ? 12'(BCAST_CYCLES) : 12'd0) + commit_stolen);

  // The broadcast sends the 144 words of the committed shadow copy in table
  // order, while no window references that copy.
  logic [7:0] bcast_next;
  logic       bcast_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_next <= 8'd0;
      bcast_open <= 1'b0;
    end else if (bcast_start) begin
      bcast_next <= 8'd0;
      bcast_open <= 1'b1;
    end else if (sc_wr_valid) begin
      bcast_next <= bcast_next + 8'd1;
      if (bcast_next == 8'(SCHED_WORDS - 1)) bcast_open <= 1'b0;
    end
  end

  a_bcast_in_commit :
  assert property (disable iff (!rst_n) sc_wr_valid |-> commit_busy && bcast_open);
  a_bcast_in_order :
  assert property (disable iff (!rst_n) sc_wr_valid |-> {sc_wr_row, sc_wr_word} == bcast_next);
  a_bcast_shadow_copy :
  assert property (disable iff (!rst_n)
      sc_wr_valid |-> sc_wr_copy == {commit_class, !active_index[commit_class]});
  a_bcast_copy_unreferenced :
  assert property (disable iff (!rst_n) sc_wr_valid |-> !copy_referenced[sc_wr_copy]);
  a_bcast_whole :
  assert property (disable iff (!rst_n) commit_end && commit_broadcast |-> sc_wr_valid &&
      (bcast_next == 8'(SCHED_WORDS - 1)));

  // Mirror of the schedule words written into the SRAM. Every broadcast half
  // that was written since reset must carry the written value.
  logic [63:0] mirror         [2048];
  logic [ 1:0] mirror_known   [2048];
  logic [10:0] bcast_addr;
  logic        bcast_word_bad;

  assign bcast_addr = {sc_wr_copy, sc_wr_row, sc_wr_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < 2048; a++) mirror_known[a] <= 2'b00;
    end else if (tabram_en && tabram_we) begin
      for (int h = 0; h < 2; h++) begin
        if (tabram_bmask[32*h]) begin
          mirror[tabram_addr][32*h+:32] <= tabram_wdata[32*h+:32];
          mirror_known[tabram_addr][h]  <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    bcast_word_bad = 1'b0;
    for (int h = 0; h < 2; h++) begin
      if (sc_wr_valid && mirror_known[bcast_addr][h] &&
          (sc_wr_data[32*h+:32] != mirror[bcast_addr][32*h+:32]))
        bcast_word_bad = 1'b1;
    end
  end

  a_bcast_data :
  assert property (disable iff (!rst_n) !bcast_word_bad);

  // The engines hold the schedule of every active copy: no schedule write to
  // a copy since its last broadcast, and none since reset without one.
  logic [7:0] copy_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_stale <= 8'hFF;
    end else begin
      if (sc_wr_valid && (bcast_next == 8'(SCHED_WORDS - 1))) copy_stale[sc_wr_copy] <= 1'b0;
      if (tabram_en && tabram_we) copy_stale[tabram_addr[10:8]] <= 1'b1;
    end
  end

  for (genvar g_class = 0; g_class < 4; g_class++) begin : g_class_chk
    a_active_schedule_broadcast :
    assert property (disable iff (!rst_n) class_valid[g_class] |-> !copy_stale[{
      2'(g_class), active_index[g_class]
    }]);
  end

endmodule

bind hb_ctab hb_ctab_chk u_hb_ctab_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ref_mask       (ref_mask_q),
    .ref_clr        (ref_clr),
    .ref_set_valid  (ref_set_valid),
    .ref_set_stream (ref_set_stream),
    .ref_set_copy   (ref_set_copy),
    .copy_referenced(copy_referenced),
    .copy_m         (copy_m_q),
    .copy_n         (copy_n_q),
    .copy_offset    (copy_offset_q),
    .copy_gamma0    (copy_gamma0_q),
    .copy_leglen    (copy_leglen_q),
    .copy_prior     (copy_prior_q),
    .copy_gamma     (copy_gamma_q),
    .copy_soft      (copy_soft),
    .tabram_en      (tabram_en),
    .tabram_we      (tabram_we),
    .tabram_addr    (tabram_addr),
    .tabram_wdata   (tabram_wdata),
    .tabram_bmask   (tabram_bmask),
    .commit_valid   (commit_valid),
    .commit_ready   (commit_ready),
    .commit_busy    (commit_busy_q),
    .commit_class   (commit_class_q),
    .commit_end     (commit_end),
    .bcast_start    (bcast_start),
    .result         (result_q),
    .active_index   (active_index_q),
    .class_valid    (class_valid_q),
    .tab_sram_read  (tab_sram_read),
    .sc_wr_valid    (ctab_sc_wr_valid),
    .sc_wr_copy     (ctab_sc_wr_copy),
    .sc_wr_row      (ctab_sc_wr_row),
    .sc_wr_word     (ctab_sc_wr_word),
    .sc_wr_data     (ctab_sc_wr_data),
    .tab_rd_valid   (tab_rd_valid),
    .tab_rd_stream  (tab_rd_stream),
    .tab_rd_copy    (tab_rd_copy),
    .tab_rd_word    (tab_rd_word),
    .tab_rsp_valid  (tab_rsp_valid),
    .tab_rsp_data   (tab_rsp_data),
    .host_req_valid (host_req_valid),
    .host_req_ready (host_req_ready),
    .host_rsp_valid (host_rsp_valid),
    .host_idle      (host_idle)
);
