// Bound checker of hb_ctx_codes
module hb_ctx_codes_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cd_start,
    input logic       cd_halt,
    input logic       cd_throttle,
    input logic       cd_rd_valid,
    input logic [3:0] cd_rd_slot,
    input logic       cd_rd_ready,
    input logic       cd_rsp_valid,
    input logic       cd_row_take,
    input logic       cd_done,
    input logic       code_soft,
    input logic [3:0] code_issued,
    input logic [3:0] code_received,
    input logic [3:0] code_written,
    input logic [1:0] held_count,
    input logic       rsp_good,
    input logic       rsp_held,
    input logic       row_taken,
    input logic       from_held
);
  localparam int Rounds = 8;
  localparam int Depth = 2;

  int in_flight;
  assign in_flight = int'(code_issued) - int'(code_received);

  // verilog_format: off
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_rd_valid && !cd_rd_ready |=> cd_rd_valid && $stable(cd_rd_slot))
  else $error("%m: code read withdrawn or changed while waiting");

  a_rd_soft :
  assert property (@(posedge clk) disable iff (!rst_n) cd_rd_valid |-> code_soft && !cd_start)
  else $error("%m: code read outside a soft window");

  a_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight >= 0 && int'(code_issued) <= Rounds && code_written <= code_received)
  else $error("%m: code answer without a read, or more than %0d reads", Rounds);

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cd_rsp_valid |-> in_flight > 0)
  else $error("%m: code answer routed to a sequencer with no read on its way");

  // the buffer never overflows, and a restore leaves room for every answer
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(held_count) <= Depth &&
      !(rsp_held && int'(held_count) == Depth && !(row_taken && from_held)))
  else $error("%m: code row buffer overflow");

  a_throttle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_throttle && !cd_start |-> int'(held_count) + in_flight + int'(cd_rd_valid) <= Depth)
  else $error("%m: restore has more code reads on their way than the buffer holds");

  // In a new load the wide port takes every code row in the cycle it returns.
  a_new_rows_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cd_throttle && !cd_halt && rsp_good |-> cd_row_take && !from_held)
  else $error("%m: code row of a new window not written as it returned");

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_done |-> !code_soft || (int'(code_written) == Rounds && held_count == 2'd0))
  else $error("%m: code rows reported done with rows missing");
  // verilog_format: on

endmodule

bind hb_ctx_codes hb_ctx_codes_chk u_hb_ctx_codes_chk (.*);
