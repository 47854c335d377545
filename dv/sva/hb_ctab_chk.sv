// Bound checker of hb_ctab: reference masks, copy protection, commit and read timing.
module hb_ctab_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] ref_mask,
    input logic [ 15:0] ref_clr,
    input logic         ref_set_valid,
    input logic [  3:0] ref_set_stream,
    input logic [  2:0] ref_set_copy,
    input logic [  7:0] copy_referenced,
    input logic [ 63:0] copy_m,
    input logic [ 71:0] copy_n,
    input logic [ 31:0] copy_offset,
    input logic [ 47:0] copy_gamma0,
    input logic [ 55:0] copy_leglen,
    input logic [287:0] copy_prior,
    input logic [767:0] copy_gamma,
    input logic         tabram_en,
    input logic         tabram_we,
    input logic [ 10:0] tabram_addr,
    input logic         commit_valid,
    input logic         commit_ready,
    input logic         commit_busy,
    input logic         check_done,
    input logic [ 15:0] result,
    input logic         tab_rd_valid,
    input logic         tab_rsp_valid,
    input logic         host_req_valid,
    input logic         host_req_ready,
    input logic         host_rsp_valid,
    input logic         host_idle
);

  default clocking cb @(posedge clk);
  endclocking

  // a mask bit falls only with ref_clr of its stream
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
  end
  a_sram_write_unreferenced :
  assert property (disable iff (!rst_n) tabram_en && tabram_we |-> !copy_referenced[tabram_addr[10:8]]);

  // commit busy from the request until its result
  a_commit_busy_after_request :
  assert property (disable iff (!rst_n) commit_valid && commit_ready |=> commit_busy);
  a_commit_busy_until_result :
  assert property (disable iff (!rst_n) commit_busy && !check_done |=> commit_busy);
  a_commit_result_only_at_end :
  assert property (disable iff (!rst_n) !check_done |=> $stable(result));
  a_no_host_during_commit :
  assert property (disable iff (!rst_n) commit_busy |-> !host_req_ready && host_idle);
  a_no_sram_write_during_commit :
  assert property (disable iff (!rst_n) commit_busy |-> !(tabram_en && tabram_we));

  // fixed read latency, one host access at a time
  a_tab_rd_latency :
  assert property (disable iff (!rst_n) tab_rd_valid |-> ##2 tab_rsp_valid);
  a_tab_rsp_requested :
  assert property (disable iff (!rst_n) tab_rsp_valid |-> $past(tab_rd_valid, 2));
  a_host_rsp_after_request :
  assert property (disable iff (!rst_n) host_rsp_valid |-> !$past(host_idle));
  a_host_req_when_idle :
  assert property (disable iff (!rst_n) host_req_valid && host_req_ready |-> host_idle);
  // a commit never ends beside a host access, so their errors never meet
  a_commit_end_host_idle :
  assert property (disable iff (!rst_n) check_done |-> host_idle);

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
    .tabram_en      (tabram_en),
    .tabram_we      (tabram_we),
    .tabram_addr    (tabram_addr),
    .commit_valid   (commit_valid),
    .commit_ready   (commit_ready),
    .commit_busy    (commit_busy_q),
    .check_done     (check_done),
    .result         (result_q),
    .tab_rd_valid   (tab_rd_valid),
    .tab_rsp_valid  (tab_rsp_valid),
    .host_req_valid (host_req_valid),
    .host_req_ready (host_req_ready),
    .host_rsp_valid (host_rsp_valid),
    .host_idle      (host_idle)
);
