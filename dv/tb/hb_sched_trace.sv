// Dispatch and preemption trace of hb_sched (+sched_trace=<file>)
module hb_sched_trace (
    input wire clk,
    input wire rst_n,

    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [ 63:0] cfg_weight,
    input wire [127:0] cfg_cap,
    input wire [383:0] cfg_period,

    input wire        win_valid,
    input wire [ 3:0] win_stream,
    input wire [15:0] win_wseq,
    input wire [ 7:0] win_erase,
    input wire [ 2:0] win_lag,

    input wire        disp_valid,
    input wire        disp_ready,
    input wire [ 3:0] disp_stream,
    input wire [ 1:0] disp_engine,
    input wire [15:0] disp_wseq,
    input wire        disp_resume,

    input wire        trunc_valid,
    input wire        trunc_ready,
    input wire [ 3:0] trunc_stream,
    input wire [15:0] trunc_wseq,
    input wire        trunc_saved,

    input wire [7:0] eng_state,
    input wire [3:0] eng_iter_tick,
    input wire [3:0] eng_leg_tick,
    input wire [3:0] eng_done,
    input wire [3:0] eng_stop_req,
    input wire [3:0] eng_trunc_req,
    input wire [3:0] eng_abort_req,
    input wire [3:0] load_abort_req,
    input wire [3:0] eng_stop_drop,

    input wire [ 3:0] ctx_load_abort,
    input wire [27:0] ctx_eng_leglen,
    input wire        save_done_valid,
    input wire [ 3:0] save_done_stream,
    input wire        ctx_drop_valid,
    input wire [ 3:0] ctx_drop_stream,
    input wire [15:0] sched_halt_set,
    input wire        cmt_done_valid,
    input wire [ 3:0] cmt_done_stream,

    input wire [15:0] stream_late,
    input wire [15:0] stream_active,
    input wire [15:0] cnt_iter_inc,
    input wire [15:0] cnt_preempt_inc,

    input wire         sched_replenish,
    input wire [191:0] sched_deficit_next,
    input wire [191:0] sched_balance_next
);
  localparam integer STREAMS = 16;
  localparam integer ENGINES = 4;
  localparam integer DEFICIT_W = 12;

  integer                  file = 0;
  longint unsigned         cycle = 0;
  bit                      started = 1'b0;

  logic            [ 15:0] last_enabled;
  logic            [ 63:0] last_weight;
  logic            [127:0] last_cap;
  logic            [383:0] last_period;
  logic            [  7:0] last_state;
  logic            [ 27:0] last_leglen;
  logic            [  3:0] last_stop;
  logic            [  3:0] last_trunc;
  logic            [  3:0] last_abort;
  logic            [  3:0] last_load_abort;
  logic            [ 15:0] last_late;
  bit                      last_disp_offer;
  logic            [ 22:0] last_disp_payload;
  bit                      last_trunc_offer;
  bit                      last_disp_ready;
  bit                      last_trunc_ready;

  initial begin
    string path;
    if ($value$plusargs("sched_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "hb_sched_trace: cannot write %s", path);
    end
  end

  final
    if (file != 0) begin
      $fdisplay(file, "%0d END", cycle);
      $fclose(file);
    end

  // Configuration is written in full on the first cycle out of reset and
  // then on every change, so the trace alone gives every scheduler input.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (file != 0 && !rst_n) begin
      if (started) $fdisplay(file, "%0d RESET", cycle);
      started <= 1'b0;
    end else if (file != 0) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (!started || cfg_enabled[s] != last_enabled[s])
          $fdisplay(file, "%0d CFG_EN %0d %0d", cycle, s, cfg_enabled[s]);
        if (!started || cfg_weight[4*s+:4] != last_weight[4*s+:4])
          $fdisplay(file, "%0d CFG_WEIGHT %0d %0d", cycle, s, cfg_weight[4*s+:4]);
        if (!started || cfg_cap[8*s+:8] != last_cap[8*s+:8])
          $fdisplay(file, "%0d CFG_CAP %0d %0d", cycle, s, cfg_cap[8*s+:8]);
        if (!started || cfg_period[24*s+:24] != last_period[24*s+:24])
          $fdisplay(file, "%0d CFG_PERIOD %0d %0d", cycle, s, cfg_period[24*s+:24]);
        if (cfg_enable_pulse[s]) $fdisplay(file, "%0d ENABLE %0d", cycle, s);
        if (cfg_disable_pulse[s]) $fdisplay(file, "%0d DISABLE %0d", cycle, s);
        if (sched_halt_set[s]) $fdisplay(file, "%0d HALT %0d", cycle, s);
        if (cnt_iter_inc[s]) $fdisplay(file, "%0d CNT_ITER %0d", cycle, s);
        if (cnt_preempt_inc[s]) $fdisplay(file, "%0d CNT_PREEMPT %0d", cycle, s);
        if (started && stream_late[s] != last_late[s])
          $fdisplay(file, "%0d LATE %0d %0d", cycle, s, stream_late[s]);
      end

      // windows and handshakes
      if (!started || disp_ready != last_disp_ready)
        $fdisplay(file, "%0d DISP_READY %0d", cycle, disp_ready);
      if (!started || trunc_ready != last_trunc_ready)
        $fdisplay(file, "%0d TRUNC_READY %0d", cycle, trunc_ready);
      if (win_valid)
        $fdisplay(file, "%0d WIN %0d %0d %0d %0d", cycle, win_stream, win_wseq, win_lag, win_erase);
      if (disp_valid &&
          (!last_disp_offer || {disp_stream, disp_engine, disp_wseq, disp_resume} != last_disp_payload))
        $fdisplay(
            file,
            "%0d DISP_OFFER %0d %0d %0d %0d",
            cycle,
            disp_stream,
            disp_engine,
            disp_wseq,
            disp_resume
        );
      if (disp_valid && disp_ready)
        $fdisplay(
            file,
            "%0d DISP %0d %0d %0d %0d",
            cycle,
            disp_stream,
            disp_engine,
            disp_wseq,
            disp_resume
        );
      if (trunc_valid && !last_trunc_offer)
        $fdisplay(
            file, "%0d TRUNC_OFFER %0d %0d %0d", cycle, trunc_stream, trunc_wseq, trunc_saved
        );
      if (trunc_valid && trunc_ready)
        $fdisplay(file, "%0d TRUNC %0d %0d %0d", cycle, trunc_stream, trunc_wseq, trunc_saved);
      if (save_done_valid) $fdisplay(file, "%0d SAVE_DONE %0d", cycle, save_done_stream);
      if (ctx_drop_valid) $fdisplay(file, "%0d DROP %0d", cycle, ctx_drop_stream);
      if (cmt_done_valid) $fdisplay(file, "%0d CMT_DONE %0d", cycle, cmt_done_stream);

      // engines
      for (int e = 0; e < ENGINES; e++) begin
        if (!started || eng_state[2*e+:2] != last_state[2*e+:2])
          $fdisplay(file, "%0d ESTATE %0d %0d", cycle, e, eng_state[2*e+:2]);
        if (!started || ctx_eng_leglen[7*e+:7] != last_leglen[7*e+:7])
          $fdisplay(file, "%0d LEGLEN %0d %0d", cycle, e, ctx_eng_leglen[7*e+:7]);
        if (eng_iter_tick[e]) $fdisplay(file, "%0d ITER %0d", cycle, e);
        if (eng_leg_tick[e]) $fdisplay(file, "%0d LEG %0d", cycle, e);
        if (eng_done[e]) $fdisplay(file, "%0d EDONE %0d", cycle, e);
        if (ctx_load_abort[e]) $fdisplay(file, "%0d LOAD_ABORT %0d", cycle, e);
        if (eng_stop_req[e] && !(started && last_stop[e]))
          $fdisplay(file, "%0d STOP_REQ %0d", cycle, e);
        if (eng_trunc_req[e] && !(started && last_trunc[e]))
          $fdisplay(file, "%0d TRUNC_REQ %0d", cycle, e);
        if (eng_abort_req[e] && !(started && last_abort[e]))
          $fdisplay(file, "%0d ABORT_REQ %0d", cycle, e);
        if (load_abort_req[e] && !(started && last_load_abort[e]))
          $fdisplay(file, "%0d LOAD_ABORT_REQ %0d", cycle, e);
        if (eng_stop_drop[e]) $fdisplay(file, "%0d STOP_DROP %0d", cycle, e);
      end

      // Top-ups, and every stream's deficit and balance as they stand at the
      // end of a cycle with a top-up, a dispatch or a new stop request.
      if (sched_replenish) $fdisplay(file, "%0d TOPUP", cycle);
      if (sched_replenish || (disp_valid && disp_ready) ||
          ((eng_stop_req & ~(started ? last_stop : 4'b0)) != 4'b0)) begin
        string deficits;
        string balances;
        logic signed [DEFICIT_W-1:0] deficit;
        logic signed [DEFICIT_W-1:0] balance;
        deficits = "";
        balances = "";
        for (int s = 0; s < STREAMS; s++) begin
          deficit = sched_deficit_next[DEFICIT_W*s+:DEFICIT_W];
          balance = sched_balance_next[DEFICIT_W*s+:DEFICIT_W];
          deficits = {deficits, $sformatf(" %0d", deficit)};
          balances = {balances, $sformatf(" %0d", balance)};
        end
        $fdisplay(file, "%0d DEFICITS%s", cycle, deficits);
        $fdisplay(file, "%0d BALANCES%s", cycle, balances);
      end

      // keep the file current, so a run stopped by an assertion leaves its trace
      if (cycle % 1024 == 0) $fflush(file);
      started <= 1'b1;
    end
    last_enabled <= cfg_enabled;
    last_weight <= cfg_weight;
    last_cap <= cfg_cap;
    last_period <= cfg_period;
    last_state <= eng_state;
    last_leglen <= ctx_eng_leglen;
    last_stop <= eng_stop_req;
    last_trunc <= eng_trunc_req;
    last_abort <= eng_abort_req;
    last_load_abort <= load_abort_req;
    last_late <= stream_late;
    last_disp_offer <= disp_valid && !disp_ready;
    last_disp_payload <= {disp_stream, disp_engine, disp_wseq, disp_resume};
    last_trunc_offer <= trunc_valid && !trunc_ready;
    last_disp_ready <= disp_ready;
    last_trunc_ready <= trunc_ready;
  end

endmodule

bind hb_sched hb_sched_trace u_sched_trace (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_enabled      (cfg_enabled),
    .cfg_enable_pulse (cfg_enable_pulse),
    .cfg_disable_pulse(cfg_disable_pulse),
    .cfg_weight       (cfg_weight),
    .cfg_cap          (cfg_cap),
    .cfg_period       (cfg_period),
    .win_valid        (win_valid),
    .win_stream       (win_stream),
    .win_wseq         (win_wseq),
    .win_erase        (win_erase),
    .win_lag          (win_lag),
    .disp_valid       (disp_valid),
    .disp_ready       (disp_ready),
    .disp_stream      (disp_stream),
    .disp_engine      (disp_engine),
    .disp_wseq        (disp_wseq),
    .disp_resume      (disp_resume),
    .trunc_valid      (trunc_valid),
    .trunc_ready      (trunc_ready),
    .trunc_stream     (trunc_stream),
    .trunc_wseq       (trunc_wseq),
    .trunc_saved      (trunc_saved),
    .eng_state        (eng_state),
    .eng_iter_tick    (eng_iter_tick),
    .eng_leg_tick     (eng_leg_tick),
    .eng_done         (eng_done),
    .eng_stop_req     (eng_stop_req),
    .eng_trunc_req    (eng_trunc_req),
    .eng_abort_req    (eng_abort_req),
    .load_abort_req   (load_abort_req),
    .eng_stop_drop    (eng_stop_drop),
    .ctx_load_abort   (ctx_load_abort),
    .ctx_eng_leglen   (eng_leglen),
    .save_done_valid  (save_done_valid),
    .save_done_stream (save_done_stream),
    .ctx_drop_valid   (ctx_drop_valid),
    .ctx_drop_stream  (ctx_drop_stream),
    .sched_halt_set   (sched_halt_set),
    .cmt_done_valid   (cmt_done_valid),
    .cmt_done_stream  (cmt_done_stream),
    .stream_late      (stream_late),
    .stream_active    (stream_active),
    .cnt_iter_inc     (cnt_iter_inc),
    .cnt_preempt_inc  (cnt_preempt_inc),
    .sched_replenish  (sched_replenish),
    .sched_deficit_next(sched_deficit_next),
    .sched_balance_next(sched_balance_next)
);
