// Bound checker of hb_cnu
module hb_cnu_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          cnu_in_valid,
    input logic [   4:0] cnu_in_addr,
    input logic [3071:0] cnu_in_v2c,
    input logic          cnu_out_valid,
    input logic [   4:0] cnu_out_addr,
    input logic [3071:0] cnu_out_c2v,
    input logic          cnu_integrity_err
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MESSAGES = HB_BANK_BUS_W / HB_MSG_W;

  function automatic logic bus_has_invalid(input logic [HB_BANK_BUS_W-1:0] bus);
    logic found = 1'b0;
    for (int message = 0; message < MESSAGES; message++) begin
      if (bus[HB_MSG_W*message+HB_MSG_EXN_LSB+:HB_EXN_W] == HB_EXN_INVALID) found = 1'b1;
    end
    return found;
  endfunction

  // canonical encodings
  function automatic logic bus_canonical(input logic [HB_BANK_BUS_W-1:0] bus);
    logic ok = 1'b1;
    for (int message = 0; message < MESSAGES; message++) begin
      logic [HB_MSG_W-1:0] value = bus[HB_MSG_W*message+:HB_MSG_W];
      case (value[HB_MSG_EXN_LSB+:HB_EXN_W])
        HB_EXN_ZERO: if (value != HB_MSG_ZERO) ok = 1'b0;
        HB_EXN_NORMAL: if (value[HB_MAG_W-1:0] == '0) ok = 1'b0;
        HB_EXN_INF: if (value[HB_MAG_W-1:0] != '0) ok = 1'b0;
        default: ok = 1'b0;
      endcase
    end
    return ok;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // latency and address
  a_out_follows_in :
  assert property (cnu_in_valid |-> ##HB_CNU_LAT cnu_out_valid);
  a_out_has_in :
  assert property (cnu_out_valid |-> $past(cnu_in_valid, HB_CNU_LAT));
  a_out_addr :
  assert property (cnu_out_valid |-> cnu_out_addr == $past(cnu_in_addr, HB_CNU_LAT));
  a_in_addr_range :
  assert property (cnu_in_valid |-> int'(cnu_in_addr) < HB_CHECK_CYCLES);

  // output encoding
  a_no_invalid_out :
  assert property (cnu_out_valid |-> !bus_has_invalid(cnu_out_c2v));
  a_canonical_out :
  assert property (cnu_out_valid |-> bus_canonical(cnu_out_c2v));

  // integrity error
  a_integrity_raised :
  assert property (cnu_in_valid && bus_has_invalid(cnu_in_v2c) |-> ##HB_CNU_LAT cnu_integrity_err);
  a_integrity_cause :
  assert property (cnu_integrity_err |-> $past(
      cnu_in_valid, HB_CNU_LAT
  ) && $past(
      bus_has_invalid(cnu_in_v2c), HB_CNU_LAT
  ));

  a_control_known :
  assert property (!$isunknown({cnu_out_valid, cnu_integrity_err}));

endmodule

bind hb_cnu hb_cnu_chk u_cnu_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cnu_in_valid     (cnu_in_valid),
    .cnu_in_addr      (cnu_in_addr),
    .cnu_in_v2c       (cnu_in_v2c),
    .cnu_out_valid    (cnu_out_valid),
    .cnu_out_addr     (cnu_out_addr),
    .cnu_out_c2v      (cnu_out_c2v),
    .cnu_integrity_err(cnu_integrity_err)
);
