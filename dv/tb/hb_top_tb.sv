// Top-level testbench: plays a model scenario through the ports of hb_top
module hb_top_tb;
  import hb_tb_pkg::*;
  import hb_top_pkg::*;

  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam integer WATCHDOG_MARGIN = 20000;
  localparam integer RESET_CYCLES = 5;
  localparam integer PROBE_TIMEOUT = 64;
  localparam integer DEFAULT_READY_PERCENT = 75;
  // cycles the scheduler may take to act on a disable, as in the replay of
  // its decisions
  localparam integer DECISION_LATENCY = 8;
  // a disable placed in a run must find the window at least a full iteration
  // into it, so that it cannot be taken for a disable in the load
  localparam integer RUN_BEFORE_DISABLE = 72;

  // A transfer offered right after rst_n rises can complete on the fifth
  // rising edge at the earliest, because the ports are ready from the fourth.
  localparam integer FIRST_READY_EDGE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  hb_axis_if syn_if (.clk(clk));
  hb_axis_if cor_if (.clk(clk));
  hb_axil_if host_if (.clk(clk));
  hb_probe_if probe_if (.clk(clk));
  wire irq;

  hb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (syn_if.tvalid),
      .s_axis_tready (syn_if.tready),
      .s_axis_tdata  (syn_if.tdata),
      .s_axis_tlast  (syn_if.tlast),
      .s_axis_tdest  (syn_if.tdest),
      .m_axis_tvalid (cor_if.tvalid),
      .m_axis_tready (cor_if.tready),
      .m_axis_tdata  (cor_if.tdata),
      .m_axis_tlast  (cor_if.tlast),
      .m_axis_tdest  (cor_if.tdest),
      .s_axil_awvalid(host_if.awvalid),
      .s_axil_awready(host_if.awready),
      .s_axil_awaddr (host_if.awaddr),
      .s_axil_awprot (host_if.awprot),
      .s_axil_wvalid (host_if.wvalid),
      .s_axil_wready (host_if.wready),
      .s_axil_wdata  (host_if.wdata),
      .s_axil_wstrb  (host_if.wstrb),
      .s_axil_bvalid (host_if.bvalid),
      .s_axil_bready (host_if.bready),
      .s_axil_bresp  (host_if.bresp),
      .s_axil_arvalid(host_if.arvalid),
      .s_axil_arready(host_if.arready),
      .s_axil_araddr (host_if.araddr),
      .s_axil_arprot (host_if.arprot),
      .s_axil_rvalid (host_if.rvalid),
      .s_axil_rready (host_if.rready),
      .s_axil_rdata  (host_if.rdata),
      .s_axil_rresp  (host_if.rresp),
      .irq           (irq)
  );

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // iteration time of every engine, leg and window boundaries, stops and
  // aborts excluded
  int iteration_max = 0;

  for (genvar e = 0; e < HB_NUM_ENGINES; e++) begin : g_iteration
    longint last_tick;
    bit     tick_seen = 1'b0;

    always @(posedge clk) begin
      if (!rst_n || u_dut.g_eng[e].u_eng.eng_leg_tick ||
          u_dut.g_eng[e].u_eng.eng_state != HB_ESTATE_RUNNING)
        tick_seen = 1'b0;
      else if (u_dut.g_eng[e].u_eng.eng_iter_tick) begin
        if (tick_seen && int'(cycle - last_tick) > iteration_max)
          iteration_max = int'(cycle - last_tick);
        tick_seen = 1'b1;
        last_tick = cycle;
      end
    end
  end

  // engine status and V2C corruption
  // The corruption writes the bank array through the hierarchy, so the
  // simulator's warning of a second driver is expected.
  for (genvar e = 0; e < HB_NUM_ENGINES; e++) begin : g_probe
    assign probe_if.eng_state[e] = u_dut.g_eng[e].u_eng.eng_state;
    assign probe_if.eng_win[e]   = u_dut.g_eng[e].u_eng.eng_win;

    for (genvar k = 0; k < HB_CHECK_LANES; k++) begin : g_lane
      for (genvar s = 0; s < HB_SLOTS; s++) begin : g_slot
        always @(posedge clk) begin
          if (probe_if.corrupt_valid && probe_if.corrupt_engine == 2'(e) &&
              probe_if.corrupt_lane == 3'(k) && probe_if.corrupt_slot == 3'(s))
            u_dut.g_eng[e].u_eng.u_emem.g_lane[k].g_slot[s].u_v2c.mem[probe_if.corrupt_addr][
                8*probe_if.corrupt_round+HB_MSG_EXN_LSB+:HB_EXN_W] <= HB_EXN_INVALID;
        end
      end
    end
  end

  // engine stops, resumes, finishes, runs and iterations for the unit-port
  // traces
  for (genvar e = 0; e < HB_NUM_ENGINES; e++) begin : g_trace
    logic [HB_ESTATE_W-1:0] state_before = HB_ESTATE_IDLE;
    longint run_first;
    int run_stream;
    bit run_done;

    always @(posedge clk) begin
      if (!rst_n) state_before = HB_ESTATE_IDLE;
      else begin
        logic [HB_ESTATE_W-1:0] state_now;
        int stream;
        state_now = u_dut.g_eng[e].u_eng.eng_state;
        stream = int'(u_dut.g_eng[e].u_eng.eng_win[HB_WIN0_STREAM_LSB+:HB_STREAM_W]);
        // a done pulse is taken in any cycle of the run or of its end
        if (state_now == HB_ESTATE_RUNNING && state_before != HB_ESTATE_RUNNING) begin
          run_first  = hb_trace_pkg::now();
          run_stream = stream;
          run_done   = 0;
        end
        if (u_dut.g_eng[e].u_eng.eng_done) run_done = 1;
        if (state_now != HB_ESTATE_RUNNING && state_before == HB_ESTATE_RUNNING)
          hb_trace_pkg::record_interval(hb_trace_pkg::KindRun, run_stream, e, run_first,
                                        hb_trace_pkg::now(), 0, int'(state_now), run_done);
        if (u_dut.g_eng[e].u_eng.eng_iter_tick)
          hb_trace_pkg::iteration_ticks[e].push_back(hb_trace_pkg::now());
        if (state_now == HB_ESTATE_STOPPED && state_before != HB_ESTATE_STOPPED)
          hb_trace_pkg::engine_stopped(stream, e);
        if (state_now == HB_ESTATE_DONE && state_before != HB_ESTATE_DONE) begin
          hb_trace_pkg::engine_finished(stream, e);
          hb_trace_pkg::done_cycle[stream][int'(
              u_dut.g_eng[e].u_eng.eng_win[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W])] = hb_trace_pkg::now();
        end
        if (u_dut.g_eng[e].u_eng.eng_resume) hb_trace_pkg::engine_resumed(stream, e);
        if (u_dut.g_eng[e].u_eng.eng_trunc_req && state_now == HB_ESTATE_RUNNING)
          hb_trace_pkg::truncation_requested(
              stream, int'(u_dut.g_eng[e].u_eng.eng_win[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W]));
        if (u_dut.g_eng[e].u_eng.eng_start || u_dut.g_eng[e].u_eng.eng_resume)
          hb_trace_pkg::engine_copy(
              e, int'(u_dut.g_eng[e].u_eng.eng_win[HB_WIN0_COPY_LSB+:HB_COPY_W]));
        state_before = state_now;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && syn_if.tvalid && syn_if.tready) begin
      hb_trace_pkg::input_beat_cycles.push_back(hb_trace_pkg::now());
      hb_trace_pkg::stream_beat_cycles[syn_if.tdest].push_back(hb_trace_pkg::now());
    end
  end

  // stream halts, from whichever unit, as the ingest's halted flags rise
  logic [HB_NUM_STREAMS-1:0] halted_before = '0;

  always @(posedge clk) begin
    if (!rst_n) halted_before = '0;
    else begin
      for (int s = 0; s < HB_NUM_STREAMS; s++)
      if (u_dut.ing_halted[s] && !halted_before[s])
        hb_trace_pkg::halt_cycle[s] = hb_trace_pkg::now();
      halted_before = u_dut.ing_halted;
    end
  end

  // engines that ran a window in this pass
  logic [HB_NUM_ENGINES-1:0] engines_used = '0;

  always @(posedge clk) begin
    for (int e = 0; e < HB_NUM_ENGINES; e++)
    if (probe_if.eng_state[e] == HB_ESTATE_RUNNING) engines_used[e] <= 1'b1;
  end

  // outputs that must be low while rst_n is low
  function automatic string outputs_in_reset();
    string active;
    active = "";
    if (syn_if.tready) active = {active, " s_axis_tready"};
    if (cor_if.tvalid) active = {active, " m_axis_tvalid"};
    if (host_if.awready) active = {active, " s_axil_awready"};
    if (host_if.wready) active = {active, " s_axil_wready"};
    if (host_if.arready) active = {active, " s_axil_arready"};
    if (host_if.bvalid) active = {active, " s_axil_bvalid"};
    if (host_if.rvalid) active = {active, " s_axil_rvalid"};
    if (irq) active = {active, " irq"};
    return active;
  endfunction

  hb_scenario  scenario;
  hb_axil_host host;
  hb_readout   readout;
  hb_consumer  consumer;
  hb_random    random;
  string       test_name;
  string       failures  [$];

  task automatic drive_idle();
    syn_if.tvalid <= 1'b0;
    syn_if.tlast <= 1'b0;
    syn_if.tdata <= '0;
    syn_if.tdest <= '0;
    cor_if.tready <= 1'b0;
    host_if.awvalid <= 1'b0;
    host_if.awaddr <= '0;
    host_if.awprot <= '0;
    host_if.wvalid <= 1'b0;
    host_if.wdata <= '0;
    host_if.wstrb <= '0;
    host_if.bready <= 1'b0;
    host_if.arvalid <= 1'b0;
    host_if.araddr <= '0;
    host_if.arprot <= '0;
    host_if.rready <= 1'b0;
    probe_if.corrupt_valid <= 1'b0;
  endtask

  // quiet reset between passes
  task automatic apply_reset();
    rst_n <= 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic new_pass(output hb_run_state state);
    state = new();
    host.state = state;
    readout.state = state;
    consumer.state = state;
    consumer.stop = 0;
    consumer.received.delete();
    consumer.beats.delete();
    hb_trace_pkg::clear();
  endtask

  // hand-over and preemption expectations, from the unit-port traces
  task automatic trace_checks();
    if (scenario.handover_max >= 0) begin
      longint worst;
      int measured;
      worst = 0;
      measured = 0;
      for (int s = 0; s < NUM_STREAMS; s++)
      foreach (hb_trace_pkg::handover[s][i]) begin
        measured++;
        if (hb_trace_pkg::handover[s][i] > worst) worst = hb_trace_pkg::handover[s][i];
        if (hb_trace_pkg::handover[s][i] > scenario.handover_max)
          failures.push_back($sformatf(
                             "stream %0d: committed %0d cycles after its engine reported done, limit %0d",
                             s,
                             hb_trace_pkg::handover[s][i],
                             scenario.handover_max
                             ));
      end
      if (measured == 0) failures.push_back("no hand-over from an engine to a commit was traced");
      $display(
          "%s: %0d hand-overs, longest %0d cycles from done to commit, four engines done within %0d cycles at the closest, at most %0d in one cycle",
          test_name, measured, worst, hb_trace_pkg::closest_four(),
          hb_trace_pkg::most_in_one_cycle());
    end
    if (scenario.done_spread_max >= 0) begin
      longint spread;
      spread = hb_trace_pkg::closest_four();
      if (spread < 0)
        failures.push_back("fewer than four engines reached DONE, so no spread was measured");
      else if (spread > scenario.done_spread_max)
        failures.push_back($sformatf(
                           "four engines reached DONE within %0d cycles at the closest, limit %0d",
                           spread,
                           scenario.done_spread_max
                           ));
    end
    if (hb_trace_pkg::flip_done)
      $display(
          "%s: %s; %s",
          test_name,
          hb_trace_pkg::flip_note,
          hb_trace_pkg::flip_cleared < 0 ? "the record was not cleared, assertions on again after the time-out" :
               $sformatf(
              "the record cleared at cycle %0d", hb_trace_pkg::flip_cleared
          )
      );
    context_path_checks();
    foreach (scenario.load_in_save[i]) load_in_save_check(scenario.load_in_save[i]);
    foreach (scenario.load_runs[i]) load_run_check(scenario.load_runs[i]);
    edge_checks();
    if (scenario.errors_meet_min > 0) errors_meet_check();
    foreach (scenario.halt_in_streams[i])
    halt_in_check(scenario.halt_in_streams[i], scenario.halt_in_wseqs[i]);
    foreach (scenario.unstarted_streams[i]) begin
      int stream;
      int wseq;
      stream = scenario.unstarted_streams[i];
      wseq = scenario.unstarted_wseqs[i];
      if (hb_trace_pkg::dispatched[stream].exists(wseq))
        failures.push_back($sformatf("stream %0d window %0d was dispatched at cycle %0d",
                                     stream, wseq, hb_trace_pkg::dispatched[stream][wseq]));
      else
        $display("%s: stream %0d window %0d was never dispatched", test_name, stream, wseq);
    end
    foreach (scenario.overlap_streams[i])
      announced_at_disable_check(scenario.overlap_streams[i], scenario.overlap_wseqs[i]);
    foreach (scenario.disable_beside[i]) disable_beside_check(scenario.disable_beside[i]);
    foreach (scenario.preempt_expects[i]) begin
      hb_preempt_expect expect_entry;
      int saves;
      int moved;
      expect_entry = scenario.preempt_expects[i];
      saves = 0;
      moved = 0;
      foreach (expect_entry.streams[k]) begin
        int stream;
        stream = expect_entry.streams[k];
        saves += hb_trace_pkg::save_count[stream];
        moved += hb_trace_pkg::moved_resume_count[stream];
        $display("%s: stream %0d: %0d saves, %0d resumes, %0d on another engine, trace%s",
                 test_name, stream, hb_trace_pkg::save_count[stream],
                 hb_trace_pkg::resume_count[stream], hb_trace_pkg::moved_resume_count[stream],
                 hb_trace_pkg::engine_log[stream]);
      end
      if (saves < expect_entry.saves || moved < expect_entry.moved)
        failures.push_back($sformatf(
                           "%0d saves and %0d resumes on another engine, expected at least %0d and %0d (EXPECT_PREEMPT line %0d)",
                           saves,
                           moved,
                           expect_entry.saves,
                           expect_entry.moved,
                           expect_entry.line
                           ));
    end
  endtask

  function automatic string cycle_list(input int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, i == 0 ? $sformatf("%0d", values[i]) : $sformatf(" %0d", values[i])};
    return text.len() != 0 ? text : "none";
  endfunction

  function automatic longint shortest(input int kind);
    longint best;
    best = -1;
    foreach (hb_trace_pkg::intervals[i])
    if (hb_trace_pkg::intervals[i].kind == kind && !hb_trace_pkg::intervals[i].aborted &&
        (best < 0 || hb_trace_pkg::intervals[i].last - hb_trace_pkg::intervals[i].first < best))
      best = hb_trace_pkg::intervals[i].last - hb_trace_pkg::intervals[i].first;
    return best;
  endfunction

  // context-path activity other than the two given that overlaps the span
  function automatic int others_in(input int skip_a, input int skip_b, input longint first,
                                   input longint last);
    int count;
    count = 0;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (i == skip_a || i == skip_b || a.kind == hb_trace_pkg::KindRun) continue;
      if (a.first > last || a.last < first) continue;
      count++;
    end
    return count;
  endfunction

  // A load dispatched while the save on its engine runs, with nothing else
  // on the context path from the save's stop to the load's start.
  task automatic load_in_save_check(input hb_load_in_save expect_entry);
    bit found;
    string seen;
    found = 0;
    seen  = "";
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t load;
      load = hb_trace_pkg::intervals[i];
      if (load.kind != hb_trace_pkg::KindLoad || load.aborted || load.stream != expect_entry.stream)
        continue;
      foreach (hb_trace_pkg::intervals[j]) begin
        hb_trace_pkg::interval_t save;
        int others;
        save = hb_trace_pkg::intervals[j];
        if (save.kind != hb_trace_pkg::KindSave || save.engine != load.engine) continue;
        if (load.first < save.first || load.first > save.last) continue;
        others = others_in(i, j, save.first, load.last);
        seen = {
          seen,
          $sformatf(
              " [load %0d..%0d on engine %0d in the save of stream %0d %0d..%0d, start %0d after the release, %0d other activities]",
              load.first, load.last, load.engine, save.stream, save.first, save.last,
              load.last - save.last, others)
        };
        if (others == 0 && load.last - save.last == longint'(expect_entry.after)) found = 1;
      end
    end
    $display("%s: loads of stream %0d beside a save:%s", test_name, expect_entry.stream,
             seen.len() != 0 ? seen : " none");
    if (!found)
      failures.push_back($sformatf(
                         "no load of stream %0d alone beside a save alone that starts %0d cycles after the release (EXPECT_LOAD_IN_SAVE line %0d)",
                         expect_entry.stream, expect_entry.after, expect_entry.line));
  endtask

  // New windows of the listed streams dispatched within the span, each
  // loaded within the limit, with input beats taken while they load.
  task automatic load_run_check(input hb_load_run expect_entry);
    bit found;
    found = 0;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t anchor;
      int chosen[$];
      longint first;
      longint last;
      longint longest;
      int beats;
      string text;
      bit listed;
      anchor = hb_trace_pkg::intervals[i];
      if (found) break;
      if (anchor.kind != hb_trace_pkg::KindLoad || anchor.aborted) continue;
      listed = 0;
      foreach (expect_entry.streams[k]) if (expect_entry.streams[k] == anchor.stream) listed = 1;
      if (!listed) continue;
      // the earliest dispatch of the run anchors it
      chosen.delete();
      foreach (expect_entry.streams[k]) begin
        int pick;
        pick = -1;
        foreach (hb_trace_pkg::intervals[j]) begin
          hb_trace_pkg::interval_t a;
          a = hb_trace_pkg::intervals[j];
          if (a.kind != hb_trace_pkg::KindLoad || a.aborted || a.stream != expect_entry.streams[k])
            continue;
          if (a.first < anchor.first || a.first > anchor.first + longint'(expect_entry.span))
            continue;
          pick = j;
          break;
        end
        if (pick < 0) break;
        chosen.push_back(pick);
      end
      if (chosen.size() != expect_entry.streams.size()) continue;
      found = 1;
      first = anchor.first;
      last = anchor.first;
      longest = 0;
      text = "";
      foreach (chosen[k]) begin
        hb_trace_pkg::interval_t a;
        a = hb_trace_pkg::intervals[chosen[k]];
        if (a.first < first) first = a.first;
        if (a.last > last) last = a.last;
        if (a.last - a.first > longest) longest = a.last - a.first;
        text = {
          text,
          $sformatf(" stream %0d engine %0d %0d..%0d (%0d cycles)", a.stream, a.engine, a.first,
                    a.last, a.last - a.first)
        };
      end
      beats = hb_trace_pkg::input_beats_in(first, last);
      $display("%s: loads dispatched within %0d cycles:%s, %0d input beats taken from cycle %0d to %0d",
               test_name, expect_entry.span, text, beats, first, last);
      if (longest > longint'(expect_entry.cycles_max))
        failures.push_back($sformatf(
                           "a load of the run took %0d cycles, limit %0d (EXPECT_LOAD_RUN line %0d)",
                           longest, expect_entry.cycles_max, expect_entry.line));
      if (beats < expect_entry.beats_min)
        failures.push_back($sformatf(
                           "%0d input beats taken during the loads, expected at least %0d (EXPECT_LOAD_RUN line %0d)",
                           beats, expect_entry.beats_min, expect_entry.line));
    end
    if (!found)
      failures.push_back($sformatf(
                         "no loads of all %0d listed streams dispatched within %0d cycles (EXPECT_LOAD_RUN line %0d)",
                         expect_entry.streams.size(), expect_entry.span, expect_entry.line));
  endtask

  // The window's announcement must show at the scheduler's port in the
  // first cycle in which its stream reads disabled.
  task automatic announced_at_disable_check(input int stream, input int wseq);
    longint disabled;
    disabled = hb_trace_pkg::disable_cycle[stream];
    if (!hb_trace_pkg::announce_cycle[stream].exists(wseq)) begin
      failures.push_back($sformatf("stream %0d window %0d was never announced", stream, wseq));
      return;
    end
    $display("%s: stream %0d window %0d announced at cycle %0d, stream disabled at cycle %0d",
             test_name, stream, wseq, hb_trace_pkg::announce_cycle[stream][wseq], disabled);
    if (disabled == 0 || hb_trace_pkg::announce_cycle[stream][wseq] != disabled)
      failures.push_back($sformatf(
                         "stream %0d window %0d announced at cycle %0d, not in the first disabled cycle %0d",
                         stream,
                         wseq,
                         hb_trace_pkg::announce_cycle[stream][wseq],
                         disabled
                         ));
  endtask

  // The disable must land in the load of a new window of the other stream at
  // least two cycles before that load's start, and the disabled stream's
  // window must have started on another engine before it.
  task automatic disable_beside_check(input hb_disable_beside expect_entry);
    longint disabled;
    int earlier_engine;
    longint earlier_start;
    bit landed;
    disabled = hb_trace_pkg::disable_cycle[expect_entry.disabled];
    earlier_engine = -1;
    earlier_start = -1;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != hb_trace_pkg::KindLoad || a.stream != expect_entry.disabled || a.aborted ||
          a.last >= disabled)
        continue;
      if (a.last > earlier_start) begin
        earlier_start  = a.last;
        earlier_engine = a.engine;
      end
    end
    landed = 0;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != hb_trace_pkg::KindLoad || a.stream != expect_entry.loading) continue;
      if (disabled < a.first || disabled > a.last) continue;
      $display(
          "%s: stream %0d started on engine %0d at cycle %0d, stream %0d loaded on engine %0d from cycle %0d to %0d (aborted %0d), stream %0d disabled at cycle %0d",
          test_name, expect_entry.disabled, earlier_engine, earlier_start, expect_entry.loading,
          a.engine, a.first, a.last, a.aborted, expect_entry.disabled, disabled);
      if (!a.aborted && disabled <= a.last - 2 && earlier_engine >= 0 && earlier_engine != a.engine)
        landed = 1;
    end
    if (!landed)
      failures.push_back($sformatf(
                         "the disable of stream %0d at cycle %0d is not two or more cycles before the start of a load of stream %0d on an engine other than stream %0d's (DISABLE_BESIDE_LOAD line %0d)",
                         expect_entry.disabled,
                         disabled,
                         expect_entry.loading,
                         expect_entry.disabled,
                         expect_entry.line
                         ));
  endtask

  // The disable must reach the commit unit inside the activity it was placed
  // in. A load must also be beside the save of its engine at that cycle. A
  // run must leave RUNNING without a done pulse or a stop, and with at most
  // one iteration completed after the disable, because the window is retired
  // at its next iteration boundary. The scheduler's decision latency is
  // allowed on top, so ticks in that many cycles after the disable are not
  // counted.
  task automatic disable_in_check();
    int stream;
    int kind;
    longint disabled;
    bit landed;
    string seen;
    stream = hb_trace_pkg::disable_in_stream;
    kind = hb_trace_pkg::disable_in_kind;
    disabled = hb_trace_pkg::disable_cycle[stream];
    landed = 0;
    seen = "";
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != kind || a.stream != stream) continue;
      seen = {seen, $sformatf(" %0d..%0d", a.first, a.last)};
      if (a.aborted) seen = {seen, " (aborted)"};
      if (disabled < a.first || disabled > a.last) continue;
      landed = 1;
      if (kind == hb_trace_pkg::KindLoad) beside_save_check(a, disabled);
      if (kind != hb_trace_pkg::KindRun && hb_trace_pkg::disable_in_aborts)
        load_abort_check(a, disabled);
      if (kind == hb_trace_pkg::KindRun) run_end_check(a, disabled, "disable");
    end
    $display("%s: stream %0d disabled at cycle %0d, %s of the stream at%s", test_name, stream,
             disabled, hb_trace_pkg::kind_name(kind), seen.len() != 0 ? seen : " no cycle");
    if (!landed)
      failures.push_back($sformatf("the disable of stream %0d at cycle %0d is not inside its %s",
                                   stream, disabled, hb_trace_pkg::kind_name(kind)));
  endtask

  // The disable must land in a load or restore of the stream after its first
  // code read was taken and before its last code answer, so that the code
  // reads meet it. Reads taken after the disable and tag errors are printed.
  task automatic codes_at_disable_check(input int stream);
    longint disabled;
    bit landed;
    disabled = hb_trace_pkg::disable_cycle[stream];
    landed = 0;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      int taken_before;
      int answered_before;
      int taken_after;
      int tag_errors;
      a = hb_trace_pkg::intervals[i];
      if (a.stream != stream ||
          (a.kind != hb_trace_pkg::KindLoad && a.kind != hb_trace_pkg::KindRestore))
        continue;
      if (disabled < a.first || disabled > a.last) continue;
      taken_before = 0;
      answered_before = 0;
      taken_after = 0;
      tag_errors = 0;
      foreach (hb_trace_pkg::code_reads[stream][j]) begin
        hb_trace_pkg::code_read_t read;
        read = hb_trace_pkg::code_reads[stream][j];
        if (read.taken < a.first || read.taken > a.last) continue;
        if (read.taken <= disabled) taken_before++;
        else taken_after++;
        if (read.answered >= 0 && read.answered <= disabled) answered_before++;
        if (read.tag_err) tag_errors++;
      end
      $display("%s: code reads of the %s of stream %0d (cycles %0d to %0d): %0d taken and %0d answered by the disable at cycle %0d, %0d taken after it, %0d tag errors",
               test_name, hb_trace_pkg::kind_name(a.kind), stream, a.first, a.last,
               taken_before, answered_before, disabled, taken_after, tag_errors);
      if (taken_before != 0 && answered_before < HB_ROUNDS) landed = 1;
    end
    if (!landed)
      failures.push_back($sformatf(
                         "the disable of stream %0d at cycle %0d is not inside the code reads of its load or restore",
                         stream, disabled));
  endtask

  task automatic beside_save_check(input hb_trace_pkg::interval_t load, input longint disabled);
    bit beside;
    beside = 0;
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != hb_trace_pkg::KindSave || a.engine != load.engine) continue;
      if (disabled < a.first || disabled > a.last) continue;
      beside = 1;
      $display("%s: the load on engine %0d (cycles %0d to %0d, aborted %0d) was beside the save of stream %0d (cycles %0d to %0d) at the disable",
               test_name, load.engine, load.first, load.last, load.aborted, a.stream, a.first,
               a.last);
      if (hb_trace_pkg::disable_in_at_save_end && load.last != a.last + 1)
        failures.push_back($sformatf(
                           "the load on engine %0d ended at cycle %0d, not in the first idle cycle %0d after the save beside it",
                           load.engine, load.last, a.last + 1));
    end
    if (!beside)
      failures.push_back($sformatf("the disable at cycle %0d is not inside a save on engine %0d beside the load",
                                   disabled, load.engine));
  endtask

  // The disabled load or restore must end without its start or resume
  // pulse, and no engine may run the stream until it is enabled again.
  task automatic load_abort_check(input hb_trace_pkg::interval_t load, input longint disabled);
    longint enabled;
    string  what;
    string  ending;
    what = "load";
    ending = "start";
    if (load.kind == hb_trace_pkg::KindRestore) begin
      what = "restore";
      ending = "resume";
    end
    enabled = -1;
    foreach (hb_trace_pkg::enable_cycles[load.stream][i])
    if (enabled < 0 && hb_trace_pkg::enable_cycles[load.stream][i] > disabled)
      enabled = hb_trace_pkg::enable_cycles[load.stream][i];
    if (!load.aborted)
      failures.push_back($sformatf(
                         "the %s of stream %0d on engine %0d (cycles %0d to %0d) ended with a %s, not aborted",
                         what, load.stream, load.engine, load.first, load.last, ending));
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != hb_trace_pkg::KindRun || a.stream != load.stream) continue;
      if (a.first < load.first || (enabled >= 0 && a.first >= enabled)) continue;
      failures.push_back($sformatf(
                         "engine %0d ran stream %0d from cycle %0d to %0d, after the disabled %s began at %0d",
                         a.engine, a.stream, a.first, a.last, what, load.first));
    end
    if (load.aborted)
      $display("%s: the disabled %s was aborted, stream %0d enabled again at cycle %0d",
               test_name, what, load.stream, enabled);
    else
      $display("%s: the disabled %s was not aborted, stream %0d enabled again at cycle %0d",
               test_name, what, load.stream, enabled);
  endtask

  task automatic run_end_check(input hb_trace_pkg::interval_t run, input longint disabled,
                               input string cause);
    int after;
    after = 0;
    foreach (hb_trace_pkg::iteration_ticks[run.engine][i]) begin
      longint tick;
      tick = hb_trace_pkg::iteration_ticks[run.engine][i];
      if (tick > disabled + longint'(DECISION_LATENCY) && tick <= run.last) after++;
    end
    $display("%s: engine %0d ran the window from %0d to %0d, left RUNNING %0d cycles after the %s for state %0d, done pulse %0d, %0d iterations completed past the decision latency",
             test_name, run.engine, run.first, run.last, run.last - disabled, cause, run.ending,
             run.finished, after);
    if (disabled - run.first < longint'(RUN_BEFORE_DISABLE))
      failures.push_back($sformatf("the run began only %0d cycles before the %s",
                                   disabled - run.first, cause));
    if (after > 1)
      failures.push_back($sformatf("the engine completed %0d iterations after the %s before it left RUNNING",
                                   after, cause));
    if (run.finished || run.ending == int'(HB_ESTATE_STOPPED))
      failures.push_back($sformatf("the window left RUNNING after the %s %s", cause,
                                   run.finished ? "with a done pulse" : "stopped"));
  endtask

  // A halt placed in a run must retire the window as a disable does, at the
  // next iteration boundary. A window announced before the halt and still
  // waiting for an engine must never be dispatched.
  task automatic halt_in_check(input int stream, input int wseq);
    longint halted;
    bit landed;
    string seen;
    halted = hb_trace_pkg::halt_cycle[stream];
    landed = 0;
    seen = "";
    if (halted < 0) begin
      failures.push_back($sformatf("stream %0d never halted", stream));
      return;
    end
    if (wseq >= 0) begin
      if (!hb_trace_pkg::ready_time[stream].exists(wseq))
        failures.push_back($sformatf("stream %0d window %0d was never announced", stream, wseq));
      else if (hb_trace_pkg::ready_time[stream][wseq] >= halted)
        failures.push_back($sformatf("stream %0d window %0d was ready at cycle %0d, not before the halt at %0d",
                                     stream, wseq, hb_trace_pkg::ready_time[stream][wseq],
                                     halted));
      else
        $display("%s: stream %0d window %0d ready at cycle %0d, halted at cycle %0d", test_name,
                 stream, wseq, hb_trace_pkg::ready_time[stream][wseq], halted);
      if (hb_trace_pkg::dispatched[stream].exists(wseq))
        failures.push_back($sformatf("stream %0d window %0d was dispatched at cycle %0d, halt at %0d",
                                     stream, wseq, hb_trace_pkg::dispatched[stream][wseq],
                                     halted));
      return;
    end
    foreach (hb_trace_pkg::intervals[i]) begin
      hb_trace_pkg::interval_t a;
      a = hb_trace_pkg::intervals[i];
      if (a.kind != hb_trace_pkg::KindRun || a.stream != stream) continue;
      seen = {seen, $sformatf(" %0d..%0d", a.first, a.last)};
      if (halted < a.first || halted > a.last) continue;
      landed = 1;
      run_end_check(a, halted, "halt");
    end
    $display("%s: stream %0d halted at cycle %0d, runs of the stream at%s", test_name, stream,
             halted, seen.len() != 0 ? seen : " no cycle");
    if (!landed)
      failures.push_back($sformatf("the halt of stream %0d at cycle %0d is not inside a run",
                                   stream, halted));
  endtask

  // Accesses placed against counter increments. For each kind of access
  // and counter, the side of the increment must change once as the offset
  // from the traced increment grows, and accesses one cycle apart must show
  // both sides, so that one of them met the increment.
  task automatic edge_checks();
    for (int clear = 0; clear < 2; clear++) begin
      for (int counter = 0; counter < hb_trace_pkg::Counters; counter++) begin
        int offsets[$];
        int sides[$];
        longint last_first;
        longint first_second;
        string text;
        string what;
        bit seen;
        what = $sformatf("%s %s", clear ? "clear" : "read", hb_trace_pkg::counter_name(counter));
        seen = 0;
        foreach (hb_trace_pkg::edge_accesses[i]) begin
          hb_trace_pkg::edge_access_t access;
          longint increment;
          access = hb_trace_pkg::edge_accesses[i];
          if (access.clear != clear || access.counter != counter) continue;
          seen = 1;
          increment = hb_trace_pkg::aimed_increment(access);
          if (increment < 0 || access.handshake < 0) begin
            failures.push_back($sformatf("line %0d: %s: no traced increment or handshake",
                                         access.line, what));
            continue;
          end
          if (access.side < 0) continue;
          offsets.push_back(int'(access.handshake - increment));
          sides.push_back(access.side);
        end
        if (!seen) continue;
        last_first = -1000000;
        first_second = 1000000;
        text = "";
        foreach (offsets[i]) begin
          text = {text, $sformatf(" %0d:%0d", offsets[i], sides[i])};
          if (sides[i] == 0 && offsets[i] > last_first) last_first = offsets[i];
          if (sides[i] == 1 && offsets[i] < first_second) first_second = offsets[i];
        end
        $display("%s: %s at offsets from the increment (offset:side)%s", test_name, what, text);
        if (last_first >= first_second)
          failures.push_back($sformatf(
                             "%s: the first value seen at offset %0d and the second at offset %0d, so the side does not change once",
                             what, last_first, first_second));
        else if (last_first + 1 != first_second)
          failures.push_back($sformatf(
                             "%s: no accesses one cycle apart on both sides of the increment (first value up to offset %0d, second from %0d)",
                             what, last_first, first_second));
        else
          $display("%s: %s shows the first value up to offset %0d and the second from offset %0d",
                   test_name, what, last_first, first_second);
      end
    end
  endtask

  // cycles with errors from two or more sources
  task automatic errors_meet_check();
    string text;
    text = "";
    foreach (hb_trace_pkg::error_meet_cycle[i])
    text = {
      text,
      $sformatf(
          " %0d (sources %05b)", hb_trace_pkg::error_meet_cycle[i], hb_trace_pkg::error_meet_sources[i]
      )
    };
    $display("%s: cycles with two or more error sources:%s", test_name,
             text.len() != 0 ? text : " none");
    if (hb_trace_pkg::error_meet_cycle.size() < scenario.errors_meet_min)
      failures.push_back($sformatf("%0d cycles with errors from two or more sources, expected at least %0d",
                                   hb_trace_pkg::error_meet_cycle.size(), scenario.errors_meet_min));
  endtask

  // context-path checks of the pass
  task automatic context_path_checks();
    int saves[$];
    foreach (hb_trace_pkg::save_cycles[i]) saves.push_back(int'(hb_trace_pkg::save_cycles[i]));
    $display("%s: load cycles from dispatch to start: %s", test_name,
             cycle_list(hb_trace_pkg::load_cycles[hb_trace_pkg::KindLoad]));
    $display("%s: restore cycles from dispatch to resume: %s", test_name,
             cycle_list(hb_trace_pkg::load_cycles[hb_trace_pkg::KindRestore]));
    $display("%s: save cycles from stop to release: %s", test_name, cycle_list(saves));

    if (scenario.together_max >= 0) begin
      foreach (scenario.together_streams[i]) begin
        int stream;
        stream = scenario.together_streams[i];
        if (!hb_trace_pkg::start_cycle[stream].exists(0) ||
            !hb_trace_pkg::ready_time[stream].exists(0)) begin
          failures.push_back($sformatf("stream %0d: window 0 never started", stream));
          continue;
        end
        $display("%s: stream %0d window 0 ready at %0d, dispatched at %0d, started at %0d, %0d cycles from ready to start",
                 test_name, stream, hb_trace_pkg::ready_time[stream][0],
                 hb_trace_pkg::dispatch_cycle[stream][0], hb_trace_pkg::start_cycle[stream][0],
                 hb_trace_pkg::start_cycle[stream][0] - hb_trace_pkg::ready_time[stream][0]);
        if (hb_trace_pkg::start_cycle[stream][0] - hb_trace_pkg::ready_time[stream][0] >
            scenario.together_max)
          failures.push_back($sformatf(
                             "stream %0d: window 0 started %0d cycles after it was ready, limit %0d",
                             stream,
                             hb_trace_pkg::start_cycle[stream][0] - hb_trace_pkg::ready_time[stream][0],
                             scenario.together_max));
      end
    end

    foreach (scenario.beside_expects[k]) begin
      hb_beside_expect expect_entry;
      bit found;
      expect_entry = scenario.beside_expects[k];
      found = 0;
      foreach (hb_trace_pkg::intervals[i]) begin
        hb_trace_pkg::interval_t a;
        a = hb_trace_pkg::intervals[i];
        if (found) break;
        if (a.kind != expect_entry.kinds[0] || a.aborted ||
            (expect_entry.streams[0] >= 0 && a.stream != expect_entry.streams[0]))
          continue;
        foreach (hb_trace_pkg::intervals[j]) begin
          hb_trace_pkg::interval_t b;
          int copy_a;
          int copy_b;
          b = hb_trace_pkg::intervals[j];
          if (i == j || b.kind != expect_entry.kinds[1] || b.aborted || b.stream == a.stream ||
              (expect_entry.streams[1] >= 0 && b.stream != expect_entry.streams[1]))
            continue;
          if (a.first > b.last || b.first > a.last) continue;
          copy_a = a.engine >= 0 ? hb_trace_pkg::copy_at(a.engine, a.last) : -1;
          copy_b = b.engine >= 0 ? hb_trace_pkg::copy_at(b.engine, b.last) : -1;
          if (expect_entry.other_copy &&
              (copy_a < 0 || copy_b < 0 || copy_a == copy_b || copy_a / 2 != copy_b / 2))
            continue;
          // each of the pair within twice the shortest of its kind in the pass
          if (expect_entry.within_twice) begin
            longint alone_a;
            longint alone_b;
            alone_a = shortest(a.kind);
            alone_b = shortest(b.kind);
            $display("%s: shortest %s %0d cycles, shortest %s %0d cycles", test_name,
                     hb_trace_pkg::kind_name(a.kind), alone_a, hb_trace_pkg::kind_name(b.kind),
                     alone_b);
            if (a.last - a.first > 2 * alone_a || b.last - b.first > 2 * alone_b)
              failures.push_back($sformatf(
                                 "%s of stream %0d took %0d cycles and %s of stream %0d %0d cycles side by side, more than twice the shortest %0d and %0d",
                                 hb_trace_pkg::kind_name(a.kind), a.stream, a.last - a.first,
                                 hb_trace_pkg::kind_name(b.kind), b.stream, b.last - b.first,
                                 alone_a, alone_b));
          end
          $display(
              "%s: %s of stream %0d (cycles %0d to %0d, %0d cycles%s) beside %s of stream %0d (cycles %0d to %0d, %0d cycles%s)",
              test_name, hb_trace_pkg::kind_name(a.kind), a.stream, a.first, a.last,
              a.last - a.first, copy_a >= 0 ? $sformatf(", copy %0d", copy_a) : "",
              hb_trace_pkg::kind_name(b.kind), b.stream, b.first, b.last, b.last - b.first,
              copy_b >= 0 ? $sformatf(", copy %0d", copy_b) : "");
          found = 1;
          break;
        end
      end
      if (!found) begin
        string copies;
        copies = "";
        if (expect_entry.other_copy) copies = " on the other copy of its class";
        failures.push_back($sformatf(
                           "no %s of stream %s beside a %s of another stream %s%s (EXPECT_BESIDE line %0d)",
                           hb_trace_pkg::kind_name(expect_entry.kinds[0]),
                           expect_entry.streams[0] < 0 ? "*" : $sformatf("%0d", expect_entry.streams[0]),
                           hb_trace_pkg::kind_name(expect_entry.kinds[1]),
                           expect_entry.streams[1] < 0 ? "*" : $sformatf("%0d", expect_entry.streams[1]),
                           copies, expect_entry.line));
      end
    end

    if (hb_trace_pkg::disable_in_stream >= 0) disable_in_check();
    if (scenario.codes_at_disable >= 0) codes_at_disable_check(scenario.codes_at_disable);

    if (hb_trace_pkg::flip_after_handover && !hb_trace_pkg::flip_done)
      failures.push_back($sformatf("the owner record of stream %0d was never flipped at a hand-over",
                                   hb_trace_pkg::flip_stream));
  endtask

  function automatic int scenario_beats();
    int total;
    total = 0;
    foreach (scenario.packets[i]) total += scenario.packets[i].data.size();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      foreach (scenario.rounds[s][i]) begin
        if (!scenario.rounds[s][i].drop) total += scenario.rounds[s][i].data.size();
      end
    end
    return total;
  endfunction

  // A pass with rst_n asserted in mid-traffic, then a transfer on every port
  // in the first cycle after the reset ends.
  task automatic interrupted_pass(input longint watchdog);
    hb_run_state state;
    longint start;
    int trigger_beats;
    int extra_cycles;
    int total_beats;
    string active;
    int edge_count;
    int aw_edge;
    int w_edge;
    int ar_edge;
    int s_edge;
    int b_edge;
    int r_edge;
    bit frame_seen;
    hb_packet probe;
    int probe_beat;
    int probe_last_edge;
    int probe_edges;

    new_pass(state);
    total_beats   = scenario_beats();
    trigger_beats = random.range((total_beats + 3) / 4, (3 * total_beats + 3) / 4);
    extra_cycles  = random.range(0, 3000);
    if (scenario.reset_beat > 0) begin
      trigger_beats = scenario.reset_beat;
      extra_cycles  = 0;
    end
    fork
      host.run(scenario);
      readout.run(scenario);
      consumer.run();
    join_none

    start = cycle;
    while (readout.beats_sent < trigger_beats && !state.readout_done) begin
      @(posedge clk);
      if (cycle - start > watchdog) begin
        failures.push_back($sformatf(
                           "interrupted pass: %0d of %0d beats sent in %0d cycles",
                           readout.beats_sent,
                           trigger_beats,
                           watchdog
                           ));
        break;
      end
    end
    repeat (extra_cycles) @(posedge clk);
    $display("%s: rst_n asserted %0d beats into the traffic, %0d cycles later", test_name,
             readout.beats_sent, extra_cycles);

    // assert rst_n between edges and drop every VALID with it
    repeat (random.range(1, 9)) #(CLOCK_PERIOD_NS / 10.0);
    state.abort = 1;
    rst_n <= 1'b0;
    drive_idle();
    #1;
    active = outputs_in_reset();
    if (active.len() != 0) failures.push_back({"active right after rst_n fell:", active});
    repeat (random.range(
        2, 12
    )) begin
      @(posedge clk);
      active = outputs_in_reset();
      if (active.len() != 0) failures.push_back({"active during reset:", active});
    end

    // offer a write, a read and an input beat from the first cycle after reset
    @(negedge clk);
    rst_n <= 1'b1;
    host_if.awvalid <= 1'b1;
    host_if.awaddr <= HB_REG_IRQ_ENABLE;
    host_if.wvalid <= 1'b1;
    host_if.wdata <= '0;
    host_if.wstrb <= 4'hF;
    host_if.bready <= 1'b1;
    host_if.arvalid <= 1'b1;
    host_if.araddr <= HB_REG_ID;
    host_if.rready <= 1'b1;
    // a scenario may give a whole packet in place of the one-beat probe
    probe = scenario.probe_packet;
    probe_beat = 0;
    probe_last_edge = 0;
    probe_edges = PROBE_TIMEOUT;
    syn_if.tvalid <= 1'b1;
    if (probe == null) begin
      syn_if.tdata <= '0;
      syn_if.tdest <= '0;
      syn_if.tlast <= 1'b1;
    end else begin
      syn_if.tdata <= probe.data[0];
      syn_if.tdest <= probe.dest[0];
      syn_if.tlast <= probe.tlast_beat == 0;
      // every beat may wait 3 cycles for its ready
      if (FIRST_READY_EDGE + 4 * probe.data.size() > probe_edges)
        probe_edges = FIRST_READY_EDGE + 4 * probe.data.size();
    end
    cor_if.tready <= 1'b1;

    aw_edge = 0;
    w_edge = 0;
    ar_edge = 0;
    s_edge = 0;
    b_edge = 0;
    r_edge = 0;
    frame_seen = 0;
    for (edge_count = 1; edge_count <= probe_edges; edge_count++) begin
      @(posedge clk);
      if (host_if.awvalid && host_if.awready) begin
        aw_edge = edge_count;
        host_if.awvalid <= 1'b0;
      end
      if (host_if.wvalid && host_if.wready) begin
        w_edge = edge_count;
        host_if.wvalid <= 1'b0;
      end
      if (host_if.arvalid && host_if.arready) begin
        ar_edge = edge_count;
        host_if.arvalid <= 1'b0;
      end
      if (syn_if.tvalid && syn_if.tready) begin
        if (probe_beat == 0) s_edge = edge_count;
        probe_beat++;
        probe_last_edge = edge_count;
        if (probe != null && probe_beat < probe.data.size()) begin
          syn_if.tdata <= probe.data[probe_beat];
          syn_if.tdest <= probe.dest[probe_beat];
          syn_if.tlast <= probe.tlast_beat == probe_beat;
        end else begin
          syn_if.tvalid <= 1'b0;
          syn_if.tlast  <= 1'b0;
        end
      end
      if (host_if.bvalid && host_if.bready) begin
        b_edge = edge_count;
        host_if.bready <= 1'b0;
        if (host_if.bresp != 2'b00) failures.push_back("probe write: BRESP not OKAY");
      end
      if (host_if.rvalid && host_if.rready) begin
        r_edge = edge_count;
        host_if.rready <= 1'b0;
        if (host_if.rdata != HB_ID_VALUE || host_if.rresp != 2'b00)
          failures.push_back($sformatf(
                             "probe read of ID: %08h resp %0d", host_if.rdata, host_if.rresp));
      end
      if (cor_if.tvalid && !frame_seen) begin
        frame_seen = 1;
        failures.push_back(
            $sformatf("m_axis_tvalid %0d edges after reset, with no stream enabled", edge_count));
      end
    end
    cor_if.tready <= 1'b0;

    if (aw_edge != FIRST_READY_EDGE || w_edge != FIRST_READY_EDGE ||
        ar_edge != FIRST_READY_EDGE || s_edge != FIRST_READY_EDGE)
      failures.push_back($sformatf(
                         "AW, W, AR, s_axis taken on edges %0d %0d %0d %0d after reset, not %0d",
                         aw_edge,
                         w_edge,
                         ar_edge,
                         s_edge,
                         FIRST_READY_EDGE
                         ));
    if (b_edge == 0 || r_edge == 0)
      failures.push_back($sformatf(
                         "after reset no %s%s within %0d cycles",
                         b_edge == 0 ? "B " : "",
                         r_edge == 0 ? "R" : "",
                         PROBE_TIMEOUT
                         ));
    if (probe != null) probe_check(probe, probe_beat, probe_last_edge);
    foreach (state.errors[i]) $display("  %s: interrupted pass: %s", test_name, state.errors[i]);
  endtask

  // Reads ERRLOG until an entry reads invalid, at most MAX_LOG_DRAIN times.
  // full is set when the last of those reads still took an entry.
  task automatic drain_errlog(ref logic [31:0] entries[$], output bit read_failed,
                              output bit full);
    read_failed = 0;
    full = 0;
    for (int i = 0; i < MAX_LOG_DRAIN; i++) begin
      logic [31:0] data;
      logic [1:0] resp;
      bit ok;
      host.read(HB_REG_ERRLOG, data, resp, ok);
      if (!ok || resp != 2'b00) begin
        read_failed = 1;
        break;
      end
      if (!data[HB_ERRLOG_VALID_BIT]) break;
      entries.push_back(data);
      if (i == MAX_LOG_DRAIN - 1) full = 1;
    end
  endtask

  // Every beat of the probe packet taken, then its log entries and nothing
  // else, since the reset emptied the log.
  task automatic probe_check(input hb_packet probe, input int taken, input int last_edge);
    logic [31:0] entries[$];
    hb_scenario  expected;
    string       problems[$];
    bit          read_failed;
    bit          full;
    $display("%s: probe packet of %0d beats after reset, %0d taken by edge %0d", test_name,
             probe.data.size(), taken, last_edge);
    if (taken != probe.data.size())
      failures.push_back($sformatf("probe packet after reset: %0d of %0d beats taken", taken,
                                   probe.data.size()));
    // The host threads of the pass have seen the abort by now, so the host
    // reads the log on a state of its own.
    repeat (PROBE_TIMEOUT) @(posedge clk);
    host.state = new();
    drain_errlog(entries, read_failed, full);
    if (read_failed) failures.push_back("probe packet after reset: ERRLOG read failed");
    expected = new();
    expected.errors = scenario.probe_errors;
    compare_errlog(expected, entries, problems);
    foreach (problems[i]) failures.push_back({"probe packet after reset: ", problems[i]});
    foreach (entries[i])
    $display("%s: log entry after the probe: code %0d stream %0d detail %04h", test_name,
             entries[i][HB_ERRLOG_CODE_LSB+:HB_ERR_CODE_W],
             entries[i][HB_ERRLOG_STREAM_LSB+:HB_STREAM_W],
             entries[i][HB_ERRLOG_DETAIL_LSB+:HB_ERR_DETAIL_W]);
  endtask

  function automatic string meet_summary();
    string text;
    text = "";
    for (int kind = 0; kind < MEET_KINDS; kind++) begin
      text = {
        text, $sformatf("%s%s %0d", kind == 0 ? "" : ", ", meet_name(kind), host.meets[kind])
      };
    end
    return text;
  endfunction

  // the full pass, compared against the scenario
  task automatic checked_pass(input longint watchdog, input int frames_file);
    hb_run_state state;
    hb_scoreboard scoreboard;
    longint start;
    logic [31:0] entries[$];
    bit timed_out;
    bit read_failed;
    bit full;

    new_pass(state);
    engines_used = '0;
    scoreboard = new(scenario, frames_file);
    start = cycle;
    timed_out = 0;
    fork
      host.run(scenario);
      readout.run(scenario);
      consumer.run();
    join_none

    forever begin
      @(posedge clk);
      while (consumer.received.size() != 0) scoreboard.check(consumer.received.pop_front());
      if (state.host_done && state.readout_done && scoreboard.all_received() &&
          cycle - start >= scenario.done_after)
        break;
      if (cycle - start > watchdog) begin
        timed_out = 1;
        break;
      end
    end
    consumer.stop = 1;
    @(posedge clk);
    while (consumer.received.size() != 0) scoreboard.check(consumer.received.pop_front());

    scoreboard.report(test_name);
    trace_checks();
    foreach (scoreboard.errors[i]) failures.push_back(scoreboard.errors[i]);
    foreach (state.errors[i]) failures.push_back(state.errors[i]);
    if (timed_out)
      failures.push_back($sformatf(
                         "watchdog after %0d cycles: host %s, readout %s, %0d of %0d frames",
                         watchdog,
                         state.host_done ? "done" : "busy",
                         state.readout_done ? "done" : "busy",
                         scoreboard.checked,
                         scenario.frame_count
                         ));
    if (consumer.in_frame()) failures.push_back("a frame still in progress at the end");

    // The log is drained after a watchdog too, as long as the host is free,
    // because its entries usually tell why frames are missing.
    if (!state.host_done) state.abort = 1;
    else begin
      drain_errlog(entries, read_failed, full);
      if (read_failed) failures.push_back("ERRLOG read failed");
      if (full) failures.push_back("ERRLOG does not run empty");
      // entries popped by AXIL_POP reads count with the drained ones
      foreach (state.popped[i]) entries.push_back(state.popped[i]);
      if (scenario.expect_edges_given || scenario.meets_end_min > 0)
        scoreboard.expect_deadline_entries();
      compare_errlog(scenario, entries, failures);
    end

    if (scenario.expect_engines && engines_used != '1)
      failures.push_back($sformatf("engines used %b, expected all", engines_used));

    if (scenario.expect_overlap) begin
      string missing;
      missing = "";
      $display("%s: requests that meet: %s", test_name, meet_summary());
      for (int kind = 0; kind < MEET_KINDS; kind++) begin
        if (host.meets[kind] == 0) missing = {missing, " ", meet_name(kind)};
      end
      if (missing.len() != 0) failures.push_back({"requests that never met:", missing});
    end

    $display("%s: %0d frames checked, %0d error-log entries", test_name, scoreboard.checked,
             entries.size());
  endtask

  initial begin
    string vector_path;
    string frames_path;
    int unsigned seed;
    int ready_percent;
    longint watchdog;
    int frames_file;
    bit reset_test;

    drive_idle();
    if (!$value$plusargs("vec=%s", vector_path)) begin
      $display("FAIL hb_top_tb: no +vec=<file>");
      $fatal(1);
    end
    if (!$value$plusargs("name=%s", test_name)) test_name = "hb_top_tb";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    reset_test = $test$plusargs("reset_test");

    scenario   = new();
    if (!scenario.load(vector_path)) begin
      $display("FAIL %s: vector %s", test_name, scenario.problems[0]);
      $fatal(1);
    end
    if (!$value$plusargs("ready=%d", ready_percent))
      ready_percent = scenario.ready_percent > 0 ? scenario.ready_percent : DEFAULT_READY_PERCENT;
    if (!$value$plusargs("watchdog=%d", watchdog))
      watchdog = scenario.done_after + scenario.done_after / 2 + longint'(WATCHDOG_MARGIN);

    frames_file = 0;
    if ($value$plusargs("frames=%s", frames_path)) begin
      frames_file = $fopen(frames_path, "w");
      if (frames_file == 0) begin
        $display("FAIL %s: cannot write %s", test_name, frames_path);
        $fatal(1);
      end
    end

    random = new(seed);
    host = new(host_if, seed * 3 + 1);
    host.probe = probe_if;
    readout = new(syn_if, seed * 3 + 2);
    consumer = new(cor_if, seed * 3 + 3, ready_percent, scenario.consumer_no_stall);

    // rst_n falls after time zero, so the asynchronous reset sees an edge
    #1;
    apply_reset();
    if (reset_test) begin
      interrupted_pass(watchdog);
      apply_reset();
    end
    checked_pass(watchdog, frames_file);
    if (frames_file != 0) $fclose(frames_file);

    $display("ITER_MAX %s %0d", test_name, iteration_max);
    if (failures.size() == 0) begin
      $display("PASS %s: %0d frames, seed %0d, max %0d cycles per iteration", test_name,
               scenario.frame_count, seed, iteration_max);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d problems, seed %0d)", test_name, failures[0], failures.size(),
               seed);
      for (int i = 1; i < failures.size() && i < 20; i++)
      $display("  %s: %s", test_name, failures[i]);
      $fatal(1, "top-level testbench failed");
    end
  end

endmodule
