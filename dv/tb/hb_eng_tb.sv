// Engine testbench, driven by the model's engine vectors
module hb_eng_tb;
  import hb_tb_pkg::*;

  `include "hb_defs.vh"

  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam integer COMMIT_WORDS = 2 * HB_VAR_CYCLES;
  localparam integer DEFAULT_WATCHDOG = 60000;
  localparam integer RELEASE_TIMEOUT = 16;
  localparam integer MAX_REPORTED = 10;
  // Engine vectors give the schedule rows as W records at their code-table
  // word number, and the saved words of EXPECT_SAVE at the word addresses of
  // a 64-bit view: lane l of marginal row b at 0x100 + 64 l + b, half h of
  // decision row b at 0x400 + 2b + h (best solution) or 0x480 + 2b + h (best
  // unconverged), and the relay state words at their access address.
  localparam integer SCHED_WORDS = HB_VAR_CYCLES * HB_SCHED_WORDS;
  localparam integer VEC_MARG = 'h100;
  localparam integer VEC_MARG_STRIDE = 64;
  localparam integer VEC_DEC_SOL = 'h400;
  localparam integer VEC_DEC_UNC = 'h480;
  localparam integer DEC_HALF_W = HB_DEC_W / 2;
  localparam integer CX_ROWS = 2 * HB_VAR_CYCLES;
  // one iteration, the scan beside the next phase and the final scan
  localparam integer ABORT_LIMIT = 2 * HB_ITER_BUDGET + HB_HANDOVER_MAX;

  typedef struct {
    int          iteration;
    int          lane;
    int          slot;
    int          word;
    logic [63:0] data;
  } snapshot_t;

  // A truncated case may end at either of two iterations, so it lists one
  // outcome per allowed end.
  class outcome_t;
    int          iterations;
    int          legs;
    int          solutions;
    bit          unconverged;
    bit          zero_exit;
    bit          truncated;
    logic [47:0] commit_data [COMMIT_WORDS];
    bit          commit_given[COMMIT_WORDS];
  endclass

  class engine_case_t;
    string             name;
    int                line;
    string             parse_error          = "";
    logic      [ 10:0] write_addr      [$];
    logic      [ 63:0] write_data      [$];
    logic      [  7:0] wide_row        [$];
    logic      [767:0] wide_data       [$];
    bit                has_start;
    outcome_t          outcomes        [$];
    longint            max_cycles           = -1;
    snapshot_t         c2v_expect      [$];
    snapshot_t         v2c_expect      [$];
    snapshot_t         marg_expect     [$];

    // stop, save and restore
    int                stop_request         = -1;
    bit                expect_stop;
    bit                expect_no_stop;
    int                stop_iterations;
    int                stop_legs;
    int                stop_solutions;
    logic      [ 10:0] save_addr       [$];
    logic      [ 63:0] save_data       [$];
    logic      [ 63:0] save_mask       [$];
    logic      [ 10:0] scrub_addr      [$];
    logic      [ 63:0] scrub_data      [$];
    logic      [  7:0] scrub_wide_row  [$];
    logic      [767:0] scrub_wide_data [$];
    outcome_t          scrub_outcome;
    bit                restore_reset;

    // truncation and abort requests
    int                trunc_request        = -1;
    int                trunc_delay;
    int                abort_request        = -1;
    int                abort_delay;
    bit                expect_abort;
  endclass

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  // engine ports
  logic         eng_start = 1'b0;
  logic         eng_resume = 1'b0;
  logic         eng_stop_req = 1'b0;
  logic         eng_trunc_req = 1'b0;
  logic         eng_abort_req = 1'b0;
  logic         eng_release = 1'b0;
  logic         eng_wr_valid = 1'b0;
  logic [ 10:0] eng_wr_addr = '0;
  logic [ 63:0] eng_wr_data = '0;
  logic         eng_rd_valid = 1'b0;
  logic [ 10:0] eng_rd_addr = '0;
  wire          eng_rd_data_valid;
  wire  [ 63:0] eng_rd_data;
  logic         eng_cx_wr_valid = 1'b0;
  logic [  7:0] eng_cx_wr_row = '0;
  logic [767:0] eng_cx_wr_data = '0;
  logic         eng_cx_rd_valid = 1'b0;
  logic [  7:0] eng_cx_rd_row = '0;
  wire          eng_cx_rd_data_valid;
  wire  [767:0] eng_cx_rd_data;
  logic         eng_sc_wr_valid = 1'b0;
  logic [  2:0] eng_sc_wr_copy = '0;
  logic [  5:0] eng_sc_wr_row = '0;
  logic [  1:0] eng_sc_wr_word = '0;
  logic [ 63:0] eng_sc_wr_data = '0;
  wire  [  1:0] eng_state;
  wire  [ 63:0] eng_win;
  wire          eng_iter_tick;
  wire          eng_leg_tick;
  wire          eng_done;
  wire  [ 23:0] eng_result;

  hb_eng u_eng (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_start           (eng_start),
      .eng_resume          (eng_resume),
      .eng_stop_req        (eng_stop_req),
      .eng_trunc_req       (eng_trunc_req),
      .eng_abort_req       (eng_abort_req),
      .eng_release         (eng_release),
      .eng_wr_valid        (eng_wr_valid),
      .eng_wr_addr         (eng_wr_addr),
      .eng_wr_data         (eng_wr_data),
      .eng_rd_valid        (eng_rd_valid),
      .eng_rd_addr         (eng_rd_addr),
      .eng_rd_data_valid   (eng_rd_data_valid),
      .eng_rd_data         (eng_rd_data),
      .eng_cx_wr_valid     (eng_cx_wr_valid),
      .eng_cx_wr_row       (eng_cx_wr_row),
      .eng_cx_wr_data      (eng_cx_wr_data),
      .eng_cx_rd_valid     (eng_cx_rd_valid),
      .eng_cx_rd_row       (eng_cx_rd_row),
      .eng_cx_rd_data_valid(eng_cx_rd_data_valid),
      .eng_cx_rd_data      (eng_cx_rd_data),
      .eng_sc_wr_valid     (eng_sc_wr_valid),
      .eng_sc_wr_copy      (eng_sc_wr_copy),
      .eng_sc_wr_row       (eng_sc_wr_row),
      .eng_sc_wr_word      (eng_sc_wr_word),
      .eng_sc_wr_data      (eng_sc_wr_data),
      .eng_state           (eng_state),
      .eng_win             (eng_win),
      .eng_iter_tick       (eng_iter_tick),
      .eng_leg_tick        (eng_leg_tick),
      .eng_done            (eng_done),
      .eng_result          (eng_result)
  );

  // edge and marginal memory views
  wire [63:0] c2v_view[HB_BANKS][HB_CHECK_CYCLES];
  wire [63:0] v2c_view[HB_BANKS][HB_CHECK_CYCLES];
  wire [63:0] marg0_view[HB_POSITIONS][HB_VAR_CYCLES];
  wire [63:0] marg1_view[HB_POSITIONS][HB_VAR_CYCLES];

  for (genvar lane = 0; lane < HB_CHECK_LANES; lane++) begin : g_bank_lane
    for (genvar slot = 0; slot < HB_SLOTS; slot++) begin : g_bank_slot
      for (genvar word = 0; word < HB_CHECK_CYCLES; word++) begin : g_word
        assign c2v_view[lane*HB_SLOTS+slot][word] =
            u_eng.u_emem.g_lane[lane].g_slot[slot].u_c2v.mem[word];
        assign v2c_view[lane*HB_SLOTS+slot][word] =
            u_eng.u_emem.g_lane[lane].g_slot[slot].u_v2c.mem[word];
      end
    end
  end

  for (genvar lane = 0; lane < HB_POSITIONS; lane++) begin : g_marg_lane
    for (genvar word = 0; word < HB_VAR_CYCLES; word++) begin : g_word
      assign marg0_view[lane][word] = u_eng.u_vnu.g_lane[lane].u_marg0.mem[word];
      assign marg1_view[lane][word] = u_eng.u_vnu.g_lane[lane].u_marg1.mem[word];
    end
  end

  // Every variable phase that writes marginals writes all 12 lanes, so the
  // write strobes of lane 0 tell which copy is the write copy of that phase.
  wire marg0_write = u_eng.u_vnu.g_lane[0].u_marg0.ram_en && u_eng.u_vnu.g_lane[0].u_marg0.ram_we;
  wire marg1_write = u_eng.u_vnu.g_lane[0].u_marg1.ram_en && u_eng.u_vnu.g_lane[0].u_marg1.ram_we;

  // vector loading
  engine_case_t cases[$];
  string vector_path;
  int file_errors;
  int commits_file = 0;

  function automatic void case_error(engine_case_t entry, input int line, input string text);
    if (entry.parse_error.len() == 0) entry.parse_error = $sformatf("line %0d: %s", line, text);
  endfunction

  function automatic bit dec_fields(input string tokens[$], input int first, input int count,
                                    output longint values[$]);
    values.delete();
    for (int i = first; i < first + count; i++) begin
      longint value;
      if (!parse_dec(tokens[i], value)) return 0;
      values.push_back(value);
    end
    return 1;
  endfunction

  task automatic load_vectors(input string path);
    int fd;
    int line_number;
    bit in_case;
    engine_case_t current;
    string line;
    string tokens[$];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open vector file", path);
      file_errors++;
      return;
    end

    line_number = 0;
    in_case = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      longint values[$];
      logic [63:0] hex_value;
      line_number++;
      if (is_blank_or_comment(line)) continue;
      split_tokens(line, tokens);

      if (tokens[0] == "CASE") begin
        if (in_case || tokens.size() != 2) begin
          $display("FAIL %s: line %0d: CASE inside a case or without a name", path, line_number);
          file_errors++;
        end
        current = new();
        current.name = (tokens.size() > 1) ? tokens[1] : $sformatf("line%0d", line_number);
        current.line = line_number;
        in_case = 1;
        continue;
      end

      if (!in_case) begin
        $display("FAIL %s: line %0d: record outside a case", path, line_number);
        file_errors++;
        continue;
      end

      case (tokens[0])
        "W": begin
          logic [63:0] address;
          if (tokens.size() != 3 || !parse_hex(
                  tokens[1], address
              ) || !parse_hex(
                  tokens[2], hex_value
              ) || address > 64'h7FF)
            case_error(current, line_number, "bad W record");
          else if (current.has_start) case_error(current, line_number, "W after START");
          else begin
            current.write_addr.push_back(address[10:0]);
            current.write_data.push_back(hex_value);
          end
        end

        "WX", "SCRUB_WX": begin
          logic [ 63:0] row;
          logic [767:0] wide_value;
          if (tokens.size() != 3 || !parse_hex(
                  tokens[1], row
              ) || !parse_hex_wide(
                  tokens[2], wide_value
              ) || row > 64'hFF)
            case_error(current, line_number, {"bad ", tokens[0], " record"});
          else if (tokens[0] == "WX" && current.has_start)
            case_error(current, line_number, "WX after START");
          else if (tokens[0] == "WX") begin
            current.wide_row.push_back(row[7:0]);
            current.wide_data.push_back(wide_value);
          end else begin
            current.scrub_wide_row.push_back(row[7:0]);
            current.scrub_wide_data.push_back(wide_value);
          end
        end

        "START": begin
          if (tokens.size() != 1 || current.has_start)
            case_error(current, line_number, "bad START");
          current.has_start = 1;
        end

        "EXPECT_RESULT": begin
          if (!(tokens.size() inside {6, 7}) || !dec_fields(tokens, 1, tokens.size() - 1, values))
            case_error(current, line_number, "bad EXPECT_RESULT record");
          else begin
            outcome_t outcome;
            outcome = new();
            outcome.iterations = int'(values[0]);
            outcome.legs = int'(values[1]);
            outcome.solutions = int'(values[2]);
            outcome.unconverged = values[3] != 0;
            outcome.zero_exit = values[4] != 0;
            outcome.truncated = tokens.size() == 7 && values[5] != 0;
            current.outcomes.push_back(outcome);
          end
        end

        "STOP_REQ", "EXPECT_STOP": begin
          int fields;
          fields = (tokens[0] == "STOP_REQ") ? 1 : 3;
          if (tokens.size() != fields + 1 || !dec_fields(tokens, 1, fields, values))
            case_error(current, line_number, {"bad ", tokens[0], " record"});
          else if (tokens[0] == "STOP_REQ") current.stop_request = int'(values[0]);
          else begin
            current.expect_stop = 1;
            current.stop_iterations = int'(values[0]);
            current.stop_legs = int'(values[1]);
            current.stop_solutions = int'(values[2]);
          end
        end

        "EXPECT_NO_STOP": current.expect_no_stop = 1;
        "RESTORE_RESET":  current.restore_reset = 1;
        "EXPECT_ABORT":   current.expect_abort = 1;

        "TRUNC_REQ", "ABORT_REQ": begin
          if (tokens.size() != 3 || !dec_fields(tokens, 1, 2, values))
            case_error(current, line_number, {"bad ", tokens[0], " record"});
          else if (tokens[0] == "TRUNC_REQ") begin
            current.trunc_request = int'(values[0]);
            current.trunc_delay   = int'(values[1]);
          end else begin
            current.abort_request = int'(values[0]);
            current.abort_delay   = int'(values[1]);
          end
        end

        "EXPECT_SAVE": begin
          logic [63:0] address;
          logic [63:0] mask;
          if (tokens.size() != 4 || !parse_hex(
                  tokens[1], address
              ) || !parse_hex(
                  tokens[2], hex_value
              ) || !parse_hex(
                  tokens[3], mask
              ) || address > 64'h7FF)
            case_error(current, line_number, "bad EXPECT_SAVE record");
          else begin
            current.save_addr.push_back(address[10:0]);
            current.save_data.push_back(hex_value);
            current.save_mask.push_back(mask);
          end
        end

        "SCRUB_RESULT": begin
          if (tokens.size() != 6 || !dec_fields(tokens, 1, 5, values))
            case_error(current, line_number, "bad SCRUB_RESULT record");
          else begin
            current.scrub_outcome = new();
            current.scrub_outcome.iterations = int'(values[0]);
            current.scrub_outcome.legs = int'(values[1]);
            current.scrub_outcome.solutions = int'(values[2]);
            current.scrub_outcome.unconverged = values[3] != 0;
            current.scrub_outcome.zero_exit = values[4] != 0;
          end
        end

        "SCRUB_W": begin
          logic [63:0] address;
          if (tokens.size() != 3 || !parse_hex(
                  tokens[1], address
              ) || !parse_hex(
                  tokens[2], hex_value
              ) || address > 64'h7FF)
            case_error(current, line_number, "bad SCRUB_W record");
          else begin
            current.scrub_addr.push_back(address[10:0]);
            current.scrub_data.push_back(hex_value);
          end
        end

        "EXPECT_COMMIT": begin
          if (tokens.size() != 4 || !dec_fields(
                  tokens, 1, 2, values
              ) || !parse_hex(
                  tokens[3], hex_value
              ) || values[0] >= longint'(HB_VAR_CYCLES) || values[1] > 1 || hex_value[63:48] != 0)
            case_error(current, line_number, "bad EXPECT_COMMIT record");
          else if (current.outcomes.size() == 0)
            case_error(current, line_number, "EXPECT_COMMIT before EXPECT_RESULT");
          else begin
            int index;
            index = int'(2 * values[0] + values[1]);
            current.outcomes[$].commit_data[index] = hex_value[47:0];
            current.outcomes[$].commit_given[index] = 1;
          end
        end

        "EXPECT_C2V", "EXPECT_V2C": begin
          if (tokens.size() != 6 || !dec_fields(
                  tokens, 1, 4, values
              ) || !parse_hex(
                  tokens[5], hex_value
              ) || values[1] >= longint'(HB_CHECK_LANES) || values[2] >= longint'(HB_SLOTS) ||
                  values[3] >= longint'(HB_CHECK_CYCLES))
            case_error(current, line_number, {"bad ", tokens[0], " record"});
          else begin
            snapshot_t entry;
            entry = '{
                int'(values[0]),
                int'(values[1]),
                int'(values[2]),
                int'(values[3]),
                hex_value
            };
            if (tokens[0] == "EXPECT_C2V") current.c2v_expect.push_back(entry);
            else current.v2c_expect.push_back(entry);
          end
        end

        "EXPECT_MARG": begin
          if (tokens.size() != 5 || !dec_fields(
                  tokens, 1, 3, values
              ) || !parse_hex(
                  tokens[4], hex_value
              ) || values[1] >= longint'(HB_POSITIONS) || values[2] >= longint'(HB_VAR_CYCLES))
            case_error(current, line_number, "bad EXPECT_MARG record");
          else
            current.marg_expect.push_back('{int'(values[0]), int'(values[1]), 0, int'(values[2]),
                                          hex_value});
        end

        "EXPECT_MAX_CYCLES": begin
          if (tokens.size() != 2 || !dec_fields(tokens, 1, 1, values))
            case_error(current, line_number, "bad EXPECT_MAX_CYCLES record");
          else current.max_cycles = values[0];
        end

        "END": begin
          if (!current.has_start) case_error(current, line_number, "no START");
          if (current.outcomes.size() == 0 && !current.expect_abort)
            case_error(current, line_number, "no EXPECT_RESULT");
          if (current.outcomes.size() != 0 && current.expect_abort)
            case_error(current, line_number, "EXPECT_RESULT in an abort case");
          if (current.abort_request >= 0 && !current.expect_abort)
            case_error(current, line_number, "ABORT_REQ without EXPECT_ABORT");
          if (current.stop_request >= 0 && current.expect_stop == current.expect_no_stop)
            case_error(current, line_number, "STOP_REQ needs one of EXPECT_STOP, EXPECT_NO_STOP");
          if ((current.scrub_addr.size() != 0) != (current.scrub_outcome != null))
            case_error(current, line_number, "a scrub window needs exactly one SCRUB_RESULT");
          foreach (current.outcomes[k])
          for (int i = 0; i < COMMIT_WORDS; i++)
          if (!current.outcomes[k].commit_given[i]) begin
            case_error(current, line_number, $sformatf("no EXPECT_COMMIT for word %0d", i));
            break;
          end
          cases.push_back(current);
          in_case = 0;
        end

        default: case_error(current, line_number, {"unknown record ", tokens[0]});
      endcase
    end
    $fclose(fd);

    if (in_case) begin
      $display("FAIL %s: case %s has no END", path, current.name);
      file_errors++;
    end
    if (cases.size() == 0) begin
      $display("FAIL %s: no case", path);
      file_errors++;
    end
  endtask

  // cycle counter, read latency and phase monitors
  longint cycle = 0;
  bit monitor_on = 1'b0;
  bit trace = 1'b0;

  int done_pulses;
  logic [1:0] done_state;
  int iter_ticks;
  int leg_ticks;
  longint last_tick_cycle;
  bit tick_seen;
  bit leg_since_tick;
  int max_iter_cycles;

  longint read_issue_cycle[$];
  logic [63:0] read_data[$];
  int read_latency_errors;
  longint cx_issue_cycle[$];
  logic [767:0] cx_data[$];
  int cx_latency_errors;
  longint cx_last_cycle;

  logic [1:0] phase_kind_now;
  logic [1:0] phase_mode_now;
  int phase_iteration;
  bit last_start_later_init;
  int marg0_writes;
  int marg1_writes;
  int capture_countdown;
  logic [1:0] capture_kind;
  logic [1:0] capture_mode;
  int capture_iteration;
  int capture_copy;
  int monitor_errors;
  string monitor_message;

  logic [63:0] c2v_seen[int];
  logic [63:0] v2c_seen[int];
  logic [63:0] marg_seen[int];
  engine_case_t active_case;

  task automatic clear_monitors();
    done_pulses = 0;
    iter_ticks = 0;
    leg_ticks = 0;
    tick_seen = 0;
    leg_since_tick = 0;
    max_iter_cycles = 0;
    read_issue_cycle.delete();
    read_data.delete();
    read_latency_errors = 0;
    cx_issue_cycle.delete();
    cx_data.delete();
    cx_latency_errors = 0;
    phase_iteration = -1;
    last_start_later_init = 0;
    capture_countdown = 0;
    monitor_errors = 0;
    monitor_message = "";
    c2v_seen.delete();
    v2c_seen.delete();
    marg_seen.delete();
  endtask

  function automatic void monitor_error(input string text);
    if (monitor_errors == 0) monitor_message = text;
    monitor_errors++;
  endfunction

  // A phase writes every word of the edge memory it fills, so no byte of it
  // may carry the invalid tag afterwards.
  function automatic string invalid_word(input bit c2v);
    for (int bank = 0; bank < HB_BANKS; bank++) begin
      for (int word = 0; word < HB_CHECK_CYCLES; word++) begin
        logic [63:0] data;
        data = c2v ? c2v_view[bank][word] : v2c_view[bank][word];
        for (int t = 0; t < HB_ROUNDS; t++) begin
          if (data[8*t+HB_MSG_EXN_LSB+:HB_EXN_W] == HB_EXN_INVALID)
            return $sformatf(
                "%s lane %0d slot %0d addr %0d holds %016h",
                c2v ? "C2V" : "V2C",
                bank / HB_SLOTS,
                bank % HB_SLOTS,
                word,
                data
            );
        end
      end
    end
    return "";
  endfunction

  task automatic capture_snapshots();
    string invalid;
    bit later_init;
    bit abandoned;

    // A check phase that runs beside a scan ending the leg or the window may
    // be abandoned before it has written every word.
    later_init = capture_kind == HB_PHASE_INIT && capture_mode == HB_VMODE_LATER_INIT;
    abandoned = eng_state != HB_ESTATE_RUNNING ||
        (capture_kind == HB_PHASE_CHECK && phase_kind_now == HB_PHASE_INIT);
    invalid = abandoned ? "" : invalid_word(capture_kind == HB_PHASE_CHECK);
    if (invalid.len() != 0)
      monitor_error($sformatf(
                    "invalid tag after the %s phase of iteration %0d: %s",
                    capture_kind == HB_PHASE_CHECK ? "check" : "variable",
                    capture_iteration,
                    invalid
                    ));

    if (capture_kind == HB_PHASE_CHECK) begin
      foreach (active_case.c2v_expect[i]) begin
        snapshot_t entry;
        entry = active_case.c2v_expect[i];
        if (entry.iteration == capture_iteration)
          c2v_seen[i] = c2v_view[entry.lane*HB_SLOTS+entry.slot][entry.word];
      end
      return;
    end

    // a later leg's initial pass has no snapshot of its own
    if (later_init) return;

    foreach (active_case.v2c_expect[i]) begin
      snapshot_t entry;
      entry = active_case.v2c_expect[i];
      if (entry.iteration == capture_iteration)
        v2c_seen[i] = v2c_view[entry.lane*HB_SLOTS+entry.slot][entry.word];
    end

    foreach (active_case.marg_expect[i]) begin
      snapshot_t entry;
      entry = active_case.marg_expect[i];
      if (entry.iteration != capture_iteration) continue;
      if (capture_copy < 0) begin
        monitor_error($sformatf("iteration %0d: no single marginal write copy", capture_iteration));
        break;
      end
      marg_seen[i] = (capture_copy == 0) ? marg0_view[entry.lane][entry.word] :
          marg1_view[entry.lane][entry.word];
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n && monitor_on) begin
      if (eng_done) begin
        done_pulses++;
        done_state = eng_state;
      end
      if (eng_leg_tick) begin
        leg_ticks++;
        leg_since_tick = 1;
      end
      if (eng_iter_tick) begin
        iter_ticks++;
        if (tick_seen && !leg_since_tick && int'(cycle - last_tick_cycle) > max_iter_cycles)
          max_iter_cycles = int'(cycle - last_tick_cycle);
        tick_seen = 1;
        leg_since_tick = 0;
        last_tick_cycle = cycle;
      end

      // access-port read latency
      if (eng_rd_valid) read_issue_cycle.push_back(cycle);
      if (eng_rd_data_valid) begin
        if (read_issue_cycle.size() == 0 ||
            cycle - read_issue_cycle.pop_front() != longint'(HB_EACC_RD_LAT))
          read_latency_errors++;
        read_data.push_back(eng_rd_data);
      end

      // wide-port read latency
      if (eng_cx_rd_valid) cx_issue_cycle.push_back(cycle);
      if (eng_cx_rd_data_valid) begin
        if (cx_issue_cycle.size() == 0 ||
            cycle - cx_issue_cycle.pop_front() != longint'(HB_ECX_RD_LAT))
          cx_latency_errors++;
        cx_data.push_back(eng_cx_rd_data);
        cx_last_cycle = cycle;
      end

      // Snapshots are taken two cycles after phase_done: the last bank write
      // lands on the edge that samples phase_done, and no following phase
      // writes the same memory that early.
      if (capture_countdown > 0) begin
        capture_countdown--;
        if (capture_countdown == 0) capture_snapshots();
      end

      if (trace && (u_eng.phase_start || u_eng.phase_done || eng_iter_tick || eng_leg_tick))
        $display(
            "%0d: phase_start %0d kind %0d mode %0d phase_done %0d iter_tick %0d leg_tick %0d",
            cycle,
            u_eng.phase_start,
            u_eng.phase_kind,
            u_eng.vnu_mode,
            u_eng.phase_done,
            eng_iter_tick,
            eng_leg_tick
        );

      if (u_eng.phase_start) begin
        phase_kind_now = u_eng.phase_kind;
        phase_mode_now = u_eng.vnu_mode;
        phase_iteration = (u_eng.phase_kind == HB_PHASE_INIT) ? 0 : iter_ticks + 1;
        last_start_later_init = u_eng.phase_kind == HB_PHASE_INIT &&
            u_eng.vnu_mode == HB_VMODE_LATER_INIT;
        marg0_writes = 0;
        marg1_writes = 0;
      end
      if (marg0_write) marg0_writes++;
      if (marg1_write) marg1_writes++;

      if (u_eng.phase_done) begin
        if (phase_iteration < 0) monitor_error("phase_done without phase_start");
        else if (capture_countdown > 0) monitor_error("phase_done less than two cycles apart");
        else begin
          capture_kind = phase_kind_now;
          capture_mode = phase_mode_now;
          capture_iteration = phase_iteration;
          capture_copy = (marg0_writes > 0 && marg1_writes == 0) ? 0 :
              (marg1_writes > 0 && marg0_writes == 0) ? 1 : -1;
          capture_countdown = 2;
        end
      end
    end
  end

  // What the testbench last broadcast into each schedule slot. As in the code
  // tables, a copy goes out only when its slot lacks the rows, and a reset
  // forgets every slot.
  bit [HB_SC_SLOTS-1:0] slot_cached;
  logic [63:0] slot_words[HB_SC_SLOTS][SCHED_WORDS];

  // stimulus
  task automatic apply_reset();
    rst_n <= 1'b0;
    eng_start <= 1'b0;
    eng_resume <= 1'b0;
    eng_stop_req <= 1'b0;
    eng_trunc_req <= 1'b0;
    eng_abort_req <= 1'b0;
    eng_release <= 1'b0;
    eng_wr_valid <= 1'b0;
    eng_rd_valid <= 1'b0;
    eng_cx_wr_valid <= 1'b0;
    eng_cx_rd_valid <= 1'b0;
    eng_sc_wr_valid <= 1'b0;
    slot_cached = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  typedef struct {
    int    order;
    string text;
  } ordered_text_t;

  // V2C and marginals of iteration i come after the C2V of iteration i
  function automatic void compare_snapshots(input string kind, input snapshot_t expected[$],
                                            input logic [63:0] seen[int], input int offset,
                                            ref ordered_text_t found[$]);
    foreach (expected[i]) begin
      string where;
      where = (kind == "MARG") ? $sformatf(
          "MARG iteration %0d lane %0d b %0d",
          expected[i].iteration,
          expected[i].lane,
          expected[i].word
      ) : $sformatf(
          "%s iteration %0d lane %0d slot %0d addr %0d",
          kind,
          expected[i].iteration,
          expected[i].lane,
          expected[i].slot,
          expected[i].word
      );
      if (!seen.exists(i))
        found.push_back('{2 * expected[i].iteration + offset, {where, ": not reached"}});
      else if (seen[i] !== expected[i].data)
        found.push_back('{2 * expected[i].iteration + offset,
                        $sformatf("%s: %016h, expected %016h", where, seen[i], expected[i].data)});
    end
  endfunction

  // access-port writes, one per cycle
  task automatic write_words(input logic [10:0] addrs[$], input logic [63:0] data[$]);
    foreach (addrs[i]) begin
      @(posedge clk);
      eng_wr_valid <= 1'b1;
      eng_wr_addr  <= addrs[i];
      eng_wr_data  <= data[i];
    end
    @(posedge clk);
    eng_wr_valid <= 1'b0;
  endtask

  // A window's load words, split into the schedule rows (with the copy id
  // that WIN0 names) and the words of the access port
  typedef struct {
    int          copy;
    bit          has_schedule;
    logic [63:0] schedule[SCHED_WORDS];
    logic [10:0] addrs[$];
    logic [63:0] data[$];
  } window_load_t;

  function automatic window_load_t split_load(input logic [10:0] addrs[$],
                                              input logic [63:0] data[$]);
    window_load_t load;
    load.copy = 0;
    load.has_schedule = 0;
    foreach (addrs[i]) begin
      if (addrs[i] == HB_EA_WIN0) load.copy = int'(data[i][HB_WIN0_COPY_LSB+:HB_COPY_W]);
      if (int'(addrs[i]) < SCHED_WORDS) begin
        load.schedule[int'(addrs[i])] = data[i];
        load.has_schedule = 1;
      end else begin
        load.addrs.push_back(addrs[i]);
        load.data.push_back(data[i]);
      end
    end
    return load;
  endfunction

  // schedule broadcast, one word per cycle, skipped when the slot holds the rows
  task automatic broadcast_schedule(input window_load_t load);
    bit same;
    if (!load.has_schedule) return;
    same = slot_cached[load.copy];
    for (int i = 0; i < SCHED_WORDS; i++)
      if (slot_words[load.copy][i] !== load.schedule[i]) same = 0;
    if (same) return;
    for (int i = 0; i < SCHED_WORDS; i++) begin
      @(posedge clk);
      eng_sc_wr_valid <= 1'b1;
      eng_sc_wr_copy  <= 3'(load.copy);
      eng_sc_wr_row   <= 6'(i / HB_SCHED_WORDS);
      eng_sc_wr_word  <= 2'(i % HB_SCHED_WORDS);
      eng_sc_wr_data  <= load.schedule[i];
      slot_words[load.copy][i] = load.schedule[i];
    end
    @(posedge clk);
    eng_sc_wr_valid <= 1'b0;
    slot_cached[load.copy] = 1'b1;
  endtask

  // wide-port writes, one per cycle
  task automatic write_rows(input logic [7:0] rows[$], input logic [767:0] data[$]);
    if (rows.size() == 0) return;
    foreach (rows[i]) begin
      @(posedge clk);
      eng_cx_wr_valid <= 1'b1;
      eng_cx_wr_row   <= rows[i];
      eng_cx_wr_data  <= data[i];
    end
    @(posedge clk);
    eng_cx_wr_valid <= 1'b0;
  endtask

  // The code rows of a soft window go in beside the access-port words.
  task automatic load_window(input logic [10:0] addrs[$], input logic [63:0] data[$],
                             input logic [7:0] rows[$], input logic [767:0] row_data[$]);
    window_load_t load;
    load = split_load(addrs, data);
    broadcast_schedule(load);
    fork
      write_words(load.addrs, load.data);
      write_rows(rows, row_data);
    join
  endtask

  // access-port reads
  task automatic read_words(input logic [10:0] addrs[$]);
    foreach (addrs[i]) begin
      @(posedge clk);
      eng_rd_valid <= 1'b1;
      eng_rd_addr  <= addrs[i];
    end
    @(posedge clk);
    eng_rd_valid <= 1'b0;
    repeat (HB_EACC_RD_LAT + 4) @(posedge clk);
  endtask

  task automatic release_engine(output bit idle);
    longint since;
    @(posedge clk);
    eng_release <= 1'b1;
    @(posedge clk);
    eng_release <= 1'b0;
    since = cycle;
    while (eng_state != HB_ESTATE_IDLE && cycle - since < longint'(RELEASE_TIMEOUT)) @(posedge clk);
    idle = eng_state == HB_ESTATE_IDLE;
  endtask

  // requests raised by the case at an iteration tick
  bit stop_sent;
  bit trunc_sent;
  bit abort_sent;
  longint request_armed_cycle;
  longint request_cycle;
  int request_ticks;

  // Runs the engine until it is done or stopped (or idle after an abort),
  // raising the case's requests on the way. Requests are one-cycle pulses.
  task automatic advance(input engine_case_t entry, input longint watchdog, output bit timed_out);
    longint since;
    since = cycle;
    timed_out = 0;
    forever begin
      bit stop_now;
      bit trunc_now;
      bit abort_now;
      @(posedge clk);
      stop_now = entry.stop_request >= 0 && !stop_sent && iter_ticks >= entry.stop_request;
      if (stop_now) stop_sent = 1;

      if (request_armed_cycle < 0 &&
          ((entry.trunc_request >= 0 && iter_ticks >= entry.trunc_request) ||
           (entry.abort_request >= 0 && iter_ticks >= entry.abort_request)))
        request_armed_cycle = cycle;
      trunc_now = entry.trunc_request >= 0 && !trunc_sent && request_armed_cycle >= 0 &&
          cycle >= request_armed_cycle + longint'(entry.trunc_delay);
      abort_now = entry.abort_request >= 0 && !abort_sent && request_armed_cycle >= 0 &&
          cycle >= request_armed_cycle + longint'(entry.abort_delay);
      if (trunc_now || abort_now) begin
        request_cycle = cycle;
        request_ticks = iter_ticks;
      end
      if (trunc_now) trunc_sent = 1;
      if (abort_now) abort_sent = 1;

      // only a running engine takes a request
      eng_stop_req  <= stop_now && eng_state == HB_ESTATE_RUNNING;
      eng_trunc_req <= trunc_now && eng_state == HB_ESTATE_RUNNING;
      eng_abort_req <= abort_now && eng_state == HB_ESTATE_RUNNING;

      if (eng_state == HB_ESTATE_DONE || eng_state == HB_ESTATE_STOPPED) break;
      if (abort_sent && !abort_now && eng_state == HB_ESTATE_IDLE) break;
      if (abort_sent && cycle - request_cycle > longint'(ABORT_LIMIT)) break;
      if (cycle - since > watchdog) begin
        timed_out = 1;
        break;
      end
    end
    @(posedge clk);
    eng_stop_req  <= 1'b0;
    eng_trunc_req <= 1'b0;
    eng_abort_req <= 1'b0;
  endtask

  // An abort ends the window at its next iteration boundary, and the engine
  // may then go idle at once or through DONE and a release.
  task automatic finish_abort(input engine_case_t entry, output bit passed);
    string failures[$];
    bit idle;
    longint stopped_after;
    int late_ticks;

    stopped_after = cycle - request_cycle;
    late_ticks = iter_ticks - request_ticks;
    if (!abort_sent) failures.push_back("the window ended before the abort request");
    else if (eng_state == HB_ESTATE_RUNNING)
      failures.push_back($sformatf("still running %0d cycles after the abort", stopped_after));
    if (late_ticks > 1)
      failures.push_back($sformatf("%0d iterations completed after the abort", late_ticks));
    if (eng_state == HB_ESTATE_STOPPED) failures.push_back("stopped after an abort");
    if (eng_state == HB_ESTATE_DONE) begin
      release_engine(idle);
      if (!idle) failures.push_back("no IDLE after eng_release");
    end
    monitor_on = 1'b0;
    if (eng_state != HB_ESTATE_IDLE) apply_reset();
    if (monitor_errors != 0) failures.push_back(monitor_message);

    passed = failures.size() == 0;
    if (passed)
      $display(
          "PASS %s: abort after %0d iterations, engine left RUNNING within %0d cycles, %0d iteration%s after it",
          entry.name,
          request_ticks,
          stopped_after,
          late_ticks,
          late_ticks == 1 ? "" : "s"
      );
    else begin
      $display("FAIL %s: %s (%0d mismatches)", entry.name, failures[0], failures.size());
      for (int i = 1; i < failures.size() && i < MAX_REPORTED; i++)
      $display("  %s: %s", entry.name, failures[i]);
    end
  endtask

  // A context as the save reads it: the marginal rows, the rows of the one
  // kept decision that can still be committed, which region that is, and the
  // relay state words
  typedef struct {
    logic [HB_ECX_DATA_W-1:0] marg[HB_VAR_CYCLES];
    logic [HB_DEC_W-1:0]      dec[HB_VAR_CYCLES];
    bit                       dec_unc;
    logic [63:0]              state[HB_EA_STATE_WORDS];
  } context_t;

  // Save through the wide port, marginal rows 0 to 35 and then rows 0 to 35
  // of the committable decision region, with the relay state words read on
  // the access port beside the first rows. Gives the cycles from the first
  // request to the last data.
  task automatic save_wide(output context_t saved, output int cycles, output bit complete,
                           ref string failures[$]);
    longint first;
    saved.dec_unc = eng_result[HB_RES_UNCONV_BIT];
    cx_data.delete();
    read_data.delete();
    // first is taken one cycle before the first request reaches the engine
    for (int i = 0; i < CX_ROWS; i++) begin
      @(posedge clk);
      if (i == 0) first = cycle;
      eng_cx_rd_valid <= 1'b1;
      eng_cx_rd_row   <= (i < HB_VAR_CYCLES) ? HB_ECX_MARG + 8'(i) :
          (saved.dec_unc ? HB_ECX_DEC_UNC : HB_ECX_DEC_SOL) + 8'(i - HB_VAR_CYCLES);
      eng_rd_valid <= i < HB_EA_STATE_WORDS;
      eng_rd_addr <= HB_EA_STATE + 11'(i);
    end
    @(posedge clk);
    eng_cx_rd_valid <= 1'b0;
    eng_rd_valid    <= 1'b0;
    while (cx_data.size() < CX_ROWS && cycle - first < longint'(CX_ROWS) + longint'(4 * HB_ECX_RD_LAT))
      @(posedge clk);
    cycles   = int'(cx_last_cycle - first);
    complete = cx_data.size() == CX_ROWS && read_data.size() == HB_EA_STATE_WORDS;
    if (!complete) begin
      failures.push_back($sformatf(
                         "%0d of %0d wide rows and %0d of %0d state words returned",
                         cx_data.size(),
                         CX_ROWS,
                         read_data.size(),
                         HB_EA_STATE_WORDS
                         ));
      return;
    end
    for (int b = 0; b < HB_VAR_CYCLES; b++) begin
      saved.marg[b] = cx_data[b];
      saved.dec[b]  = cx_data[HB_VAR_CYCLES+b][HB_DEC_W-1:0];
      if (cx_data[HB_VAR_CYCLES+b][HB_ECX_DATA_W-1:HB_DEC_W] != '0)
        failures.push_back($sformatf("decision row %0d reads nonzero above bit %0d", b, HB_DEC_W));
    end
    foreach (saved.state[i]) saved.state[i] = read_data[i];
    cx_data.delete();
    read_data.delete();
  endtask

  // Restore of the context rows through the wide port, in the order of the
  // save. Gives the cycles of the row writes.
  task automatic restore_wide(input context_t saved, output int cycles);
    longint first;
    for (int i = 0; i < CX_ROWS; i++) begin
      @(posedge clk);
      if (i == 0) first = cycle;
      eng_cx_wr_valid <= 1'b1;
      if (i < HB_VAR_CYCLES) begin
        eng_cx_wr_row  <= HB_ECX_MARG + 8'(i);
        eng_cx_wr_data <= saved.marg[i];
      end else begin
        eng_cx_wr_row  <= (saved.dec_unc ? HB_ECX_DEC_UNC : HB_ECX_DEC_SOL) + 8'(i - HB_VAR_CYCLES);
        eng_cx_wr_data <= {{(HB_ECX_DATA_W - HB_DEC_W) {1'b0}}, saved.dec[i-HB_VAR_CYCLES]};
      end
    end
    @(posedge clk);
    eng_cx_wr_valid <= 1'b0;
    cycles = int'(cycle - first);
  endtask

  // Reads decision rows of one region through the wide port, for a check only
  task automatic read_region(input bit unc, output logic [HB_DEC_W-1:0] rows[HB_VAR_CYCLES],
                             ref string failures[$]);
    cx_data.delete();
    for (int b = 0; b < HB_VAR_CYCLES; b++) begin
      @(posedge clk);
      eng_cx_rd_valid <= 1'b1;
      eng_cx_rd_row   <= (unc ? HB_ECX_DEC_UNC : HB_ECX_DEC_SOL) + 8'(b);
    end
    @(posedge clk);
    eng_cx_rd_valid <= 1'b0;
    repeat (HB_ECX_RD_LAT + 4) @(posedge clk);
    if (cx_data.size() != HB_VAR_CYCLES) begin
      failures.push_back($sformatf(
                         "%0d of %0d decision rows returned", cx_data.size(), HB_VAR_CYCLES));
      rows = '{default: '0};
    end else foreach (rows[b]) rows[b] = cx_data[b][HB_DEC_W-1:0];
    cx_data.delete();
  endtask

  // EXPECT_SAVE words against the saved context. A word of the decision
  // region that the save leaves out is read from the engine apart from the
  // save, so the model's expectation of it is still checked.
  task automatic compare_save(input engine_case_t entry, input context_t saved,
                              ref string failures[$]);
    logic [HB_DEC_W-1:0] other[HB_VAR_CYCLES];
    bit other_read;
    other_read = 0;
    foreach (entry.save_addr[i]) begin
      int address;
      logic [63:0] seen;
      address = int'(entry.save_addr[i]);
      if (address >= VEC_MARG && address < VEC_MARG + HB_POSITIONS * VEC_MARG_STRIDE) begin
        int lane;
        int b;
        lane = (address - VEC_MARG) / VEC_MARG_STRIDE;
        b = (address - VEC_MARG) % VEC_MARG_STRIDE;
        if (b >= HB_VAR_CYCLES) begin
          failures.push_back($sformatf("save word %03h is not a marginal", address));
          continue;
        end
        seen = saved.marg[b][HB_WORD_W*lane+:HB_WORD_W];
      end else if (address >= VEC_DEC_SOL && address < VEC_DEC_UNC + CX_ROWS &&
                   (address < VEC_DEC_SOL + CX_ROWS || address >= VEC_DEC_UNC)) begin
        bit unc;
        int b;
        int half;
        logic [HB_DEC_W-1:0] row;
        unc = address >= VEC_DEC_UNC;
        b = (address - (unc ? VEC_DEC_UNC : VEC_DEC_SOL)) / 2;
        half = (address - (unc ? VEC_DEC_UNC : VEC_DEC_SOL)) % 2;
        if (unc != saved.dec_unc && !other_read) begin
          read_region(unc, other, failures);
          other_read = 1;
        end
        row  = (unc == saved.dec_unc) ? saved.dec[b] : other[b];
        seen = {{(HB_WORD_W - DEC_HALF_W) {1'b0}}, row[DEC_HALF_W*half+:DEC_HALF_W]};
      end else if (address >= int'(HB_EA_STATE) && address < int'(HB_EA_STATE) + HB_EA_STATE_WORDS)
        seen = saved.state[address-int'(HB_EA_STATE)];
      else begin
        failures.push_back($sformatf("save word %03h is not part of a context", address));
        continue;
      end
      if ((seen & entry.save_mask[i]) !== (entry.save_data[i] & entry.save_mask[i]))
        failures.push_back($sformatf(
                           "save word %03h: %016h, expected %016h",
                           address,
                           seen & entry.save_mask[i],
                           entry.save_data[i] & entry.save_mask[i]
                           ));
    end
  endtask

  // Context save through the wide port, with the next window's load written
  // beside it while the engine is stopped, that window run on the engine, and
  // the restore of the saved context before the resume pulse.
  task automatic save_and_restore(input engine_case_t entry, input longint watchdog,
                                  ref string failures[$], output bit resumed, output string note);
    context_t saved;
    window_load_t scrub;
    window_load_t load;
    logic [23:0] result;
    int save_cycles;
    int restore_cycles;
    bit complete;
    bit idle;
    bit timed_out;

    resumed = 0;
    note = "";
    result = eng_result;
    if (int'(result[HB_RES_ITER_LSB+:HB_ITER_W]) != entry.stop_iterations ||
        int'(result[HB_RES_LEGS_LSB+:HB_LEG_W]) != entry.stop_legs ||
        int'(result[HB_RES_SOL_LSB+:HB_SOL_W]) != entry.stop_solutions)
      failures.push_back($sformatf(
                         "stopped at %0d iterations, %0d legs, %0d solutions, expected %0d, %0d, %0d",
                         result[HB_RES_ITER_LSB+:HB_ITER_W],
                         result[HB_RES_LEGS_LSB+:HB_LEG_W],
                         result[HB_RES_SOL_LSB+:HB_SOL_W],
                         entry.stop_iterations,
                         entry.stop_legs,
                         entry.stop_solutions
                         ));
    if (iter_ticks != entry.stop_iterations)
      failures.push_back($sformatf("%0d eng_iter_tick pulses before the stop", iter_ticks));
    if (done_pulses != 0)
      failures.push_back($sformatf("eng_done pulsed in state %0d before the stop", done_state));

    // save, with the events, parameters and code rows of the next window
    // written beside it
    scrub = split_load(entry.scrub_addr, entry.scrub_data);
    fork
      save_wide(saved, save_cycles, complete, failures);
      write_words(scrub.addrs, scrub.data);
      write_rows(entry.scrub_wide_row, entry.scrub_wide_data);
    join
    if (!complete) return;
    if (eng_result !== result) failures.push_back("eng_result changed during the save");
    compare_save(entry, saved, failures);
    if (read_latency_errors != 0 || cx_latency_errors != 0)
      failures.push_back($sformatf(
                         "%0d access-port and %0d wide reads not returned after their latency",
                         read_latency_errors,
                         cx_latency_errors
                         ));
    release_engine(idle);
    if (!idle) begin
      failures.push_back("no IDLE after eng_release in STOPPED");
      return;
    end

    // the window loaded during the save runs between the save and the restore
    monitor_on = 1'b0;
    if (entry.scrub_addr.size() != 0) begin
      broadcast_schedule(scrub);
      @(posedge clk);
      eng_start <= 1'b1;
      @(posedge clk);
      eng_start <= 1'b0;
      advance(entry, watchdog, timed_out);
      if (timed_out || eng_state != HB_ESTATE_DONE) begin
        failures.push_back("the window between save and restore did not finish");
        return;
      end
      result = eng_result;
      if (int'(result[HB_RES_ITER_LSB+:HB_ITER_W]) != entry.scrub_outcome.iterations ||
          int'(result[HB_RES_LEGS_LSB+:HB_LEG_W]) != entry.scrub_outcome.legs ||
          int'(result[HB_RES_SOL_LSB+:HB_SOL_W]) != entry.scrub_outcome.solutions ||
          result[HB_RES_UNCONV_BIT] != entry.scrub_outcome.unconverged ||
          result[HB_RES_ZERO_BIT] != entry.scrub_outcome.zero_exit)
        failures.push_back($sformatf(
                           "window between save and restore: %0d iterations, %0d legs, %0d solutions, unconverged %0d, zero exit %0d, expected %0d, %0d, %0d, %0d, %0d",
                           result[HB_RES_ITER_LSB+:HB_ITER_W],
                           result[HB_RES_LEGS_LSB+:HB_LEG_W],
                           result[HB_RES_SOL_LSB+:HB_SOL_W],
                           result[HB_RES_UNCONV_BIT],
                           result[HB_RES_ZERO_BIT],
                           entry.scrub_outcome.iterations,
                           entry.scrub_outcome.legs,
                           entry.scrub_outcome.solutions,
                           entry.scrub_outcome.unconverged,
                           entry.scrub_outcome.zero_exit
                           ));
      release_engine(idle);
      if (!idle) begin
        failures.push_back("no IDLE after the window between save and restore");
        return;
      end
    end
    if (entry.restore_reset) apply_reset();

    // restore: the load and the relay state words on the access port beside
    // the context rows and then the window's code rows on the wide port
    load = split_load(entry.write_addr, entry.write_data);
    broadcast_schedule(load);
    for (int i = 0; i < HB_EA_STATE_WORDS; i++) begin
      load.addrs.push_back(HB_EA_STATE + 11'(i));
      load.data.push_back(saved.state[i]);
    end
    fork
      write_words(load.addrs, load.data);
      begin
        restore_wide(saved, restore_cycles);
        write_rows(entry.wide_row, entry.wide_data);
      end
    join
    monitor_on = 1'b1;
    leg_since_tick = 1;
    @(posedge clk);
    eng_resume <= 1'b1;
    @(posedge clk);
    eng_resume <= 1'b0;
    resumed = 1;
    note = $sformatf(
        ", saved %0d rows of the %0s region in %0d cycles, restored %0d rows in %0d cycles",
        CX_ROWS,
        saved.dec_unc ? "unconverged" : "solution",
        save_cycles,
        CX_ROWS,
        restore_cycles
    );
  endtask

  task automatic run_case(input engine_case_t entry, input longint watchdog, output bit passed);
    string failures[$];
    ordered_text_t snapshot_failures[$];
    longint window_cycles;
    longint start_cycle;
    logic [23:0] result;
    outcome_t outcome;
    bit timed_out;
    bit idle;
    string stop_note;

    active_case = entry;
    passed = 0;
    stop_note = "";
    if (entry.parse_error.len() != 0) begin
      $display("FAIL %s: vector %s", entry.name, entry.parse_error);
      return;
    end

    if (eng_state != HB_ESTATE_IDLE) apply_reset();

    // load
    load_window(entry.write_addr, entry.write_data, entry.wide_row, entry.wide_data);

    // run
    clear_monitors();
    stop_sent = 0;
    trunc_sent = 0;
    abort_sent = 0;
    request_armed_cycle = -1;
    request_cycle = -1;
    request_ticks = -1;
    monitor_on = 1'b1;
    @(posedge clk);
    eng_start <= 1'b1;
    @(posedge clk);
    eng_start <= 1'b0;
    start_cycle = cycle;
    advance(entry, watchdog, timed_out);

    if (!timed_out && entry.expect_abort) begin
      finish_abort(entry, passed);
      return;
    end

    if (!timed_out && eng_state == HB_ESTATE_STOPPED) begin
      bit resumed;
      string save_note;
      if (!entry.expect_stop)
        failures.push_back($sformatf(
                           "stopped after %0d iterations, expected the window to end", iter_ticks));
      save_and_restore(entry, watchdog, failures, resumed, save_note);
      if (!resumed) begin
        monitor_on = 1'b0;
        $display("FAIL %s: %s (%0d mismatches)", entry.name, failures[0], failures.size());
        for (int i = 1; i < failures.size() && i < MAX_REPORTED; i++)
        $display("  %s: %s", entry.name, failures[i]);
        apply_reset();
        return;
      end
      stop_note   = $sformatf(", stopped at %0d and resumed%s", entry.stop_iterations, save_note);
      start_cycle = cycle;
      advance(entry, watchdog, timed_out);
      if (!timed_out && eng_state == HB_ESTATE_STOPPED) begin
        failures.push_back("stopped again after the resume");
        timed_out = 1;
      end
    end else if (!timed_out && entry.expect_stop)
      failures.push_back($sformatf("no stop, the window ended after %0d iterations", iter_ticks));

    if (timed_out) begin
      monitor_on = 1'b0;
      $display("FAIL %s: %s (state %0d, %0d iterations)", entry.name,
               failures.size() != 0 ? failures[0] : $sformatf("watchdog, no DONE after %0d cycles",
                                                              watchdog), eng_state, iter_ticks);
      apply_reset();
      return;
    end
    result = eng_result;
    window_cycles = cycle - start_cycle;

    // committed decision
    for (int i = 0; i < COMMIT_WORDS; i++) begin
      @(posedge clk);
      eng_rd_valid <= 1'b1;
      eng_rd_addr  <= HB_EA_COMMIT + 11'(i);
    end
    @(posedge clk);
    eng_rd_valid <= 1'b0;
    repeat (HB_EACC_RD_LAT + 4) @(posedge clk);
    monitor_on = 1'b0;

    // A truncated case lists one outcome per allowed end, chosen by the
    // iteration count the engine reports.
    outcome = entry.outcomes[0];
    foreach (entry.outcomes[k])
      if (entry.outcomes[k].iterations == int'(result[HB_RES_ITER_LSB+:HB_ITER_W]))
        outcome = entry.outcomes[k];
    if (entry.trunc_request >= 0) begin
      if (!trunc_sent) failures.push_back("the window ended before the truncation request");
      stop_note = $sformatf(", truncation requested after %0d iterations", request_ticks);
    end

    // result fields
    if (int'(result[HB_RES_ITER_LSB+:HB_ITER_W]) != outcome.iterations)
      failures.push_back(
          $sformatf(
          "iterations %0d, expected %0d", result[HB_RES_ITER_LSB+:HB_ITER_W], outcome.iterations));
    if (int'(result[HB_RES_LEGS_LSB+:HB_LEG_W]) != outcome.legs)
      failures.push_back(
          $sformatf("legs %0d, expected %0d", result[HB_RES_LEGS_LSB+:HB_LEG_W], outcome.legs));
    if (int'(result[HB_RES_SOL_LSB+:HB_SOL_W]) != outcome.solutions)
      failures.push_back(
          $sformatf(
          "solutions %0d, expected %0d", result[HB_RES_SOL_LSB+:HB_SOL_W], outcome.solutions));
    if (result[HB_RES_UNCONV_BIT] != outcome.unconverged)
      failures.push_back(
          $sformatf("unconverged %0d, expected %0d", result[HB_RES_UNCONV_BIT], outcome.unconverged
          ));
    if (result[HB_RES_ZERO_BIT] != outcome.zero_exit)
      failures.push_back(
          $sformatf("zero exit %0d, expected %0d", result[HB_RES_ZERO_BIT], outcome.zero_exit));
    if (result[HB_RES_INTEGRITY_BIT]) failures.push_back("integrity bit set");
    if (result[HB_RES_TRUNC_BIT] != outcome.truncated)
      failures.push_back(
          $sformatf("truncated %0d, expected %0d", result[HB_RES_TRUNC_BIT], outcome.truncated));

    // START to DONE within the window budget less the load
    if (entry.max_cycles >= 0 && window_cycles > entry.max_cycles)
      failures.push_back(
          $sformatf("%0d cycles from START to DONE, budget %0d", window_cycles, entry.max_cycles));

    // control pulses against the result
    if (monitor_errors != 0) failures.push_back(monitor_message);
    if (done_pulses != 1) failures.push_back($sformatf("%0d eng_done pulses", done_pulses));
    if (iter_ticks != outcome.iterations)
      failures.push_back($sformatf(
                         "%0d eng_iter_tick pulses, expected %0d", iter_ticks, outcome.iterations));
    // A later leg's initial pass that runs beside the scan ending the window
    // has had its leg tick, but the leg does not count as started. A
    // truncation may also end the window just after such a pass, which then
    // counts.
    if (leg_ticks + 1 != outcome.legs + int'(last_start_later_init) &&
        !(outcome.truncated && leg_ticks + 1 == outcome.legs))
      failures.push_back($sformatf("%0d eng_leg_tick pulses for %0d legs", leg_ticks, outcome.legs
                         ));

    // Snapshot mismatches go first, in phase order, since the earliest one
    // locates the fault.
    compare_snapshots("V2C", entry.v2c_expect, v2c_seen, 0, snapshot_failures);
    compare_snapshots("C2V", entry.c2v_expect, c2v_seen, -1, snapshot_failures);
    compare_snapshots("MARG", entry.marg_expect, marg_seen, 0, snapshot_failures);
    snapshot_failures.sort() with (item.order);
    foreach (snapshot_failures[i]) failures.push_back(snapshot_failures[i].text);

    // committed words
    if (read_latency_errors != 0)
      failures.push_back(
          $sformatf("%0d reads not returned after %0d cycles", read_latency_errors, HB_EACC_RD_LAT
          ));
    if (read_data.size() != COMMIT_WORDS)
      failures.push_back($sformatf("%0d of %0d read words returned", read_data.size(), COMMIT_WORDS
                         ));
    else
      for (int i = 0; i < COMMIT_WORDS; i++)
        if (read_data[i][47:0] !== outcome.commit_data[i])
          failures.push_back($sformatf(
                             "commit b=%0d h=%0d: %012h, expected %012h",
                             i / 2,
                             i % 2,
                             read_data[i][47:0],
                             outcome.commit_data[i]
                             ));

    // words as read from the engine, for runs that score the decisions
    if (commits_file != 0 && read_data.size() == COMMIT_WORDS) begin
      $fwrite(commits_file, "COMMITTED %s %06h", entry.name, result);
      foreach (read_data[i]) $fwrite(commits_file, " %012h", read_data[i][47:0]);
      $fwrite(commits_file, "\n");
    end

    // back to idle
    release_engine(idle);
    if (!idle) begin
      failures.push_back("no IDLE after eng_release");
      apply_reset();
    end

    $display("ITER_MAX %s %0d", entry.name, max_iter_cycles);
    if (failures.size() == 0) begin
      passed = 1;
      $display(
          "PASS %s: %0d iterations, %0d legs, %0d solutions, %0d cycles, max %0d per iteration%s",
          entry.name, outcome.iterations, outcome.legs, outcome.solutions, window_cycles,
          max_iter_cycles, stop_note);
    end else begin
      $display("FAIL %s: %s (%0d mismatches)", entry.name, failures[0], failures.size());
      for (int i = 1; i < failures.size() && i < MAX_REPORTED; i++)
      $display("  %s: %s", entry.name, failures[i]);
    end
  endtask

  initial begin
    longint watchdog;
    int passed_count;
    int failed_count;
    string commits_path;

    file_errors = 0;
    if (!$value$plusargs("vec=%s", vector_path)) begin
      $display("FAIL hb_eng_tb: no +vec=<file>");
      $fatal(1);
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = longint'(DEFAULT_WATCHDOG);
    trace = $test$plusargs("trace");
    if ($value$plusargs("commits=%s", commits_path)) begin
      commits_file = $fopen(commits_path, "w");
      if (commits_file == 0) begin
        $display("FAIL hb_eng_tb: cannot write %s", commits_path);
        $fatal(1);
      end
    end

    load_vectors(vector_path);

    // rst_n falls after time zero, so the asynchronous reset sees an edge
    #1;
    apply_reset();

    passed_count = 0;
    failed_count = 0;
    foreach (cases[i]) begin
      bit passed;
      run_case(cases[i], watchdog, passed);
      if (passed) passed_count++;
      else failed_count++;
    end

    if (commits_file != 0) $fclose(commits_file);
    $display("DONE %0d passed, %0d failed", passed_count, failed_count + file_errors);
    if (failed_count + file_errors != 0) $fatal(1, "engine testbench failed");
    else $finish;
  end

endmodule
