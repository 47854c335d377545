// Assertions bound into hb_ctx
module hb_ctx_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  3:0] disp_stream,
    input logic [  1:0] disp_engine,
    input logic [127:0] cfg_epoch,
    input logic         ref_set_valid,
    input logic [  2:0] ref_set_copy,
    input logic         tab_rd_valid,
    input logic         tab_rd_ready,
    input logic [  3:0] tab_rd_stream,
    input logic [  2:0] tab_rd_copy,
    input logic [  7:0] tab_rd_word,
    input logic         tab_rsp_valid,
    input logic         tab_rsp_tag_err,
    input logic         syn_rd_valid,
    input logic         syn_rd_ready,
    input logic [  3:0] syn_rd_stream,
    input logic [  7:0] syn_rd_epoch,
    input logic [  3:0] syn_rd_slot,
    input logic [  1:0] syn_rd_word,
    input logic         syn_rsp_valid,
    input logic         syn_rsp_tag_err,
    input logic [  3:0] eng_wr_valid,
    input logic [  3:0] eng_start,
    input logic [  3:0] ctx_load_abort,
    input logic         ld_sched
);

  // engine words of one load: 24 event words, WIN0, WIN1, CLS0 to CLS2 and
  // the 144 schedule words when the engine does not hold the copy
  localparam int ShortLoadWords = 29;
  localparam int FullLoadWords = 173;

  logic       load_busy;
  logic [3:0] load_stream;
  logic [1:0] load_engine;
  logic [7:0] load_epoch;
  logic [2:0] load_copy;
  logic       load_error;
  logic [7:0] load_writes;
  logic       accept;

  assign accept = disp_valid && disp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy   <= 1'b0;
      load_stream <= '0;
      load_engine <= '0;
      load_epoch  <= '0;
      load_copy   <= '0;
      load_error  <= 1'b0;
      load_writes <= '0;
    end else begin
      if (accept) begin
        load_busy   <= 1'b1;
        load_stream <= disp_stream;
        load_engine <= disp_engine;
        load_epoch  <= cfg_epoch[disp_stream*8+:8];
        load_copy   <= ref_set_copy;
        load_error  <= 1'b0;
        load_writes <= '0;
      end else begin
        if (eng_start != 4'b0 || ctx_load_abort != 4'b0) load_busy <= 1'b0;
        if ((syn_rsp_valid && syn_rsp_tag_err) || (tab_rsp_valid && tab_rsp_tag_err)) begin
          load_error <= 1'b1;
        end
        if (eng_wr_valid != 4'b0) load_writes <= load_writes + 8'd1;
      end
    end
  end

  // one load at a time
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !load_busy)
  else $error("%m: dispatch taken during a load");

  a_ref_set :
  assert property (@(posedge clk) disable iff (!rst_n) ref_set_valid == accept)
  else $error("%m: reference set without a dispatch");

  // every request carries the tag of its window
  a_syn_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid |-> load_busy && syn_rd_stream == load_stream && syn_rd_epoch == load_epoch)
  else $error("%m: ring read without the window's stream and epoch");

  a_tab_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid |-> load_busy && tab_rd_stream == load_stream && tab_rd_copy == load_copy)
  else $error("%m: table read without the window's stream and copy");

  // request handshakes
  a_syn_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid && !syn_rd_ready |=> syn_rd_valid)
  else $error("%m: ring read withdrawn");

  // verilog_format: off
  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_rd_valid && !syn_rd_ready |=>
      $stable({syn_rd_stream, syn_rd_epoch, syn_rd_slot, syn_rd_word}))
  else $error("%m: ring read changed while waiting");

  a_tab_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid && !tab_rd_ready |=> tab_rd_valid)
  else $error("%m: table read withdrawn");

  a_tab_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_rd_valid && !tab_rd_ready |=> $stable({tab_rd_stream, tab_rd_copy, tab_rd_word}))
  else $error("%m: table read changed while waiting");
  // verilog_format: on

  // engine writes go to the engine being loaded
  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_wr_valid != 4'b0 |-> load_busy && eng_wr_valid == (4'b0001 << load_engine))
  else $error("%m: engine write outside the load or to another engine");

  // start only after a complete load, and never after a tag error
  a_start_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start != 4'b0 |-> load_busy && eng_start == (4'b0001 << load_engine))
  else $error("%m: start without a load or to another engine");

  a_start_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start != 4'b0 |-> int'(load_writes) == (ld_sched ? FullLoadWords : ShortLoadWords))
  else $error("%m: start before every word of the load was written");

  a_start_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start != 4'b0 |-> !load_error)
  else $error("%m: start after a tag error");

  a_abort_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load_abort != 4'b0 |-> load_busy && load_error &&
      ctx_load_abort == (4'b0001 << load_engine))
  else $error("%m: load abort without a tag error");

endmodule

bind hb_ctx hb_ctx_chk u_hb_ctx_chk (.*);
