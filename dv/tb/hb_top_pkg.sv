// Classes of the top-level testbench
package hb_top_pkg;
  import hb_tb_pkg::*;

  `include "hb_defs.vh"
  `include "hb_regs.vh"

  localparam integer NUM_STREAMS = HB_NUM_STREAMS;
  localparam integer HOST_TIMEOUT = 2000;
  localparam integer BEAT_TIMEOUT = 2000;
  localparam integer MAX_LOG_DRAIN = 64;
  localparam integer EVENT_TIMEOUT = 400000;
  localparam integer CORRUPT_MAX_CYCLES = 40000;
  localparam integer PROBE_WAIT = 8;
  localparam integer GROUP_TIMEOUT = 20000;
  // cycles from an engine's done to its window's commit cycle with no other
  // lane waiting, the first guess of an edge access at a commit
  localparam integer COMMIT_AFTER_DONE = 43;

  // decimal with an optional minus sign
  function automatic bit parse_int(input string text, output longint value);
    bit good;
    if (text.len() > 1 && text.getc(0) == "-") begin
      good = parse_dec(text.substr(1, text.len() - 1), value);
      value = -value;
      return good;
    end
    return parse_dec(text, value);
  endfunction

  // xorshift32, so every thread draws its own repeatable sequence
  class hb_random;
    bit [31:0] state;

    function new(input int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(input int low, input int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(input int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // scenario records

  class hb_packet;
    string       source;
    int          stream;
    int          round;
    bit          drop;
    longint      earliest;
    int          tlast_beat;
    logic [ 3:0] dest[$];
    logic [63:0] data[$];
    int          stall[$];
    // offered once an engine has entered DONE with this window, and then
    // only after the delay
    int          after_stream = -1;
    int          after_wseq;
    int          after_delay;
  endclass

  class hb_frame;
    int          stream;
    int          line;
    logic [63:0] beats[$];
    // cycle in which m_axis first offered the header, for received frames
    longint      offered = -1;
  endclass

  typedef enum {
    HOST_WRITE,
    HOST_READ,
    HOST_WAIT,
    HOST_WAIT_BEATS,
    HOST_WAIT_ENGINE,
    HOST_CORRUPT,
    HOST_WAIT_PREEMPTED,
    HOST_CORRUPT_TAG,
    HOST_READ_PREEMPTIONS,
    HOST_READ_ITERATIONS,
    HOST_DUMP,
    HOST_GROUP,
    HOST_DISABLE_IN,
    HOST_CONSUMER,
    HOST_WAIT_HELD,
    HOST_EDGE,
    HOST_WAIT_TICK,
    HOST_RELEASE,
    HOST_WRITE_AT_BEAT,
    HOST_WAIT_LOAD
  } host_kind_t;

  // requests that meet on the host port, counted by the concurrent host
  typedef enum {
    MEET_AW_WAITS,
    MEET_W_WAITS,
    MEET_AR_WAITS,
    MEET_READ_IN_WRITE,
    MEET_DATA_FIRST,
    MEET_SAME_CYCLE,
    MEET_ADDRESS_FIRST,
    MEET_B_HELD,
    MEET_R_HELD,
    MEET_KINDS
  } meet_kind_t;

  function automatic string meet_name(input int kind);
    meet_kind_t value;
    value = meet_kind_t'(kind);
    return value.name();
  endfunction

  class hb_host_op;
    host_kind_t  kind;
    int          line;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [ 3:0] strb = 4'hF;
    logic [ 1:0] resp;
    int          cycles;
    int          stream;
    int          wseq;
    int          beats;
    bit          at_done;
    int          lane;
    int          slot;
    int          word;
    int          round;
    int          streams[$];
    // the activity a disable is placed in (a trace kind), and a consumer hold
    int          during;
    bit          hold;
    // a load that the disable must abort before its start
    bit          aborts;
    bit          at_save_end;
    // a held frame let out at once, or aimed at its deadline plus offset
    bit          at_once;

    // an access placed against a counter increment: a clear or a read, the
    // counter, the event (an iteration tick by its index or the commit of a
    // window) and the offset from it; data and alt hold the two accepted
    // values, and a clear reads further counters after it
    bit          clear;
    int          counter;
    bit          tick;
    int          index;
    int          offset;
    int          also_counter[$];
    logic [31:0] also_first[$];
    logic [31:0] also_second[$];

    // concurrent groups: channel order of a write, second accepted read value
    byte         order;
    logic [31:0] alt;
    bit          pop;
    hb_host_op   writes[$];
    hb_host_op   reads[$];
  endclass

  // a truncated window whose iteration count depends on where the deadline
  // falls: the frame must report one of the allowed (iterations, legs) pairs
  class hb_trunc_window;
    int stream;
    int wseq;
    int iterations[$];
    int legs[$];
    int line;
  endclass

  // A window whose deadline falls next to its own end: its own end at the
  // first pair with the truncated flag clear, or a cut at one of the other
  // pairs with the flag set.
  class hb_meets_end;
    int stream;
    int wseq;
    int iterations[$];
    int legs[$];
    int line;
  endclass

  // windows of which at least one must be committed within two cycles of
  // its deadline
  class hb_edge_group;
    string label;
    int    streams[$];
    int    wseqs[$];
    int    line;
  endclass

  // a disable placed at the commit of a window: the side of the edge that
  // the run must reach, a frame committed before the disable or none
  class hb_disable_edge;
    int stream;
    int wseq;
    bit want_frame;
    int line;
  endclass

  // a disable that must land in the load of another stream's new window, at
  // least two cycles before its start, on an engine other than the one the
  // disabled stream's window last started on
  class hb_disable_beside;
    int disabled;
    int loading;
    int line;
  endclass

  // saves and resumes on another engine, summed over a group of streams
  class hb_preempt_expect;
    int streams[$];
    int saves;
    int moved;
    int line;
  endclass

  // two context-path activities of other streams that must overlap in time,
  // optionally with a restore and a load on two copies of one class
  class hb_beside_expect;
    int kinds[2];
    int streams[2];
    bit other_copy;
    bit within_twice;
    int line;
  endclass

  // a new window of a stream dispatched while the save on its engine runs,
  // with no other context-path activity, and started exactly after cycles
  // after the release
  class hb_load_in_save;
    int stream;
    int after;
    int line;
  endclass

  // new windows of these streams dispatched within span cycles of each
  // other, each loaded in at most cycles_max, with at least beats_min input
  // beats taken while they load
  class hb_load_run;
    int streams[$];
    int span;
    int cycles_max;
    int beats_min;
    int line;
  endclass

  // Two windows of a stream that differ in their legs: the later one may take
  // no more from its ready time to its header than the earlier one plus the
  // scheduler's charge for the iterations and legs it has in addition.
  class hb_leg_cost;
    int stream;
    int reference;
    int wseq;
    int line;
  endclass

  class hb_err_entry;
    int          code;
    int          stream;
    bit          any_detail;
    logic [15:0] detail;
    int          line;
  endclass

  class hb_scenario;
    string       name;
    string       problems[$];
    hb_host_op   host_ops[$];
    int          prefix_ops;
    bit          has_round;
    int          period[NUM_STREAMS];
    int          jitter[NUM_STREAMS];
    bit          timing_given[NUM_STREAMS];
    hb_packet    rounds[NUM_STREAMS][$];
    hb_packet    packets[$];
    hb_frame     frames[NUM_STREAMS][$];
    int          frame_count;
    hb_err_entry errors[$];
    // Streams whose frame content depends on timing: only the header's
    // stream and window sequence and the length are compared here, and the
    // content is checked against the model after the run.
    bit          loose[NUM_STREAMS];
    int          loose_first[NUM_STREAMS];
    int          loose_count[NUM_STREAMS];
    int          loose_beats[NUM_STREAMS];
    // log entries that may appear any number of times
    hb_err_entry optional_errors[$];
    longint      done_after;
    bit          has_done_after;
    bit          check_late;
    bit          check_trunc;
    bit          check_deadlines;
    longint      handover_max = -1;
    // four engines must reach DONE within this many cycles of each other
    longint      done_spread_max = -1;
    hb_trunc_window   trunc_windows[$];
    hb_preempt_expect preempt_expects[$];
    hb_beside_expect beside_expects[$];
    hb_meets_end meets_end[$];
    // window 0 of each of these streams starts within together_max cycles
    // of its ready time
    int          together_streams[$];
    int          together_max = -1;
    int          meets_end_min = -1;
    // Streams disabled while an old window waits behind a full output bank:
    // the old epoch's frames before the held window leave, the others are
    // dropped, and the frames from index epoch_cut on are the new epoch's.
    int          epoch_cut[NUM_STREAMS];
    bit          expect_edges_given;
    int          expect_edges[$];
    hb_edge_group edge_groups[$];
    hb_disable_edge disable_edges[$];
    // windows that must be announced in the first cycle in which their
    // stream reads disabled
    int          overlap_streams[$];
    int          overlap_wseqs[$];
    // disables that must land in another stream's load, which then starts
    hb_disable_beside disable_beside[$];
    // windows expected as never dispatched: their deadline passed before the
    // stream's previous window was committed
    int          never_streams[$];
    int          never_wseqs[$];
    bit          expect_overlap;
    bit          expect_engines;
    int          ready_percent = -1;
    // the consumer's long random stalls are left out
    bit          consumer_no_stall;
    // cycles in which two or more error sources push, at least this many
    int          errors_meet_min = -1;
    // windows that must never be dispatched to an engine
    int          unstarted_streams[$];
    int          unstarted_wseqs[$];
    // halts that must land in a run of the stream's window, or while the
    // given window waits (wseq -1 for a run)
    int          halt_in_streams[$];
    int          halt_in_wseqs[$];
    hb_load_in_save load_in_save[$];
    hb_load_run  load_runs[$];
    hb_leg_cost  leg_costs[$];
    // the stream whose disable must land while its window's codes are read
    int          codes_at_disable = -1;
    // a packet offered from the first cycle after a reset in mid-traffic,
    // and the log entries it must leave
    hb_packet    probe_packet;
    hb_err_entry probe_errors[$];
    // the mid-traffic reset comes right after this many input beats, 0 for
    // a random point
    int          reset_beat;

    function void problem(input int line, input string text);
      problems.push_back($sformatf("line %0d: %s", line, text));
    endfunction

    // beats given as <tdest hex>:<data hex16>, each optionally preceded by
    // STALL <cycles dec> (TVALID low for that many cycles before the beat)
    function bit parse_beats(input string tokens[$], input int first, input int count,
                             input hb_packet packet);
      int stall;
      stall = 0;
      for (int i = first; i < tokens.size(); i++) begin
        int colon;
        logic [63:0] dest;
        logic [63:0] data;
        longint cycles;
        if (tokens[i] == "STALL") begin
          if (i + 1 >= tokens.size() || !parse_dec(tokens[i+1], cycles)) return 0;
          stall += int'(cycles);
          i++;
          continue;
        end
        colon = -1;
        for (int c = 0; c < tokens[i].len(); c++) if (tokens[i].getc(c) == ":") colon = c;
        if (colon <= 0 || colon == tokens[i].len() - 1) return 0;
        if (!parse_hex(tokens[i].substr(0, colon - 1), dest) || dest > 15) return 0;
        if (!parse_hex(tokens[i].substr(colon + 1, tokens[i].len() - 1), data)) return 0;
        packet.dest.push_back(dest[3:0]);
        packet.data.push_back(data);
        packet.stall.push_back(stall);
        stall = 0;
      end
      return packet.data.size() == count && stall == 0;
    endfunction

    function bit load(input string path);
      int fd;
      int line_number;
      string line;
      string tokens[$];

      hb_host_op group;

      prefix_ops = -1;
      group = null;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        problems.push_back({"cannot open ", path});
        return 0;
      end

      line_number = 0;
      while ($fgets(line, fd) != 0) begin
        longint values[6];
        logic [63:0] hex[4];
        bit good;
        line_number++;
        if (is_blank_or_comment(line)) continue;
        split_tokens(line, tokens);
        good = 1;
        if (group != null && tokens[0] != "AXIL_W" && tokens[0] != "AXIL_R" &&
            tokens[0] != "AXIL_POP" && tokens[0] != "AXIL_END") begin
          problem(line_number, {tokens[0], " inside an AXIL group"});
          continue;
        end

        case (tokens[0])
          "REG_W", "REG_R": begin
            hb_host_op op;
            int fields;
            op = new();
            op.kind = (tokens[0] == "REG_W") ? HOST_WRITE : HOST_READ;
            op.line = line_number;
            fields = (op.kind == HOST_WRITE) ? 4 : 5;
            if (tokens.size() != fields) good = 0;
            else begin
              good = parse_hex(tokens[1], hex[0]) && hex[0] <= 64'hFFFF &&
                     parse_hex(tokens[2], hex[1]) && hex[1] <= 64'hFFFF_FFFF;
              if (op.kind == HOST_READ)
                good = good && parse_hex(tokens[3], hex[2]) && hex[2] <= 64'hFFFF_FFFF;
              else hex[2] = '1;
              good = good && parse_dec(tokens[fields-1], values[0]) && values[0] <= 3;
            end
            if (good) begin
              op.addr = hex[0][15:0];
              op.data = hex[1][31:0];
              op.mask = hex[2][31:0];
              op.resp = values[0][1:0];
              host_ops.push_back(op);
            end
          end

          "REG_WSTRB": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WRITE;
            op.line = line_number;
            good = tokens.size() == 5 && parse_hex(tokens[1], hex[0]) && hex[0] <= 64'hFFFF &&
                   parse_hex(tokens[2], hex[1]) && hex[1] <= 64'hFFFF_FFFF &&
                   parse_hex(tokens[3], hex[2]) && hex[2] <= 64'hF &&
                   parse_dec(tokens[4], values[0]) && values[0] <= 3;
            if (good) begin
              op.addr = hex[0][15:0];
              op.data = hex[1][31:0];
              op.strb = hex[2][3:0];
              op.resp = values[0][1:0];
              host_ops.push_back(op);
            end
          end

          "WAIT_BEATS": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT_BEATS;
            op.line = line_number;
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]);
            if (good) begin
              op.stream = int'(values[0]);
              op.beats = int'(values[1]);
              host_ops.push_back(op);
            end
          end

          "WAIT_ENGINE": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT_ENGINE;
            op.line = line_number;
            good = tokens.size() == 5 && (tokens[1] == "RUN" || tokens[1] == "DONE") &&
                   parse_dec(tokens[2], values[0]) && values[0] < longint'(NUM_STREAMS) &&
                   parse_dec(tokens[3], values[1]) && values[1] <= 65535 &&
                   parse_dec(tokens[4], values[2]);
            if (good) begin
              op.at_done = tokens[1] == "DONE";
              op.stream = int'(values[0]);
              op.wseq = int'(values[1]);
              op.cycles = int'(values[2]);
              host_ops.push_back(op);
            end
          end

          "CORRUPT_V2C": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_CORRUPT;
            op.line = line_number;
            good = tokens.size() == 7 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && parse_dec(tokens[3], values[2]) &&
                   values[2] < longint'(HB_CHECK_LANES) && parse_dec(tokens[4], values[3]) &&
                   values[3] < longint'(HB_SLOTS) && parse_dec(tokens[5], values[4]) &&
                   values[4] < longint'(HB_CHECK_CYCLES) && parse_dec(tokens[6], values[5]) &&
                   values[5] < 8;
            if (good) begin
              op.stream = int'(values[0]);
              op.wseq = int'(values[1]);
              op.lane = int'(values[2]);
              op.slot = int'(values[3]);
              op.word = int'(values[4]);
              op.round = int'(values[5]);
              host_ops.push_back(op);
            end
          end

          "WAIT_TICK": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT_TICK;
            op.line = line_number;
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] >= 1 && parse_dec(tokens[3], values[2]);
            if (good) begin
              op.stream = int'(values[0]);
              op.index = int'(values[1]);
              op.cycles = int'(values[2]);
              host_ops.push_back(op);
            end
          end

          "RELEASE_FRAME": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_RELEASE;
            op.line = line_number;
            op.at_once = tokens.size() == 4 && tokens[3] == "NOW";
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   (op.at_once || parse_int(tokens[3], values[2]));
            if (good) begin
              op.stream = int'(values[0]);
              op.wseq = int'(values[1]);
              op.offset = op.at_once ? 0 : int'(values[2]);
              host_ops.push_back(op);
            end
          end

          "EDGE": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_EDGE;
            op.line = line_number;
            good = tokens.size() >= 9 && (tokens[1] == "READ" || tokens[1] == "CLEAR") &&
                   hb_trace_pkg::counter_of(tokens[2]) >= 0 && parse_dec(tokens[3], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) &&
                   (tokens[4] == "TICK" || tokens[4] == "COMMIT") &&
                   parse_dec(tokens[5], values[1]) && parse_int(tokens[6], values[2]) &&
                   parse_hex(tokens[7], hex[0]) && hex[0] <= 64'hFFFF_FFFF &&
                   parse_hex(tokens[8], hex[1]) && hex[1] <= 64'hFFFF_FFFF;
            // a tick is placed from the spacing of the two ticks before it
            if (good && tokens[4] == "TICK") good = values[1] >= 3;
            if (good) begin
              op.clear = tokens[1] == "CLEAR";
              op.counter = hb_trace_pkg::counter_of(tokens[2]);
              op.stream = int'(values[0]);
              op.tick = tokens[4] == "TICK";
              op.index = int'(values[1]);
              op.offset = int'(values[2]);
              op.data = hex[0][31:0];
              op.alt = hex[1][31:0];
              good = (tokens.size() - 9) % 3 == 0 && (op.clear || tokens.size() == 9);
              for (int i = 9; good && i + 2 < tokens.size(); i += 3) begin
                good = hb_trace_pkg::counter_of(tokens[i]) >= 0 &&
                       parse_hex(tokens[i+1], hex[2]) && hex[2] <= 64'hFFFF_FFFF &&
                       parse_hex(tokens[i+2], hex[3]) && hex[3] <= 64'hFFFF_FFFF;
                if (good) begin
                  op.also_counter.push_back(hb_trace_pkg::counter_of(tokens[i]));
                  op.also_first.push_back(hex[2][31:0]);
                  op.also_second.push_back(hex[3][31:0]);
                end
              end
            end
            if (good) host_ops.push_back(op);
          end

          "HALT_IN": begin
            good = ((tokens.size() == 3 && tokens[1] == "RUN") ||
                    (tokens.size() == 4 && tokens[1] == "WAIT")) &&
                   parse_dec(tokens[2], values[0]) && values[0] < longint'(NUM_STREAMS);
            if (good && tokens[1] == "WAIT")
              good = parse_dec(tokens[3], values[1]) && values[1] <= 65535;
            else values[1] = -1;
            if (good) begin
              halt_in_streams.push_back(int'(values[0]));
              halt_in_wseqs.push_back(int'(values[1]));
            end
          end

          "WRITE_AT_BEAT": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WRITE_AT_BEAT;
            op.line = line_number;
            good = tokens.size() == 6 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] >= 1 && parse_dec(tokens[3], values[2]) && values[2] >= 1 &&
                   parse_hex(tokens[4], hex[0]) && hex[0] <= 64'hFFFF &&
                   parse_hex(tokens[5], hex[1]) && hex[1] <= 64'hFFFF_FFFF;
            if (good) begin
              op.stream = int'(values[0]);
              op.beats = int'(values[1]);
              op.offset = int'(values[2]);
              op.addr = hex[0][15:0];
              op.data = hex[1][31:0];
              host_ops.push_back(op);
            end
          end

          "WAIT_LOAD": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT_LOAD;
            op.line = line_number;
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && parse_dec(tokens[3], values[2]);
            if (good) begin
              op.stream = int'(values[0]);
              op.wseq = int'(values[1]);
              op.cycles = int'(values[2]);
              host_ops.push_back(op);
            end
          end

          "ANNOUNCED_AT_DISABLE": begin
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535;
            if (good) begin
              overlap_streams.push_back(int'(values[0]));
              overlap_wseqs.push_back(int'(values[1]));
            end
          end

          "DISABLE_BESIDE_LOAD": begin
            hb_disable_beside beside_entry;
            beside_entry = new();
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] < longint'(NUM_STREAMS) && values[0] != values[1];
            if (good) begin
              beside_entry.disabled = int'(values[0]);
              beside_entry.loading = int'(values[1]);
              beside_entry.line = line_number;
              disable_beside.push_back(beside_entry);
            end
          end

          "NEVER_STARTED": begin
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535;
            if (good) begin
              unstarted_streams.push_back(int'(values[0]));
              unstarted_wseqs.push_back(int'(values[1]));
            end
          end

          "EXPECT_ERRORS_MEET": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) && values[0] >= 1;
            if (good) errors_meet_min = int'(values[0]);
          end

          "DUMP_R": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_DUMP;
            op.line = line_number;
            good = tokens.size() == 2 && parse_hex(tokens[1], hex[0]) && hex[0] <= 64'hFFFF;
            if (good) begin
              op.addr = hex[0][15:0];
              host_ops.push_back(op);
            end
          end

          "LOOSE": begin
            good = tokens.size() == 5 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && parse_dec(tokens[3], values[2]) && values[2] >= 1 &&
                   parse_dec(tokens[4], values[3]) && values[3] >= 1;
            if (good) begin
              loose[int'(values[0])] = 1;
              loose_first[int'(values[0])] = int'(values[1]);
              loose_count[int'(values[0])] = int'(values[2]);
              loose_beats[int'(values[0])] = int'(values[3]);
              frame_count += int'(values[2]);
            end
          end

          "ERR_OPTIONAL": begin
            hb_err_entry entry;
            entry = new();
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) && values[0] < 32 &&
                   parse_dec(tokens[2], values[1]) && values[1] < longint'(NUM_STREAMS);
            if (good) begin
              entry.code = int'(values[0]);
              entry.stream = int'(values[1]);
              entry.any_detail = 1;
              entry.line = line_number;
              optional_errors.push_back(entry);
            end
          end

          "AXIL_GROUP": begin
            good = tokens.size() == 1 && group == null;
            if (good) begin
              group = new();
              group.kind = HOST_GROUP;
              group.line = line_number;
            end
          end

          "AXIL_END": begin
            good = tokens.size() == 1 && group != null &&
                   group.writes.size() + group.reads.size() != 0;
            if (good) host_ops.push_back(group);
            group = null;
          end

          "AXIL_W": begin
            hb_host_op op;
            op = new();
            op.line = line_number;
            good = group != null && tokens.size() == 6 && parse_hex(tokens[1], hex[0]) &&
                   hex[0] <= 64'hFFFF && parse_hex(tokens[2], hex[1]) &&
                   hex[1] <= 64'hFFFF_FFFF && parse_hex(tokens[3], hex[2]) && hex[2] <= 64'hF &&
                   parse_dec(tokens[4], values[0]) && values[0] <= 3 &&
                   (tokens[5] == "A" || tokens[5] == "D" || tokens[5] == "S" || tokens[5] == "R");
            if (good) begin
              op.kind = HOST_WRITE;
              op.addr = hex[0][15:0];
              op.data = hex[1][31:0];
              op.strb = hex[2][3:0];
              op.resp = values[0][1:0];
              op.order = byte'(tokens[5].getc(0));
              group.writes.push_back(op);
            end
          end

          "AXIL_R", "AXIL_POP": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_READ;
            op.line = line_number;
            if (tokens[0] == "AXIL_POP") begin
              good = group != null && tokens.size() == 1;
              op.addr = 16'(HB_REG_ERRLOG);
              op.mask = '0;
              op.resp = 2'b00;
              op.pop = 1;
            end else begin
              good = group != null && tokens.size() == 6 && parse_hex(tokens[1], hex[0]) &&
                     hex[0] <= 64'hFFFF && parse_hex(tokens[2], hex[1]) &&
                     hex[1] <= 64'hFFFF_FFFF && parse_hex(tokens[3], hex[2]) &&
                     hex[2] <= 64'hFFFF_FFFF && parse_hex(tokens[4], hex[3]) &&
                     hex[3] <= 64'hFFFF_FFFF && parse_dec(tokens[5], values[0]) && values[0] <= 3;
              if (good) begin
                op.addr = hex[0][15:0];
                op.data = hex[1][31:0];
                op.alt  = hex[2][31:0];
                op.mask = hex[3][31:0];
                op.resp = values[0][1:0];
              end
            end
            if (good) group.reads.push_back(op);
          end

          "EXPECT_OVERLAP": begin
            good = tokens.size() == 1;
            expect_overlap = 1;
          end

          "EXPECT_ENGINES": begin
            good = tokens.size() == 1;
            expect_engines = 1;
          end

          "CONSUMER": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) && values[0] >= 1 &&
                   values[0] <= 100;
            if (good) ready_percent = int'(values[0]);
          end

          "CONSUMER_NO_STALL": begin
            good = tokens.size() == 1;
            consumer_no_stall = 1;
          end

          "CHECK_LATE": begin
            good = tokens.size() == 1;
            check_late = 1;
          end

          "CHECK_TRUNC": begin
            good = tokens.size() == 1;
            check_trunc = 1;
          end

          "CHECK_DEADLINES": begin
            good = tokens.size() == 1;
            check_deadlines = 1;
          end

          "EXPECT_DEADLINE_EDGES": begin
            good = tokens.size() >= 2;
            for (int i = 1; good && i < tokens.size(); i++) begin
              int sign;
              string digits;
              sign = tokens[i].getc(0) == "-" ? -1 : 1;
              digits = sign < 0 ? tokens[i].substr(1, tokens[i].len() - 1) : tokens[i];
              good = parse_dec(digits, values[0]) && values[0] <= 2;
              if (good) expect_edges.push_back(sign * int'(values[0]));
            end
            expect_edges_given = good;
          end

          "EDGE_WINDOWS": begin
            hb_edge_group group_entry;
            group_entry = new();
            good = tokens.size() >= 3;
            for (int i = 2; good && i < tokens.size(); i++) begin
              int colon;
              colon = -1;
              for (int c = 0; c < tokens[i].len(); c++) if (tokens[i].getc(c) == ":") colon = c;
              good = colon > 0 && parse_dec(tokens[i].substr(0, colon - 1), values[0]) &&
                     values[0] < longint'(NUM_STREAMS) &&
                     parse_dec(tokens[i].substr(colon + 1, tokens[i].len() - 1), values[1]) &&
                     values[1] <= 65535;
              if (good) begin
                group_entry.streams.push_back(int'(values[0]));
                group_entry.wseqs.push_back(int'(values[1]));
              end
            end
            if (good) begin
              group_entry.label = tokens[1];
              group_entry.line = line_number;
              edge_groups.push_back(group_entry);
            end
          end

          "NEVER_DISPATCHED": begin
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535;
            if (good) begin
              never_streams.push_back(int'(values[0]));
              never_wseqs.push_back(int'(values[1]));
            end
          end

          "DISABLE_EDGE": begin
            hb_disable_edge edge_entry;
            edge_entry = new();
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && (tokens[3] == "FRAME" || tokens[3] == "NONE");
            if (good) begin
              edge_entry.stream = int'(values[0]);
              edge_entry.wseq = int'(values[1]);
              edge_entry.want_frame = tokens[3] == "FRAME";
              edge_entry.line = line_number;
              disable_edges.push_back(edge_entry);
            end
          end

          "EXPECT_HANDOVER": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]);
            if (good) handover_max = values[0];
          end

          "EXPECT_DONE_SPREAD": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]);
            if (good) done_spread_max = values[0];
          end

          "TRUNC_WINDOW": begin
            hb_trunc_window window;
            window = new();
            good = tokens.size() >= 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535;
            for (int i = 3; good && i < tokens.size(); i++) begin
              int colon;
              colon = -1;
              for (int c = 0; c < tokens[i].len(); c++) if (tokens[i].getc(c) == ":") colon = c;
              good = colon > 0 && parse_dec(tokens[i].substr(0, colon - 1), values[2]) &&
                     parse_dec(tokens[i].substr(colon + 1, tokens[i].len() - 1), values[3]);
              if (good) begin
                window.iterations.push_back(int'(values[2]));
                window.legs.push_back(int'(values[3]));
              end
            end
            if (good) begin
              window.stream = int'(values[0]);
              window.wseq = int'(values[1]);
              window.line = line_number;
              trunc_windows.push_back(window);
            end
          end

          "EXPECT_PREEMPT": begin
            hb_preempt_expect expect_entry;
            expect_entry = new();
            good = tokens.size() >= 4 && parse_dec(tokens[1], values[0]) &&
                   parse_dec(tokens[2], values[1]);
            for (int i = 3; good && i < tokens.size(); i++) begin
              good = parse_dec(tokens[i], values[2]) && values[2] < longint'(NUM_STREAMS);
              if (good) expect_entry.streams.push_back(int'(values[2]));
            end
            if (good) begin
              expect_entry.saves = int'(values[0]);
              expect_entry.moved = int'(values[1]);
              expect_entry.line = line_number;
              preempt_expects.push_back(expect_entry);
            end
          end

          "WAIT_PREEMPTED", "CORRUPT_CTX_TAG", "CORRUPT_CTX_TAG_HANDOVER", "READ_PREEMPTIONS",
              "READ_ITERATIONS": begin
            hb_host_op op;
            op = new();
            op.kind = (tokens[0] == "WAIT_PREEMPTED") ? HOST_WAIT_PREEMPTED :
                (tokens[0] == "READ_PREEMPTIONS") ? HOST_READ_PREEMPTIONS :
                (tokens[0] == "READ_ITERATIONS") ? HOST_READ_ITERATIONS : HOST_CORRUPT_TAG;
            op.at_done = tokens[0] == "CORRUPT_CTX_TAG_HANDOVER";
            op.line = line_number;
            // WAIT_PREEMPTED may name several streams and returns on the first
            good = tokens.size() == 2 || (op.kind == HOST_WAIT_PREEMPTED && tokens.size() > 2);
            for (int i = 1; good && i < tokens.size(); i++) begin
              good = parse_dec(tokens[i], values[0]) && values[0] < longint'(NUM_STREAMS);
              if (good) op.streams.push_back(int'(values[0]));
            end
            if (good) begin
              op.stream = op.streams[0];
              host_ops.push_back(op);
            end
          end

          "TRUNC_MEETS_END": begin
            hb_meets_end window;
            window = new();
            good = tokens.size() >= 5 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535;
            for (int i = 3; good && i < tokens.size(); i++) begin
              int colon;
              colon = -1;
              for (int c = 0; c < tokens[i].len(); c++) if (tokens[i].getc(c) == ":") colon = c;
              good = colon > 0 && parse_dec(tokens[i].substr(0, colon - 1), values[2]) &&
                     parse_dec(tokens[i].substr(colon + 1, tokens[i].len() - 1), values[3]);
              if (good) begin
                window.iterations.push_back(int'(values[2]));
                window.legs.push_back(int'(values[3]));
              end
            end
            if (good) begin
              window.stream = int'(values[0]);
              window.wseq = int'(values[1]);
              window.line = line_number;
              meets_end.push_back(window);
            end
          end

          "EXPECT_LOADS_TOGETHER": begin
            good = tokens.size() >= 3 && parse_dec(tokens[1], values[0]);
            for (int i = 2; good && i < tokens.size(); i++) begin
              good = parse_dec(tokens[i], values[1]) && values[1] < longint'(NUM_STREAMS);
              if (good) together_streams.push_back(int'(values[1]));
            end
            if (good) together_max = int'(values[0]);
          end

          "EXPECT_LOAD_IN_SAVE": begin
            hb_load_in_save expect_entry;
            expect_entry = new();
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]);
            if (good) begin
              expect_entry.stream = int'(values[0]);
              expect_entry.after = int'(values[1]);
              expect_entry.line = line_number;
              load_in_save.push_back(expect_entry);
            end
          end

          "EXPECT_CODES_AT_DISABLE": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS);
            if (good) codes_at_disable = int'(values[0]);
          end

          "EXPECT_LEG_COST": begin
            hb_leg_cost cost_entry;
            cost_entry = new();
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && parse_dec(tokens[3], values[2]) &&
                   values[2] <= 65535 && values[1] != values[2];
            if (good) begin
              cost_entry.stream = int'(values[0]);
              cost_entry.reference = int'(values[1]);
              cost_entry.wseq = int'(values[2]);
              cost_entry.line = line_number;
              leg_costs.push_back(cost_entry);
            end
          end

          "EXPECT_LOAD_RUN": begin
            hb_load_run expect_entry;
            expect_entry = new();
            good = tokens.size() >= 6 && parse_dec(tokens[1], values[0]) &&
                   parse_dec(tokens[2], values[1]) && parse_dec(tokens[3], values[2]);
            for (int i = 4; good && i < tokens.size(); i++) begin
              good = parse_dec(tokens[i], values[3]) && values[3] < longint'(NUM_STREAMS);
              if (good) expect_entry.streams.push_back(int'(values[3]));
            end
            if (good) begin
              expect_entry.span = int'(values[0]);
              expect_entry.cycles_max = int'(values[1]);
              expect_entry.beats_min = int'(values[2]);
              expect_entry.line = line_number;
              load_runs.push_back(expect_entry);
            end
          end

          "RESET_PROBE_PKT": begin
            hb_packet packet;
            packet = new();
            good = tokens.size() >= 3 && probe_packet == null &&
                   parse_dec(tokens[1], values[0]) && values[0] >= 1 &&
                   parse_dec(tokens[2], values[1]) && values[1] < values[0] &&
                   parse_beats(tokens, 3, int'(values[0]), packet) &&
                   packet.stall.sum() == 0;
            if (good) begin
              packet.source = $sformatf("RESET_PROBE_PKT line %0d", line_number);
              packet.stream = -1;
              packet.tlast_beat = int'(values[1]);
              probe_packet = packet;
            end
          end

          "RESET_AT_BEAT": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) && values[0] >= 1;
            if (good) reset_beat = int'(values[0]);
          end

          "RESET_PROBE_ERR": begin
            hb_err_entry entry;
            entry = new();
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) && values[0] < 32 &&
                   parse_dec(tokens[2], values[1]) && values[1] < longint'(NUM_STREAMS) &&
                   parse_hex(tokens[3], hex[0]) && hex[0] <= 64'hFFFF;
            if (good) begin
              entry.code = int'(values[0]);
              entry.stream = int'(values[1]);
              entry.detail = hex[0][15:0];
              entry.line = line_number;
              probe_errors.push_back(entry);
            end
          end

          "EXPECT_MEETS_END": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) && values[0] >= 1;
            if (good) meets_end_min = int'(values[0]);
          end

          "EXPECT_BESIDE": begin
            hb_beside_expect expect_entry;
            expect_entry = new();
            good = tokens.size() == 3 ||
                (tokens.size() == 4 && (tokens[3] == "OTHER_COPY" || tokens[3] == "WITHIN_TWICE"));
            for (int i = 0; good && i < 2; i++) begin
              int colon;
              string stream_text;
              colon = -1;
              for (int c = 0; c < tokens[i+1].len(); c++) if (tokens[i+1].getc(c) == ":") colon = c;
              good = colon > 0 && colon < tokens[i+1].len() - 1;
              if (good) begin
                expect_entry.kinds[i] = hb_trace_pkg::kind_of(tokens[i+1].substr(0, colon - 1));
                stream_text = tokens[i+1].substr(colon + 1, tokens[i+1].len() - 1);
                if (stream_text == "*") expect_entry.streams[i] = -1;
                else begin
                  good = parse_dec(stream_text, values[0]) && values[0] < longint'(NUM_STREAMS);
                  expect_entry.streams[i] = int'(values[0]);
                end
                good = good && expect_entry.kinds[i] >= 0;
              end
            end
            if (good) begin
              expect_entry.other_copy = tokens.size() == 4 && tokens[3] == "OTHER_COPY";
              expect_entry.within_twice = tokens.size() == 4 && tokens[3] == "WITHIN_TWICE";
              expect_entry.line = line_number;
              beside_expects.push_back(expect_entry);
            end
          end

          "DISABLE_IN": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_DISABLE_IN;
            op.line = line_number;
            op.during = hb_trace_pkg::kind_of(tokens[1]);
            values[1] = 0;
            op.at_save_end = tokens[tokens.size()-1] == "AT_SAVE_END";
            if (op.at_save_end) tokens.pop_back();
            op.aborts = tokens[tokens.size()-1] == "ABORTED";
            if (op.aborts) tokens.pop_back();
            good = (tokens.size() == 3 || tokens.size() == 4) && op.during >= 0 &&
                   parse_dec(tokens[2], values[0]) && values[0] < longint'(NUM_STREAMS) &&
                   (tokens.size() == 3 || parse_dec(tokens[3], values[1])) &&
                   (!op.aborts || op.during == hb_trace_pkg::KindLoad ||
                    op.during == hb_trace_pkg::KindRestore) &&
                   (!op.at_save_end || (op.aborts && op.during == hb_trace_pkg::KindLoad));
            if (good) begin
              op.stream = int'(values[0]);
              op.cycles = int'(values[1]);
              host_ops.push_back(op);
            end
          end

          "CONSUMER_HOLD", "CONSUMER_GO": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_CONSUMER;
            op.line = line_number;
            op.hold = tokens[0] == "CONSUMER_HOLD";
            good = tokens.size() == 1;
            if (good) host_ops.push_back(op);
          end

          "WAIT_HELD": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT_HELD;
            op.line = line_number;
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]);
            if (good) begin
              op.stream = int'(values[0]);
              op.cycles = int'(values[1]);
              host_ops.push_back(op);
            end
          end

          "EPOCH_CUT": begin
            good = tokens.size() == 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] >= 1;
            if (good) epoch_cut[int'(values[0])] = int'(values[1]);
          end

          "WAIT": begin
            hb_host_op op;
            op = new();
            op.kind = HOST_WAIT;
            op.line = line_number;
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]);
            if (good) begin
              op.cycles = int'(values[0]);
              host_ops.push_back(op);
            end
          end

          "TIMING": begin
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   parse_dec(tokens[3], values[2]) && values[1] > values[2];
            if (good) begin
              period[int'(values[0])] = int'(values[1]);
              jitter[int'(values[0])] = int'(values[2]);
              timing_given[int'(values[0])] = 1;
            end
          end

          "ROUND": begin
            hb_packet packet;
            packet = new();
            good = tokens.size() >= 6 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   parse_dec(tokens[3], values[2]) && values[2] <= 1 &&
                   parse_dec(tokens[4], values[3]) && values[3] >= 1 &&
                   parse_dec(tokens[5], values[4]) && values[4] <= values[3] &&
                   parse_beats(tokens, 6, int'(values[3]), packet);
            if (good) begin
              if (!has_round) prefix_ops = host_ops.size();
              has_round = 1;
              packet.source = $sformatf("ROUND line %0d", line_number);
              packet.stream = int'(values[0]);
              packet.round = int'(values[1]);
              packet.drop = values[2] != 0;
              packet.tlast_beat = int'(values[4]);
              rounds[int'(values[0])].push_back(packet);
            end
          end

          "PKT": begin
            hb_packet packet;
            packet = new();
            good = tokens.size() >= 4 && parse_dec(tokens[1], values[0]) &&
                   parse_dec(tokens[2], values[1]) && values[1] >= 1 &&
                   parse_dec(tokens[3], values[2]) && values[2] <= values[1] &&
                   parse_beats(tokens, 4, int'(values[1]), packet);
            if (good) begin
              packet.source = $sformatf("PKT line %0d", line_number);
              packet.stream = -1;
              packet.earliest = values[0];
              packet.tlast_beat = int'(values[2]);
              packets.push_back(packet);
            end
          end

          "PKT_AFTER_DONE": begin
            hb_packet packet;
            packet = new();
            good = tokens.size() >= 7 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] <= 65535 && parse_dec(tokens[3], values[2]) &&
                   parse_dec(tokens[4], values[3]) && values[3] >= 1 &&
                   parse_dec(tokens[5], values[4]) && values[4] <= values[3] &&
                   parse_beats(tokens, 6, int'(values[3]), packet);
            if (good) begin
              packet.source = $sformatf("PKT_AFTER_DONE line %0d", line_number);
              packet.stream = -1;
              packet.earliest = 0;
              packet.after_stream = int'(values[0]);
              packet.after_wseq = int'(values[1]);
              packet.after_delay = int'(values[2]);
              packet.tlast_beat = int'(values[4]);
              packets.push_back(packet);
            end
          end

          "FRAME": begin
            hb_frame frame;
            frame = new();
            good = tokens.size() >= 3 && parse_dec(tokens[1], values[0]) &&
                   values[0] < longint'(NUM_STREAMS) && parse_dec(tokens[2], values[1]) &&
                   values[1] >= 1 && longint'(tokens.size()) == 3 + values[1];
            for (int i = 3; good && i < tokens.size(); i++) begin
              good = parse_hex(tokens[i], hex[0]);
              frame.beats.push_back(hex[0]);
            end
            if (good) begin
              frame.stream = int'(values[0]);
              frame.line = line_number;
              frames[int'(values[0])].push_back(frame);
              frame_count++;
            end
          end

          "ERR": begin
            hb_err_entry entry;
            entry = new();
            good = tokens.size() == 4 && parse_dec(tokens[1], values[0]) && values[0] < 32 &&
                   parse_dec(tokens[2], values[1]) && values[1] < longint'(NUM_STREAMS);
            if (good && tokens[3] == "*") entry.any_detail = 1;
            else good = good && parse_hex(tokens[3], hex[0]) && hex[0] <= 64'hFFFF;
            if (good) begin
              entry.code = int'(values[0]);
              entry.stream = int'(values[1]);
              entry.detail = hex[0][15:0];
              entry.line = line_number;
              errors.push_back(entry);
            end
          end

          "DONE_AFTER": begin
            good = tokens.size() == 2 && parse_dec(tokens[1], values[0]) && !has_done_after;
            if (good) begin
              done_after = values[0];
              has_done_after = 1;
            end
          end

          default: problem(line_number, {"unknown record ", tokens[0]});
        endcase
        if (!good) problem(line_number, {"bad ", tokens[0], " record"});
      end
      $fclose(fd);

      if (group != null) problem(group.line, "AXIL_GROUP without AXIL_END");
      if (prefix_ops < 0) prefix_ops = host_ops.size();
      if (frame_count == 0 && !host_ops.sum() with (int'(item.kind == HOST_READ)))
        problem(line_number, "no FRAME and no REG_R record, so the scenario checks nothing");
      if (!has_done_after) problem(line_number, "no DONE_AFTER record");
      if (probe_errors.size() != 0 && probe_packet == null)
        problem(line_number, "RESET_PROBE_ERR without RESET_PROBE_PKT");
      for (int s = 0; s < NUM_STREAMS; s++)
        if (rounds[s].size() != 0 && !timing_given[s])
          problem(line_number, $sformatf("stream %0d has rounds but no TIMING", s));
      return problems.size() == 0;
    endfunction
  endclass

  // shared run state of one pass through the scenario
  class hb_run_state;
    int     stream_beats[NUM_STREAMS];
    bit     abort;
    bit     host_prefix_done;
    bit     host_done;
    bit     readout_done;
    bit     consumer_hold;
    // frames the consumer takes from release_at on, whatever the hold
    int     release_frames;
    longint release_at;
    string  errors[$];
    logic [31:0] popped[$];

    function void error(input string text);
      errors.push_back(text);
    endfunction
  endclass

  // AXI4-Lite host
  class hb_axil_host;
    virtual hb_axil_if  vif;
    virtual hb_probe_if probe;
    hb_random           random;
    hb_run_state        state;
    int                 meets[MEET_KINDS];

    function new(virtual hb_axil_if vif, input int unsigned seed);
      this.vif = vif;
      random = new(seed);
    endfunction

    task idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
    endtask

    // write address and data go out in a random order, a cycle or two apart
    task write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
               output logic [1:0] resp, output bit ok);
      bit aw_done;
      bit w_done;
      int aw_delay;
      int w_delay;
      int ready_delay;
      int cycles;
      logic [2:0] prot;

      ok = 0;
      resp = 2'b00;
      prot = 3'(random.range(0, 7));
      aw_done = 0;
      w_done = 0;
      aw_delay = random.chance(70) ? 0 : random.range(1, 2);
      w_delay = random.chance(70) ? 0 : random.range(1, 2);
      cycles = 0;
      while (!(aw_done && w_done)) begin
        if (!aw_done && cycles >= aw_delay) begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= addr;
          vif.awprot <= prot;
        end
        if (!w_done && cycles >= w_delay) begin
          vif.wvalid <= 1'b1;
          vif.wdata <= data;
          vif.wstrb <= strb;
        end
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("write %04h: AWREADY/WREADY not seen in %0d cycles", addr,
                                HOST_TIMEOUT));
          idle();
          return;
        end
      end

      ready_delay = random.chance(60) ? 0 : random.range(1, 3);
      cycles = 0;
      forever begin
        if (cycles >= ready_delay) vif.bready <= 1'b1;
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          vif.bready <= 1'b0;
          ok = 1;
          return;
        end
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("write %04h: no BVALID in %0d cycles", addr, HOST_TIMEOUT));
          idle();
          return;
        end
      end
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
              output bit ok);
      int ready_delay;
      int cycles;

      ok = 0;
      data = '0;
      resp = 2'b00;
      cycles = 0;
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      vif.arprot <= 3'(random.range(0, 7));
      forever begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.arvalid && vif.arready) break;
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("read %04h: no ARREADY in %0d cycles", addr, HOST_TIMEOUT));
          idle();
          return;
        end
      end
      vif.arvalid <= 1'b0;

      ready_delay = random.chance(60) ? 0 : random.range(1, 3);
      cycles = 0;
      forever begin
        if (cycles >= ready_delay) vif.rready <= 1'b1;
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          vif.rready <= 1'b0;
          ok = 1;
          return;
        end
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("read %04h: no RVALID in %0d cycles", addr, HOST_TIMEOUT));
          idle();
          return;
        end
      end
    endtask

    // Overlapping writes and reads. One loop drives all five channels, so an
    // address and its data can go in one cycle. Order A sends the address
    // first, D the data first, S both together and R leaves them free.
    function bit write_may_offer(input hb_host_op op, input bit address, input int index,
                                 input int aw_next, input int w_next);
      case (op.order)
        "A": return address || aw_next > index;
        "D": return !address || w_next > index;
        "S": return aw_next == index && w_next == index;
        default: return 1;
      endcase
    endfunction

    function int gap();
      return random.chance(50) ? 0 : random.range(1, 3);
    endfunction

    task group(input hb_host_op op);
      int writes;
      int reads;
      int aw_next;
      int w_next;
      int b_next;
      int ar_next;
      int r_next;
      int aw_gap;
      int w_gap;
      int ar_gap;
      int b_wait;
      int r_wait;
      int cycles;
      int aw_cycle[];
      int w_cycle[];

      writes = op.writes.size();
      reads = op.reads.size();
      aw_cycle = new[writes];
      w_cycle = new[writes];
      aw_next = 0;
      w_next = 0;
      b_next = 0;
      ar_next = 0;
      r_next = 0;
      aw_gap = gap();
      w_gap = gap();
      ar_gap = random.range(0, 6);
      b_wait = random.range(0, 4);
      r_wait = random.range(0, 4);
      cycles = 0;

      while (b_next < writes || r_next < reads) begin
        hb_host_op write_op;
        hb_host_op read_op;

        // offers for this cycle
        if (!vif.awvalid && aw_next < writes) begin
          write_op = op.writes[aw_next];
          if (aw_gap > 0) aw_gap--;
          else if (write_may_offer(write_op, 1, aw_next, aw_next, w_next)) begin
            vif.awvalid <= 1'b1;
            vif.awaddr <= write_op.addr;
            vif.awprot <= 3'(random.range(0, 7));
            if (write_op.order == "S" && !vif.wvalid) begin
              vif.wvalid <= 1'b1;
              vif.wdata <= write_op.data;
              vif.wstrb <= write_op.strb;
            end
          end
        end
        if (!vif.wvalid && w_next < writes) begin
          write_op = op.writes[w_next];
          if (w_gap > 0) w_gap--;
          else if (write_op.order != "S" &&
                   write_may_offer(write_op, 0, w_next, aw_next, w_next)) begin
            vif.wvalid <= 1'b1;
            vif.wdata <= write_op.data;
            vif.wstrb <= write_op.strb;
          end
        end
        if (!vif.arvalid && ar_next < reads) begin
          if (ar_gap > 0) ar_gap--;
          else begin
            vif.arvalid <= 1'b1;
            vif.araddr <= op.reads[ar_next].addr;
            vif.arprot <= 3'(random.range(0, 7));
          end
        end
        vif.bready <= b_wait == 0;
        vif.rready <= r_wait == 0;

        @(posedge vif.clk);
        if (state.abort) return;

        // requests that meet, seen on the values of this edge
        if (vif.awvalid && aw_next > b_next) meets[MEET_AW_WAITS]++;
        if (vif.wvalid && w_next > b_next) meets[MEET_W_WAITS]++;
        if (vif.arvalid && ar_next > r_next) meets[MEET_AR_WAITS]++;
        if (vif.arvalid && vif.arready && (aw_next > b_next || w_next > b_next))
          meets[MEET_READ_IN_WRITE]++;
        if (vif.bvalid && !vif.bready) meets[MEET_B_HELD]++;
        if (vif.rvalid && !vif.rready) meets[MEET_R_HELD]++;

        // handshakes
        if (vif.awvalid && vif.awready) begin
          aw_cycle[aw_next] = cycles;
          aw_next++;
          vif.awvalid <= 1'b0;
          aw_gap = gap();
        end
        if (vif.wvalid && vif.wready) begin
          w_cycle[w_next] = cycles;
          w_next++;
          vif.wvalid <= 1'b0;
          w_gap = gap();
        end
        if (vif.bvalid && vif.bready) begin
          write_op = op.writes[b_next];
          if (b_next >= aw_next || b_next >= w_next)
            state.error($sformatf("line %0d: B before the address and data of its write",
                                  write_op.line));
          else if (w_cycle[b_next] < aw_cycle[b_next]) meets[MEET_DATA_FIRST]++;
          else if (w_cycle[b_next] == aw_cycle[b_next]) meets[MEET_SAME_CYCLE]++;
          else meets[MEET_ADDRESS_FIRST]++;
          if (vif.bresp != write_op.resp)
            state.error($sformatf("line %0d: AXIL_W %04h (%c, wstrb %h) got resp %0d, expected %0d",
                                  write_op.line, write_op.addr, write_op.order, write_op.strb,
                                  vif.bresp, write_op.resp));
          b_next++;
          b_wait = random.chance(40) ? 0 : random.range(1, 5);
        end else if (vif.bvalid && b_wait > 0) b_wait--;
        if (vif.arvalid && vif.arready) begin
          ar_next++;
          vif.arvalid <= 1'b0;
          ar_gap = gap();
        end
        if (vif.rvalid && vif.rready) begin
          read_op = op.reads[r_next];
          if (r_next >= ar_next)
            state.error($sformatf("line %0d: R before its address", read_op.line));
          else if (read_op.pop) begin
            if (vif.rresp != 2'b00)
              state.error($sformatf("line %0d: AXIL_POP got resp %0d", read_op.line, vif.rresp));
            else if (vif.rdata[HB_ERRLOG_VALID_BIT]) state.popped.push_back(vif.rdata);
          end else if (((vif.rdata & read_op.mask) != (read_op.data & read_op.mask) &&
                        (vif.rdata & read_op.mask) != (read_op.alt & read_op.mask)) ||
                       vif.rresp != read_op.resp)
            state.error($sformatf(
                        "line %0d: AXIL_R %04h got %08h resp %0d, expected %08h or %08h/%08h %0d",
                        read_op.line, read_op.addr, vif.rdata, vif.rresp, read_op.data,
                        read_op.alt, read_op.mask, read_op.resp));
          r_next++;
          r_wait = random.chance(40) ? 0 : random.range(1, 5);
        end else if (vif.rvalid && r_wait > 0) r_wait--;

        if (++cycles > GROUP_TIMEOUT) begin
          state.error($sformatf("line %0d: group open after %0d cycles: B %0d of %0d, R %0d of %0d",
                                op.line, GROUP_TIMEOUT, b_next, writes, r_next, reads));
          idle();
          return;
        end
      end
      idle();
    endtask

    function bit engine_has(input int engine, input int stream, input int wseq);
      return probe.eng_win[engine][HB_WIN0_STREAM_LSB+:HB_STREAM_W] == 4'(stream) &&
             probe.eng_win[engine][HB_WIN0_WSEQ_LSB+:HB_WSEQ_W] == 16'(wseq);
    endfunction

    task wait_beats(input hb_host_op op);
      int cycles;
      cycles = 0;
      while (state.stream_beats[op.stream] < op.beats) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: %0d of %0d beats of stream %0d in %0d cycles", op.line,
                                state.stream_beats[op.stream], op.beats, op.stream,
                                EVENT_TIMEOUT));
          return;
        end
      end
    endtask

    // Returns the engine that entered RUNNING (or DONE) with the window, -1 on a
    // time-out. A state already held when the wait starts does not count.
    task wait_engine(input hb_host_op op, input bit at_done, output int engine);
      logic [HB_ESTATE_W-1:0] wanted;
      logic [HB_ESTATE_W-1:0] last[HB_NUM_ENGINES];
      int cycles;
      wanted = at_done ? HB_ESTATE_DONE : HB_ESTATE_RUNNING;
      engine = -1;
      for (int e = 0; e < HB_NUM_ENGINES; e++) last[e] = probe.eng_state[e];
      cycles = 0;
      while (engine < 0) begin
        @(posedge vif.clk);
        if (state.abort) return;
        for (int e = 0; e < HB_NUM_ENGINES; e++) begin
          if (engine < 0 && probe.eng_state[e] == wanted && last[e] != wanted &&
              engine_has(e, op.stream, op.wseq))
            engine = e;
          last[e] = probe.eng_state[e];
        end
        if (engine < 0 && ++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: no engine %s window %0d of stream %0d in %0d cycles",
                                op.line, at_done ? "finished" : "started", op.wseq, op.stream,
                                EVENT_TIMEOUT));
          return;
        end
      end
    endtask

    // The invalid tag is written again every cycle while the engine runs the
    // window, because the variable phase rewrites the word each iteration.
    task corrupt(input hb_host_op op);
      int engine;
      int cycles;
      wait_engine(op, 0, engine);
      if (engine < 0) return;
      probe.corrupt_engine <= 2'(engine);
      probe.corrupt_lane <= 3'(op.lane);
      probe.corrupt_slot <= 3'(op.slot);
      probe.corrupt_addr <= 5'(op.word);
      probe.corrupt_round <= 3'(op.round);
      probe.corrupt_valid <= 1'b1;
      cycles = 0;
      while (probe.eng_state[engine] == HB_ESTATE_RUNNING && engine_has(engine, op.stream, op.wseq)
             && cycles < CORRUPT_MAX_CYCLES) begin
        @(posedge vif.clk);
        cycles++;
        if (state.abort) break;
      end
      probe.corrupt_valid <= 1'b0;
      $display("line %0d: V2C word of engine %0d corrupted for %0d cycles of window %0d", op.line,
               engine, cycles, op.wseq);
    endtask

    // Waits until the stream's window is saved and not yet resumed or
    // committed, as the unit ports tell.
    task wait_preempted(input hb_host_op op, output bit found);
      int cycles;
      found = 0;
      cycles = 0;
      forever begin
        foreach (op.streams[i])
        if (hb_trace_pkg::preempted[op.streams[i]]) begin
          $display("line %0d: stream %0d preempted at cycle %0d", op.line, op.streams[i],
                   hb_trace_pkg::now());
          found = 1;
        end
        if (found) return;
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: no stream of the record preempted in %0d cycles",
                                op.line, EVENT_TIMEOUT));
          return;
        end
      end
    endtask

    // At the hand-over the flip is only armed: the injector flips the record
    // in the cycle after the commit unit takes the window, and the host goes
    // on at once.
    task corrupt_tag(input hb_host_op op);
      bit found;
      int cycles;
      wait_preempted(op, found);
      if (!found) return;
      hb_trace_pkg::flip_stream = op.stream;
      hb_trace_pkg::flip_after_handover = op.at_done;
      hb_trace_pkg::flip_done = 0;
      hb_trace_pkg::flip_request = 1;
      if (op.at_done) begin
        $display("line %0d: owner-record flip of stream %0d armed for its hand-over", op.line,
                 op.stream);
        return;
      end
      cycles = 0;
      while (!hb_trace_pkg::flip_done && cycles < PROBE_WAIT) begin
        @(posedge vif.clk);
        cycles++;
      end
      if (!hb_trace_pkg::flip_done)
        state.error($sformatf("line %0d: the owner record was not flipped", op.line));
      else if (!hb_trace_pkg::preempted[op.stream])
        state.error($sformatf(
                    "line %0d: the window left preemption before the flip landed", op.line));
      else $display("line %0d: %s", op.line, hb_trace_pkg::flip_note);
    endtask

    // Waits until the activity of the stream's window is under way, then
    // disables the stream with one write. A save runs while an engine is
    // stopped with the stream's window, a restore from its dispatch to its
    // resume, a load beside a save from a new window's dispatch to a stopped
    // engine until the save's release, and a commit without an engine from
    // its request to its last word. A run must have lasted the given cycles,
    // and after any other activity the host waits those cycles.
    task disable_in(input hb_host_op op);
      int cycles;
      int running[HB_NUM_ENGINES];
      logic [1:0] resp;
      bit ok;
      bit found;
      string what;
      what = hb_trace_pkg::kind_name(op.during);
      cycles = 0;
      found = 0;
      foreach (running[e]) running[e] = 0;
      while (!found) begin
        case (op.during)
          hb_trace_pkg::KindRestore: found = hb_trace_pkg::restore_open[op.stream];
          hb_trace_pkg::KindLoad: found = hb_trace_pkg::beside_save_open[op.stream];
          hb_trace_pkg::KindContextCommit, hb_trace_pkg::KindFoldCommit:
          found = hb_trace_pkg::commit_open_kind[op.stream] == op.during;
          hb_trace_pkg::KindRun:
          for (int e = 0; e < HB_NUM_ENGINES; e++) begin
            if (probe.eng_state[e] == HB_ESTATE_RUNNING &&
                probe.eng_win[e][HB_WIN0_STREAM_LSB+:HB_STREAM_W] == 4'(op.stream))
              running[e]++;
            else running[e] = 0;
            if (running[e] > op.cycles) found = 1;
          end
          default:
          for (int e = 0; e < HB_NUM_ENGINES; e++)
          if (probe.eng_state[e] == HB_ESTATE_STOPPED &&
              probe.eng_win[e][HB_WIN0_STREAM_LSB+:HB_STREAM_W] == 4'(op.stream))
            found = 1;
        endcase
        if (found) break;
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: no %s of stream %0d in %0d cycles", op.line, what,
                                op.stream, EVENT_TIMEOUT));
          return;
        end
      end
      if (op.during != hb_trace_pkg::KindRun)
        repeat (op.cycles) begin
          @(posedge vif.clk);
          if (state.abort) return;
        end
      hb_trace_pkg::disable_in_stream = op.stream;
      hb_trace_pkg::disable_in_kind = op.during;
      hb_trace_pkg::disable_in_aborts = op.aborts;
      hb_trace_pkg::disable_in_at_save_end = op.at_save_end;
      $display("line %0d: %s of stream %0d seen, disabling at cycle %0d", op.line, what,
               op.stream, hb_trace_pkg::now());
      write(HB_REG_STREAM_BASE + 16'(HB_REG_STREAM_STRIDE * op.stream) + HB_SREG_ENABLE, 32'd0,
            4'hF, resp, ok);
      if (ok && resp != 2'b00)
        state.error($sformatf("line %0d: disable of stream %0d got resp %0d", op.line, op.stream,
                              resp));
    endtask

    // Waits until an engine has held the stream's finished window in DONE for
    // the given cycles, so its commit lane waits for a free slot.
    task wait_held(input hb_host_op op);
      int cycles;
      int held[HB_NUM_ENGINES];
      cycles = 0;
      foreach (held[e]) held[e] = 0;
      forever begin
        @(posedge vif.clk);
        if (state.abort) return;
        for (int e = 0; e < HB_NUM_ENGINES; e++) begin
          if (probe.eng_state[e] == HB_ESTATE_DONE &&
              probe.eng_win[e][HB_WIN0_STREAM_LSB+:HB_STREAM_W] == 4'(op.stream))
            held[e]++;
          else held[e] = 0;
          if (held[e] >= op.cycles) begin
            hb_trace_pkg::held_wseq[op.stream] =
                int'(probe.eng_win[e][HB_WIN0_WSEQ_LSB+:HB_WSEQ_W]);
            $display("line %0d: engine %0d holds window %0d of stream %0d in DONE for %0d cycles",
                     op.line, e, hb_trace_pkg::held_wseq[op.stream], op.stream, held[e]);
            return;
          end
        end
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: no window of stream %0d held %0d cycles in DONE",
                                op.line, op.stream, op.cycles));
          return;
        end
      end
    endtask

    // PREEMPTIONS must equal the saves seen at the scheduler's ports
    task read_preemptions(input hb_host_op op);
      logic [31:0] data;
      logic [1:0] resp;
      bit ok;
      read(HB_REG_COUNT_BASE + 16'(HB_REG_COUNT_STRIDE * op.stream) + HB_CREG_PREEMPTIONS, data,
           resp, ok);
      if (!ok) return;
      if (resp != 2'b00 || int'(data) != hb_trace_pkg::save_count[op.stream] ||
          hb_trace_pkg::preempt_inc_count[op.stream] != hb_trace_pkg::save_count[op.stream])
        state.error($sformatf(
                    "line %0d: PREEMPTIONS of stream %0d reads %0d (resp %0d), %0d saves and %0d counter pulses seen",
                    op.line, op.stream, data, resp, hb_trace_pkg::save_count[op.stream],
                    hb_trace_pkg::preempt_inc_count[op.stream]));
      else
        $display("line %0d: PREEMPTIONS of stream %0d is %0d, trace%s", op.line, op.stream, data,
                 hb_trace_pkg::engine_log[op.stream]);
    endtask

    // ITERATIONS must equal the iteration ticks of the engines while they ran
    // the stream, so a window cut short counts exactly the iterations it ran.
    task read_iterations(input hb_host_op op);
      logic [31:0] data;
      logic [1:0] resp;
      bit ok;
      int traced;
      read(HB_REG_COUNT_BASE + 16'(HB_REG_COUNT_STRIDE * op.stream) + HB_CREG_ITERATIONS, data,
           resp, ok);
      if (!ok) return;
      traced = 0;
      foreach (hb_trace_pkg::intervals[i]) begin
        hb_trace_pkg::interval_t run;
        run = hb_trace_pkg::intervals[i];
        if (run.kind != hb_trace_pkg::KindRun || run.stream != op.stream) continue;
        foreach (hb_trace_pkg::iteration_ticks[run.engine][j])
        if (hb_trace_pkg::iteration_ticks[run.engine][j] >= run.first &&
            hb_trace_pkg::iteration_ticks[run.engine][j] <= run.last)
          traced++;
      end
      if (resp != 2'b00 || int'(data) != traced)
        state.error($sformatf(
                    "line %0d: ITERATIONS of stream %0d reads %0d (resp %0d), %0d iteration ticks traced in its runs",
                    op.line, op.stream, data, resp, traced));
      else
        $display("line %0d: ITERATIONS of stream %0d is %0d, as traced in its runs", op.line,
                 op.stream, data);
    endtask

    // commit cycle less done cycle of the last window placed against, by stream
    longint commit_latency[NUM_STREAMS];

    // cycles from the last release of a held frame to the commit it let in
    longint release_latency = -1;

    function logic [15:0] counter_address(input int stream, input int counter);
      return HB_REG_COUNT_BASE + 16'(HB_REG_COUNT_STRIDE * stream) + 16'(4 * counter);
    endfunction

    // Lets one held frame out so that the window held behind it in DONE is
    // committed. A release at once measures the cycles from the release to
    // that commit, and an aimed release is placed that many cycles before
    // the window's deadline plus the offset. The aim only places the
    // release, and the late flag is checked against the traced commit.
    task release_frame(input hb_host_op op);
      int cycles;
      int commits;
      bit held;
      longint target;
      longint latency;
      commits = hb_trace_pkg::commit_cycle[op.stream].size();
      cycles = 0;
      held = 0;
      while (!held) begin
        for (int e = 0; e < HB_NUM_ENGINES; e++)
        if (probe.eng_state[e] == HB_ESTATE_DONE && engine_has(e, op.stream, op.wseq) &&
            hb_trace_pkg::deadline[op.stream].exists(op.wseq))
          held = 1;
        if (held) break;
        @(posedge vif.clk);
        if (state.abort) return;
        if (hb_trace_pkg::commit_cycle[op.stream].size() != commits) begin
          state.error($sformatf("line %0d: stream %0d committed a window before window %0d was released",
                                op.line, op.stream, op.wseq));
          return;
        end
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: window %0d of stream %0d not held in DONE in %0d cycles",
                                op.line, op.wseq, op.stream, EVENT_TIMEOUT));
          return;
        end
      end
      if (op.at_once) target = hb_trace_pkg::now() + 2;
      else begin
        if (release_latency < 0) begin
          state.error($sformatf("line %0d: no release measured before an aimed one", op.line));
          return;
        end
        target = hb_trace_pkg::deadline[op.stream][op.wseq] + op.offset - release_latency;
        if (target <= hb_trace_pkg::now() + 1) begin
          state.error($sformatf("line %0d: release of window %0d of stream %0d due at %0d, already past",
                                op.line, op.wseq, op.stream, target));
          return;
        end
      end
      state.release_at = target;
      state.release_frames = 1;
      cycles = 0;
      while (hb_trace_pkg::commit_cycle[op.stream].size() == commits) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: window %0d of stream %0d not committed after its release",
                                op.line, op.wseq, op.stream));
          return;
        end
      end
      latency = hb_trace_pkg::commit_cycle[op.stream][commits] - target;
      $display("line %0d: window %0d of stream %0d released at %0d, committed %0d cycles later, %0d from its deadline",
               op.line, op.wseq, op.stream, target, latency,
               hb_trace_pkg::commit_cycle[op.stream][commits] -
               hb_trace_pkg::deadline[op.stream][op.wseq]);
      release_latency = latency;
    endtask

    task wait_tick(input hb_host_op op);
      int cycles;
      cycles = 0;
      while (hb_trace_pkg::increment_cycle[hb_trace_pkg::CounterIterations][op.stream].size() <
             op.index) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: tick %0d of stream %0d not seen in %0d cycles",
                                op.line, op.index, op.stream, EVENT_TIMEOUT));
          return;
        end
      end
      repeat (op.cycles) begin
        @(posedge vif.clk);
        if (state.abort) return;
      end
    endtask

    // The cycle of the increment the access aims at, guessed from the ticks
    // before it or from the engine's done. The guess only places the access,
    // and the checks use the traced increment.
    task edge_target(input hb_host_op op, output longint target);
      int cycles;
      int counter;
      target = -1;
      counter = op.tick ? hb_trace_pkg::CounterIterations : op.counter;
      cycles = 0;
      forever begin
        if (op.tick &&
            hb_trace_pkg::increment_cycle[counter][op.stream].size() >= op.index - 1) begin
          longint last;
          longint previous;
          last = hb_trace_pkg::increment_cycle[counter][op.stream][op.index-2];
          previous = hb_trace_pkg::increment_cycle[counter][op.stream][op.index-3];
          target = last + (last - previous);
          return;
        end
        if (!op.tick && hb_trace_pkg::done_cycle[op.stream].exists(op.index)) begin
          target = hb_trace_pkg::done_cycle[op.stream][op.index] + commit_latency[op.stream];
          return;
        end
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: no %s %0d of stream %0d in %0d cycles", op.line,
                                op.tick ? "tick" : "done of window", op.index, op.stream,
                                EVENT_TIMEOUT));
          return;
        end
      end
    endtask

    // 0 for the first accepted value, 1 for the second, -1 for neither
    function int side_of(input logic [31:0] data, input logic [31:0] first,
                         input logic [31:0] second);
      if (data == first) return 0;
      if (data == second) return 1;
      return -1;
    endfunction

    // A read or a clear whose handshake is aimed at the cycle of a counter
    // increment plus the offset. Both write channels go out in one cycle
    // and every ready is taken at once, so the handshake lands where it is
    // aimed whenever the slave is ready.
    task edge_access(input hb_host_op op);
      hb_trace_pkg::edge_access_t access;
      longint target;
      longint handshake;
      logic [31:0] data;
      logic [1:0] resp;
      bit ok;
      int side;
      int cycles;

      if (commit_latency[op.stream] == 0) commit_latency[op.stream] = COMMIT_AFTER_DONE;
      edge_target(op, target);
      if (target < 0) return;
      target += op.offset;
      while (hb_trace_pkg::now() < target - 1) begin
        @(posedge vif.clk);
        if (state.abort) return;
      end

      handshake = -1;
      cycles = 0;
      if (op.clear) begin
        bit aw_done;
        bit w_done;
        aw_done = 0;
        w_done = 0;
        vif.awvalid <= 1'b1;
        vif.awaddr <= HB_REG_COUNTER_CLEAR;
        vif.awprot <= 3'b000;
        vif.wvalid <= 1'b1;
        vif.wdata <= 32'(1) << op.stream;
        vif.wstrb <= 4'hF;
        vif.bready <= 1'b1;
        while (!(aw_done && w_done)) begin
          @(posedge vif.clk);
          if (state.abort) return;
          if (vif.awvalid && vif.awready) begin
            aw_done = 1;
            vif.awvalid <= 1'b0;
          end
          if (vif.wvalid && vif.wready) begin
            w_done = 1;
            vif.wvalid <= 1'b0;
          end
          if (++cycles > HOST_TIMEOUT) begin
            state.error($sformatf("line %0d: COUNTER_CLEAR not taken", op.line));
            idle();
            return;
          end
        end
        handshake = hb_trace_pkg::now();
        forever begin
          @(posedge vif.clk);
          if (state.abort) return;
          if (vif.bvalid && vif.bready) break;
          if (++cycles > HOST_TIMEOUT) begin
            state.error($sformatf("line %0d: no BVALID for COUNTER_CLEAR", op.line));
            idle();
            return;
          end
        end
        resp = vif.bresp;
        vif.bready <= 1'b0;
        if (resp != 2'b00)
          state.error($sformatf("line %0d: COUNTER_CLEAR got resp %0d", op.line, resp));
        read(counter_address(op.stream, op.counter), data, resp, ok);
        if (!ok) return;
      end else begin
        vif.arvalid <= 1'b1;
        vif.araddr <= counter_address(op.stream, op.counter);
        vif.arprot <= 3'b000;
        vif.rready <= 1'b1;
        forever begin
          @(posedge vif.clk);
          if (state.abort) return;
          if (vif.arvalid && vif.arready) begin
            handshake = hb_trace_pkg::now();
            vif.arvalid <= 1'b0;
          end
          if (vif.rvalid && vif.rready) break;
          if (++cycles > HOST_TIMEOUT) begin
            state.error($sformatf("line %0d: edge read not answered", op.line));
            idle();
            return;
          end
        end
        data = vif.rdata;
        resp = vif.rresp;
        vif.rready <= 1'b0;
      end

      side = side_of(data, op.data, op.alt);
      if (resp != 2'b00 || side < 0)
        state.error($sformatf(
                    "line %0d: %s of stream %0d reads %08h (resp %0d) after the %s, expected %08h or %08h",
                    op.line, hb_trace_pkg::counter_name(op.counter), op.stream, data, resp,
                    op.clear ? "clear" : "read", op.data, op.alt));
      // counters cleared with it must show the same side of the increment
      foreach (op.also_counter[i]) begin
        int also;
        read(counter_address(op.stream, op.also_counter[i]), data, resp, ok);
        if (!ok) return;
        also = side_of(data, op.also_first[i], op.also_second[i]);
        if (op.also_first[i] == op.also_second[i] && also == 0) also = side;
        if (resp != 2'b00 || also < 0 || also != side)
          state.error($sformatf(
                      "line %0d: %s of stream %0d reads %08h after the clear, expected %08h",
                      op.line, hb_trace_pkg::counter_name(op.also_counter[i]), op.stream, data,
                      side == 0 ? op.also_first[i] : op.also_second[i]));
      end

      access.clear = op.clear;
      access.counter = op.tick ? hb_trace_pkg::CounterIterations : op.counter;
      access.stream = op.stream;
      access.tick = op.tick;
      access.index = op.index;
      access.aimed = op.offset;
      access.handshake = handshake;
      access.side = side;
      access.line = op.line;
      hb_trace_pkg::edge_accesses.push_back(access);

      // later commits of the stream are aimed with the latency just seen
      if (!op.tick) begin
        longint increment;
        increment = hb_trace_pkg::aimed_increment(access);
        if (increment >= 0)
          commit_latency[op.stream] = increment - hb_trace_pkg::done_cycle[op.stream][op.index];
      end
    endtask

    // A write whose address and data handshake is aimed at the given cycles
    // after the stream's input beat of that number. Both channels go out in
    // one cycle with every ready taken at once, as for an edge access.
    task write_at_beat(input hb_host_op op);
      longint target;
      longint handshake;
      bit aw_done;
      bit w_done;
      int cycles;

      cycles = 0;
      while (hb_trace_pkg::stream_beat_cycles[op.stream].size() < op.beats) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: beat %0d of stream %0d not taken in %0d cycles",
                                op.line, op.beats, op.stream, EVENT_TIMEOUT));
          return;
        end
      end
      target = hb_trace_pkg::stream_beat_cycles[op.stream][op.beats-1] + longint'(op.offset);
      if (hb_trace_pkg::now() > target - 1) begin
        state.error($sformatf("line %0d: beat %0d of stream %0d seen at cycle %0d, too late to aim the write at cycle %0d",
                              op.line, op.beats, op.stream, hb_trace_pkg::now(), target));
        return;
      end
      while (hb_trace_pkg::now() < target - 1) begin
        @(posedge vif.clk);
        if (state.abort) return;
      end

      aw_done = 0;
      w_done = 0;
      handshake = -1;
      vif.awvalid <= 1'b1;
      vif.awaddr <= op.addr;
      vif.awprot <= 3'b000;
      vif.wvalid <= 1'b1;
      vif.wdata <= op.data;
      vif.wstrb <= 4'hF;
      vif.bready <= 1'b1;
      cycles = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
        if (aw_done && w_done) handshake = hb_trace_pkg::now();
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("line %0d: write %04h not taken", op.line, op.addr));
          idle();
          return;
        end
      end
      forever begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (vif.bvalid && vif.bready) break;
        if (++cycles > HOST_TIMEOUT) begin
          state.error($sformatf("line %0d: no BVALID for the write of %04h", op.line, op.addr));
          idle();
          return;
        end
      end
      vif.bready <= 1'b0;
      if (vif.bresp != 2'b00)
        state.error($sformatf("line %0d: write %04h got resp %0d", op.line, op.addr, vif.bresp));
      $display("line %0d: write %04h aimed at cycle %0d, taken at cycle %0d", op.line, op.addr,
               target, handshake);
    endtask

    // Waits until the window of the stream is dispatched to an engine as a
    // new window, then the given cycles.
    task wait_load(input hb_host_op op);
      int cycles;
      cycles = 0;
      while (!hb_trace_pkg::dispatched[op.stream].exists(op.wseq)) begin
        @(posedge vif.clk);
        if (state.abort) return;
        if (++cycles > EVENT_TIMEOUT) begin
          state.error($sformatf("line %0d: window %0d of stream %0d not dispatched in %0d cycles",
                                op.line, op.wseq, op.stream, EVENT_TIMEOUT));
          return;
        end
      end
      repeat (op.cycles) begin
        @(posedge vif.clk);
        if (state.abort) return;
      end
    endtask

    // host records in file order
    task run(input hb_scenario scenario);
      foreach (scenario.host_ops[i]) begin
        hb_host_op op;
        logic [31:0] data;
        logic [1:0] resp;
        bit ok;
        op = scenario.host_ops[i];
        if (i == scenario.prefix_ops) state.host_prefix_done = 1;
        case (op.kind)
          HOST_WRITE: begin
            write(op.addr, op.data, op.strb, resp, ok);
            if (ok && resp != op.resp)
              state.error($sformatf("line %0d: REG_W %04h (wstrb %h) got resp %0d, expected %0d",
                                    op.line, op.addr, op.strb, resp, op.resp));
          end
          HOST_READ: begin
            read(op.addr, data, resp, ok);
            if (ok && ((data & op.mask) != op.data || resp != op.resp))
              state.error($sformatf(
                          "line %0d: REG_R %04h got %08h resp %0d, expected %08h/%08h resp %0d",
                          op.line, op.addr, data, resp, op.data, op.mask, op.resp));
          end
          HOST_WAIT_BEATS: begin
            ok = 1;
            wait_beats(op);
          end
          HOST_WAIT_ENGINE: begin
            int engine;
            ok = 1;
            wait_engine(op, op.at_done, engine);
            if (engine >= 0)
              repeat (op.cycles) begin
                @(posedge vif.clk);
                if (state.abort) break;
              end
          end
          HOST_CORRUPT: begin
            ok = 1;
            corrupt(op);
          end
          HOST_WAIT_PREEMPTED: wait_preempted(op, ok);
          HOST_CORRUPT_TAG: begin
            ok = 1;
            corrupt_tag(op);
          end
          HOST_READ_PREEMPTIONS: begin
            ok = 1;
            read_preemptions(op);
            end
          HOST_READ_ITERATIONS: begin
            ok = 1;
            read_iterations(op);
          end
          HOST_DUMP: begin
            read(op.addr, data, resp, ok);
            if (ok) $display("DUMP %04h %08h %0d", op.addr, data, resp);
          end
          HOST_GROUP: begin
            ok = 1;
            group(op);
          end
          HOST_DISABLE_IN: begin
            ok = 1;
            disable_in(op);
          end
          HOST_CONSUMER: begin
            ok = 1;
            state.consumer_hold = op.hold;
          end
          HOST_WAIT_HELD: begin
            ok = 1;
            wait_held(op);
          end
          HOST_EDGE: begin
            ok = 1;
            edge_access(op);
          end
          HOST_WAIT_TICK: begin
            ok = 1;
            wait_tick(op);
          end
          HOST_RELEASE: begin
            ok = 1;
            release_frame(op);
          end
          HOST_WRITE_AT_BEAT: begin
            ok = 1;
            write_at_beat(op);
          end
          HOST_WAIT_LOAD: begin
            ok = 1;
            wait_load(op);
          end
          default: begin
            ok = 1;
            repeat (op.cycles) begin
              @(posedge vif.clk);
              if (state.abort) break;
            end
          end
        endcase
        if (state.abort || !ok) break;
      end
      state.host_prefix_done = 1;
      state.host_done = 1;
    endtask
  endclass

  // readout controller: rounds of every stream at their period, and PKT records
  class hb_readout;
    virtual hb_axis_if vif;
    hb_random          random;
    hb_run_state       state;
    longint            now;
    int                beats_sent;

    function new(virtual hb_axis_if vif, input int unsigned seed);
      this.vif = vif;
      random = new(seed);
    endfunction

    task idle();
      vif.tvalid <= 1'b0;
      vif.tlast <= 1'b0;
    endtask

    task tick();
      @(posedge vif.clk);
      now++;
    endtask

    task send(input hb_packet packet, output bit ok);
      ok = 0;
      for (int beat = 0; beat < packet.data.size(); beat++) begin
        int cycles;
        if (packet.stall[beat] > 0) begin
          idle();
          repeat (packet.stall[beat]) begin
            tick();
            if (state.abort) return;
          end
        end
        vif.tvalid <= 1'b1;
        vif.tdata <= packet.data[beat];
        vif.tdest <= packet.dest[beat];
        vif.tlast <= (beat == packet.tlast_beat);
        cycles = 0;
        forever begin
          tick();
          if (state.abort) return;
          if (vif.tready) break;
          if (++cycles > BEAT_TIMEOUT) begin
            state.error($sformatf("%s: beat %0d not accepted in %0d cycles", packet.source, beat,
                                  BEAT_TIMEOUT));
            idle();
            return;
          end
        end
        beats_sent++;
        state.stream_beats[packet.dest[0]]++;
      end
      idle();
      ok = 1;
    endtask

    // a packet placed after an engine's done waits for it
    function bit after_done_due(input hb_packet packet);
      if (packet.after_stream < 0) return 1;
      if (!hb_trace_pkg::done_cycle[packet.after_stream].exists(packet.after_wseq)) return 0;
      return hb_trace_pkg::now() >=
          hb_trace_pkg::done_cycle[packet.after_stream][packet.after_wseq] +
          longint'(packet.after_delay);
    endfunction

    // The cycle count starts at the end of reset. Rounds start once the host
    // has finished the records ahead of the first ROUND.
    task run(input hb_scenario scenario);
      int next_round[NUM_STREAMS];
      longint due[NUM_STREAMS];
      longint base;
      int next_packet;
      bit ok;

      now = 0;
      beats_sent = 0;
      next_packet = 0;
      base = -1;
      foreach (next_round[s]) next_round[s] = 0;
      idle();

      forever begin
        hb_packet chosen;
        longint chosen_due;
        int chosen_stream;
        bit rounds_left;

        if (state.abort) return;
        if (base < 0 && (state.host_prefix_done || !scenario.has_round)) begin
          base = now;
          for (int s = 0; s < NUM_STREAMS; s++)
            if (scenario.rounds[s].size() != 0) begin
              int offset;
              offset = random.range(0, scenario.jitter[s]);
              due[s] = base + longint'(offset);
            end
        end

        // earliest due packet whose time has come
        chosen = null;
        chosen_due = 0;
        chosen_stream = -1;
        rounds_left = 0;
        if (next_packet < scenario.packets.size() && scenario.packets[next_packet].earliest <= now &&
            after_done_due(scenario.packets[next_packet]))
        begin
          chosen = scenario.packets[next_packet];
          chosen_due = chosen.earliest;
        end
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (next_round[s] >= scenario.rounds[s].size()) continue;
          rounds_left = 1;
          if (base < 0 || due[s] > now) continue;
          if (chosen == null || due[s] < chosen_due) begin
            chosen = scenario.rounds[s][next_round[s]];
            chosen_due = due[s];
            chosen_stream = s;
          end
        end

        if (chosen == null) begin
          if (!rounds_left && next_packet >= scenario.packets.size()) break;
          tick();
          continue;
        end

        if (chosen_stream < 0) next_packet++;
        else begin
          // the next round is due one period later, jittered, never sooner
          // than the period less the jitter after this one was due
          int jitter;
          int offset;
          longint step;
          longint shortest;
          jitter = scenario.jitter[chosen_stream];
          offset = random.range(-jitter, jitter);
          step = longint'(scenario.period[chosen_stream]) + longint'(offset);
          shortest = longint'(scenario.period[chosen_stream]) - longint'(jitter);
          next_round[chosen_stream]++;
          due[chosen_stream] = due[chosen_stream] + step;
          if (due[chosen_stream] < chosen_due + shortest)
            due[chosen_stream] = chosen_due + shortest;
          if (chosen.drop) continue;
        end
        send(chosen, ok);
        if (!ok) return;
      end
      state.readout_done = 1;
    endtask
  endclass

  // correction consumer with seeded backpressure
  class hb_consumer;
    virtual hb_axis_if vif;
    hb_random          random;
    hb_run_state       state;
    bit                stop;
    int                ready_percent;
    bit                no_stall;
    logic [63:0]       beats[$];
    logic [ 3:0]       frame_dest;
    longint            header_offered;
    hb_frame           received[$];

    function new(virtual hb_axis_if vif, input int unsigned seed, input int ready_percent,
                 input bit no_stall);
      this.vif = vif;
      random = new(seed);
      this.ready_percent = ready_percent;
      this.no_stall = no_stall;
    endfunction

    function bit in_frame();
      return beats.size() != 0;
    endfunction

    task run();
      int stall;
      bit releasing;
      bit reported;
      stall = 0;
      reported = 0;
      beats.delete();
      header_offered = -1;
      forever begin
        // mostly short gaps, now and then a long stall
        if (stall > 0) stall--;
        else if (!no_stall && random.chance(2)) stall = random.range(20, 200);
        releasing = state.release_frames > 0 && hb_trace_pkg::now() + 1 >= state.release_at;
        vif.tready <= releasing ||
            ((stall == 0) && !state.consumer_hold && random.chance(ready_percent));
        @(posedge vif.clk);
        if (state.abort || stop) begin
          vif.tready <= 1'b0;
          return;
        end
        // a case without stalls checks its deadlines with no output backpressure
        if (no_stall && vif.tvalid && !vif.tready && !reported) begin
          state.error($sformatf("m_axis_tready low at cycle %0d under CONSUMER_NO_STALL",
                                hb_trace_pkg::now()));
          reported = 1;
        end
        if (vif.tvalid && beats.size() == 0 && header_offered < 0)
          header_offered = hb_trace_pkg::now();
        if (vif.tvalid && vif.tready) begin
          if (beats.size() == 0) frame_dest = vif.tdest;
          else if (vif.tdest != frame_dest)
            state.error($sformatf("m_axis_tdest changed from %0d to %0d inside a frame",
                                  frame_dest, vif.tdest));
          beats.push_back(vif.tdata);
          if (vif.tlast) begin
            hb_frame frame;
            frame = new();
            frame.stream = int'(frame_dest);
            frame.beats = beats;
            frame.offered = header_offered;
            received.push_back(frame);
            beats.delete();
            header_offered = -1;
            if (releasing) state.release_frames--;
          end
        end
      end
    endtask
  endclass

  // per-stream frame comparison
  class hb_scoreboard;
    hb_scenario scenario;
    int         next_frame[NUM_STREAMS];
    int         received[NUM_STREAMS];
    int         mismatched[NUM_STREAMS];
    int         unexpected[NUM_STREAMS];
    string      errors[$];
    int         checked;
    int         file;
    int         deadline_checked;
    int         deadline_edges[int];
    longint     window_delta[NUM_STREAMS][int];
    bit         window_truncated[NUM_STREAMS][int];
    int         commits_seen[NUM_STREAMS];
    int         meetings;
    // received header and its offer cycle, by stream and window sequence
    logic [63:0] header_seen[NUM_STREAMS][int];
    longint     header_offered[NUM_STREAMS][int];

    function new(input hb_scenario scenario, input int file);
      this.scenario = scenario;
      this.file = file;
    endfunction

    function void check(input hb_frame frame);
      hb_frame expected;
      int stream;
      string where;

      stream = frame.stream;
      received[stream]++;
      header_seen[stream][int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W])] = frame.beats[0];
      header_offered[stream][int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W])] = frame.offered;
      if (file != 0) begin
        $fwrite(file, "FRAME %0d %0d", stream, frame.beats.size());
        foreach (frame.beats[i]) $fwrite(file, " %016h", frame.beats[i]);
        $fwrite(file, "\n");
      end

      if (frame.beats[0][HB_FRM_STREAM_LSB+:HB_STREAM_W] != 4'(stream)) begin
        errors.push_back($sformatf("stream %0d: frame header names stream %0d", stream,
                                   frame.beats[0][HB_FRM_STREAM_LSB+:HB_STREAM_W]));
        mismatched[stream]++;
      end
      if (scenario.loose[stream]) begin
        check_loose(frame);
        if (scenario.check_deadlines)
          check_deadline(frame, $sformatf("stream %0d window %0d (loose)", stream,
                                          frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]));
        return;
      end
      if (next_frame[stream] >= scenario.frames[stream].size()) begin
        unexpected[stream]++;
        errors.push_back($sformatf("stream %0d: unexpected frame, window %0d", stream,
                                   frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]));
        return;
      end

      // The old epoch's frames from the held window on never leave.
      if (cut_reached(stream)) next_frame[stream] = scenario.epoch_cut[stream];
      if (next_frame[stream] >= scenario.frames[stream].size()) begin
        unexpected[stream]++;
        errors.push_back($sformatf("stream %0d: unexpected frame, window %0d", stream,
                                   frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]));
        return;
      end
      expected = scenario.frames[stream][next_frame[stream]];
      next_frame[stream]++;
      where = $sformatf("stream %0d frame %0d (FRAME line %0d, window %0d)", stream,
                        next_frame[stream] - 1, expected.line,
                        expected.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]);
      if (frame.beats.size() != expected.beats.size()) begin
        mismatched[stream]++;
        errors.push_back($sformatf("%s: %0d beats, expected %0d", where, frame.beats.size(),
                                   expected.beats.size()));
        return;
      end
      foreach (frame.beats[i]) begin
        logic [63:0] mask;
        mask = '1;
        if (i == 0 && !scenario.check_late) mask[HB_FRM_LATE_BIT] = 1'b0;
        // the truncated flag is a timing flag like the late flag
        if (i == 0 && !scenario.check_trunc) mask[HB_FRM_TRUNC_BIT] = 1'b0;
        if (i == 0 && truncated_window(frame, where)) begin
          mask[HB_FRM_ITER_LSB+:HB_ITER_W] = '0;
          mask[HB_FRM_LEGS_LSB+:HB_LEG_W] = '0;
        end else if (i == 0 && meets_end_window(frame, where)) begin
          // the late flag is checked against the traced deadline
          mask[HB_FRM_ITER_LSB+:HB_ITER_W] = '0;
          mask[HB_FRM_LEGS_LSB+:HB_LEG_W] = '0;
          mask[HB_FRM_TRUNC_BIT] = 1'b0;
          mask[HB_FRM_LATE_BIT] = 1'b0;
        end
        if ((frame.beats[i] & mask) != (expected.beats[i] & mask)) begin
          mismatched[stream]++;
          errors.push_back($sformatf("%s: beat %0d is %016h, expected %016h", where, i,
                                     frame.beats[i], expected.beats[i]));
          return;
        end
      end
      if (scenario.check_deadlines) begin
        check_deadline(frame, where);
        never_dispatched_check(frame, where);
      end
      checked++;
    endfunction

    // A window truncated while running reports one of the iteration counts
    // its deadline allows, with the legs the model gives for that count.
    function bit truncated_window(input hb_frame frame, input string where);
      int stream;
      int wseq;
      int iterations;
      int legs;
      stream = frame.stream;
      wseq = int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]);
      iterations = int'(frame.beats[0][HB_FRM_ITER_LSB+:HB_ITER_W]);
      legs = int'(frame.beats[0][HB_FRM_LEGS_LSB+:HB_LEG_W]);
      foreach (scenario.trunc_windows[k]) begin
        hb_trunc_window window;
        window = scenario.trunc_windows[k];
        if (window.stream != stream || window.wseq != wseq) continue;
        foreach (window.iterations[j])
        if (window.iterations[j] == iterations) begin
          if (window.legs[j] != legs)
            errors.push_back($sformatf("%s: %0d legs at %0d iterations, expected %0d", where,
                                       legs, iterations, window.legs[j]));
          else
            $display("  %s: truncated at %0d iterations, %0d legs", where, iterations, legs);
          return 1;
        end
        errors.push_back($sformatf("%s: %0d iterations, outside %0d..%0d (TRUNC_WINDOW line %0d)",
                                   where, iterations, window.iterations[0], window.iterations[$],
                                   window.line));
        return 1;
      end
      return 0;
    endfunction

    // A window of a TRUNC_MEETS_END record: its own end with the truncated
    // flag clear, or a cut with it set. An own end that a truncation request
    // reached before the engine finished counts as a meeting.
    function bit meets_end_window(input hb_frame frame, input string where);
      int stream;
      int wseq;
      int iterations;
      int legs;
      bit truncated;
      stream = frame.stream;
      wseq = int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]);
      iterations = int'(frame.beats[0][HB_FRM_ITER_LSB+:HB_ITER_W]);
      legs = int'(frame.beats[0][HB_FRM_LEGS_LSB+:HB_LEG_W]);
      truncated = frame.beats[0][HB_FRM_TRUNC_BIT];
      foreach (scenario.meets_end[k]) begin
        hb_meets_end window;
        window = scenario.meets_end[k];
        if (window.stream != stream || window.wseq != wseq) continue;
        foreach (window.iterations[j])
        if (window.iterations[j] == iterations && window.legs[j] == legs) begin
          bit requested;
          requested = hb_trace_pkg::trunc_requested(stream, wseq);
          if (truncated != (j != 0))
            errors.push_back($sformatf("%s: truncated flag %0d at %0d iterations, %s", where,
                                       truncated, iterations,
                                       j == 0 ? "the window's own end" : "a cut"));
          else if (j == 0 && requested) meetings++;
          $display("  %s: %s at %0d iterations, %0d legs, late %0d, truncation request %s",
                   where, j == 0 ? "own end" : "cut", iterations, legs,
                   frame.beats[0][HB_FRM_LATE_BIT], requested ? "seen" : "not seen");
          return 1;
        end
        errors.push_back($sformatf("%s: %0d iterations and %0d legs, not an allowed end (TRUNC_MEETS_END line %0d)",
                                   where, iterations, legs, window.line));
        return 1;
      end
      return 0;
    endfunction

    // The late flag against the deadline traced at the scheduler's ports and
    // the commit cycle traced at the commit unit's ports.
    function void check_deadline(input hb_frame frame, input string where);
      int stream;
      int wseq;
      longint commit;
      longint delta;
      bit late;
      stream = frame.stream;
      wseq = int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]);
      late = frame.beats[0][HB_FRM_LATE_BIT];
      if (commits_seen[stream] >= hb_trace_pkg::commit_cycle[stream].size()) begin
        errors.push_back($sformatf("%s: no commit traced for this frame", where));
        return;
      end
      commit = hb_trace_pkg::commit_cycle[stream][commits_seen[stream]];
      commits_seen[stream]++;
      if (!hb_trace_pkg::deadline[stream].exists(wseq)) begin
        errors.push_back($sformatf("%s: the window was never announced", where));
        return;
      end
      delta = commit - hb_trace_pkg::deadline[stream][wseq];
      window_delta[stream][wseq] = delta;
      window_truncated[stream][wseq] = frame.beats[0][HB_FRM_TRUNC_BIT];
      if (scenario.expect_edges_given)
        $display("  stream %0d window %0d: committed at %0d, %0d cycles from its deadline, late %0d",
                 stream, wseq, commit, delta, late);
      if (late != (delta > 0))
        errors.push_back($sformatf(
                         "%s: late flag %0d, committed %0d cycles %s its deadline", where, late,
                         delta < 0 ? -delta : delta, delta > 0 ? "after" : "before or at"));
      if (delta >= -2 && delta <= 2) begin
        if (!deadline_edges.exists(int'(delta))) deadline_edges[int'(delta)] = 0;
        deadline_edges[int'(delta)]++;
      end
      deadline_checked++;
    endfunction

    // A window expected as never dispatched must have become the head only
    // after its deadline, so its predecessor's commit is at or after it.
    function void never_dispatched_check(input hb_frame frame, input string where);
      int stream;
      int wseq;
      int index;
      stream = frame.stream;
      wseq = int'(frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]);
      foreach (scenario.never_streams[k]) begin
        if (scenario.never_streams[k] != stream || scenario.never_wseqs[k] != wseq) continue;
        index = commits_seen[stream] - 2;
        if (index < 0 || !hb_trace_pkg::deadline[stream].exists(wseq))
          errors.push_back($sformatf("%s: no earlier commit or deadline traced", where));
        else if (hb_trace_pkg::commit_cycle[stream][index] < hb_trace_pkg::deadline[stream][wseq])
          errors.push_back($sformatf(
                           "%s: the previous window was committed at %0d, before this one's deadline %0d, so it could have been dispatched",
                           where, hb_trace_pkg::commit_cycle[stream][index],
                           hb_trace_pkg::deadline[stream][wseq]));
      end
    endfunction

    // one DEADLINE entry for every window truncated or committed after its
    // traced deadline
    function void expect_deadline_entries();
      for (int s = 0; s < NUM_STREAMS; s++)
      foreach (window_delta[s][wseq])
      if (window_delta[s][wseq] > 0 || window_truncated[s][wseq]) begin
        hb_err_entry entry;
        entry = new();
        entry.code = int'(HB_ERR_DEADLINE);
        entry.stream = s;
        entry.detail = 16'(wseq);
        entry.line = 0;
        scenario.errors.push_back(entry);
      end
    endfunction

    function void edge_group_check(input hb_edge_group group_entry);
      string seen;
      bit reached;
      seen = "";
      reached = 0;
      foreach (group_entry.streams[k]) begin
        int stream;
        int wseq;
        stream = group_entry.streams[k];
        wseq = group_entry.wseqs[k];
        if (!window_delta[stream].exists(wseq)) continue;
        seen = {seen, $sformatf(" %0d:%0d@%0d", stream, wseq, window_delta[stream][wseq])};
        if (window_delta[stream][wseq] >= -2 && window_delta[stream][wseq] <= 2) reached = 1;
      end
      $display("  %s: deadline offsets (stream:window@cycles):%s", group_entry.label,
               seen.len() != 0 ? seen : " none");
      if (!reached)
        errors.push_back($sformatf("%s: no window committed within two cycles of its deadline (EDGE_WINDOWS line %0d)",
                                   group_entry.label, group_entry.line));
    endfunction

    // A frame must be committed before the disable reaches the commit unit,
    // and a window that leaves no frame must have met the disable within the
    // hand-over limit after its engine finished.
    function void disable_edge_check(input hb_disable_edge edge_entry);
      int stream;
      longint disabled;
      longint finished;
      longint committed;
      stream = edge_entry.stream;
      disabled = hb_trace_pkg::disable_cycle[stream];
      if (disabled == 0) begin
        errors.push_back($sformatf("stream %0d: no disable seen at the commit unit (DISABLE_EDGE line %0d)",
                                   stream, edge_entry.line));
        return;
      end
      if (hb_trace_pkg::commit_cycle[stream].size() != received[stream]) begin
        errors.push_back($sformatf("stream %0d: %0d commits traced for %0d frames", stream,
                                   hb_trace_pkg::commit_cycle[stream].size(), received[stream]));
        return;
      end
      if (edge_entry.want_frame) begin
        if (received[stream] == 0) begin
          errors.push_back($sformatf("stream %0d window %0d: no frame, the disable side was reached (DISABLE_EDGE line %0d)",
                                     stream, edge_entry.wseq, edge_entry.line));
          return;
        end
        committed = hb_trace_pkg::commit_cycle[stream][$];
        $display("  stream %0d window %0d: committed at %0d, disable at the commit unit at %0d",
                 stream, edge_entry.wseq, committed, disabled);
        if (committed >= disabled)
          errors.push_back($sformatf("stream %0d window %0d: committed at %0d, not before the disable at %0d",
                                     stream, edge_entry.wseq, committed, disabled));
        return;
      end
      if (hb_trace_pkg::engine_done[stream].size() == 0) begin
        errors.push_back($sformatf("stream %0d window %0d: its engine never reported done before the disable",
                                   stream, edge_entry.wseq));
        return;
      end
      finished = hb_trace_pkg::engine_done[stream][$];
      $display("  stream %0d window %0d: engine done at %0d, disable at the commit unit at %0d, no frame",
               stream, edge_entry.wseq, finished, disabled);
      if (disabled > finished + HB_HANDOVER_MAX)
        errors.push_back($sformatf("stream %0d window %0d: no frame, though the disable came %0d cycles after done",
                                   stream, edge_entry.wseq, disabled - finished));
    endfunction

    // Latency from the ready time traced at the scheduler's ports to the
    // header offer, with the iterations and legs that the header gives.
    function bit window_latency(input int stream, input int wseq, input int line,
                                output longint latency, output int iterations, output int legs);
      if (!header_seen[stream].exists(wseq) || header_offered[stream][wseq] < 0) begin
        errors.push_back($sformatf("stream %0d window %0d: no frame received (EXPECT_LEG_COST line %0d)",
                                   stream, wseq, line));
        return 0;
      end
      if (!hb_trace_pkg::ready_time[stream].exists(wseq)) begin
        errors.push_back($sformatf("stream %0d window %0d: no ready time traced (EXPECT_LEG_COST line %0d)",
                                   stream, wseq, line));
        return 0;
      end
      latency = header_offered[stream][wseq] - hb_trace_pkg::ready_time[stream][wseq];
      iterations = int'(header_seen[stream][wseq][HB_FRM_ITER_LSB+:HB_ITER_W]);
      legs = int'(header_seen[stream][wseq][HB_FRM_LEGS_LSB+:HB_LEG_W]);
      return 1;
    endfunction

    function void leg_cost_check(input hb_leg_cost cost_entry);
      longint base_latency;
      longint latency;
      longint charged;
      int base_iterations;
      int base_legs;
      int iterations;
      int legs;
      if (!window_latency(cost_entry.stream, cost_entry.reference, cost_entry.line, base_latency,
                          base_iterations, base_legs) ||
          !window_latency(cost_entry.stream, cost_entry.wseq, cost_entry.line, latency,
                          iterations, legs))
        return;
      charged = base_latency + longint'(HB_ITER_COST) * (iterations - base_iterations) +
          longint'(HB_LEG_COST) * (legs - base_legs);
      $display("  stream %0d: window %0d took %0d cycles from ready to header for %0d iterations in %0d legs, window %0d %0d cycles for %0d in %0d legs, charged %0d",
               cost_entry.stream, cost_entry.reference, base_latency, base_iterations, base_legs,
               cost_entry.wseq, latency, iterations, legs, charged);
      if (legs <= base_legs)
        errors.push_back($sformatf("stream %0d window %0d: %0d legs against %0d in window %0d, so no leg is compared (EXPECT_LEG_COST line %0d)",
                                   cost_entry.stream, cost_entry.wseq, legs, base_legs,
                                   cost_entry.reference, cost_entry.line));
      else if (latency > charged)
        errors.push_back($sformatf("stream %0d window %0d: %0d cycles from ready to header, %0d more than charged for its %0d further legs at %0d cycles (EXPECT_LEG_COST line %0d)",
                                   cost_entry.stream, cost_entry.wseq, latency, latency - charged,
                                   legs - base_legs, HB_LEG_COST, cost_entry.line));
    endfunction

    function void check_loose(input hb_frame frame);
      int stream;
      logic [HB_WSEQ_W-1:0] wseq;
      stream = frame.stream;
      wseq = 16'(scenario.loose_first[stream] + next_frame[stream]);
      if (next_frame[stream] >= scenario.loose_count[stream]) begin
        unexpected[stream]++;
        errors.push_back($sformatf("stream %0d: unexpected frame, window %0d", stream,
                                   frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W]));
        return;
      end
      next_frame[stream]++;
      if (frame.beats.size() != scenario.loose_beats[stream] ||
          frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W] != wseq) begin
        mismatched[stream]++;
        errors.push_back($sformatf("stream %0d: window %0d with %0d beats, expected window %0d",
                                   stream, frame.beats[0][HB_FRM_WSEQ_LSB+:HB_WSEQ_W],
                                   frame.beats.size(), wseq));
        return;
      end
      checked++;
    endfunction

    function bit cut_reached(input int stream);
      return scenario.epoch_cut[stream] > 0 && hb_trace_pkg::held_wseq[stream] >= 0 &&
          next_frame[stream] >= hb_trace_pkg::held_wseq[stream] &&
          next_frame[stream] < scenario.epoch_cut[stream];
    endfunction

    // The frames of an epoch cut are skipped when the new epoch's first frame
    // comes, so the count stays that of the FRAME records.
    function int expected_frames(input int stream);
      return scenario.loose[stream] ? scenario.loose_count[stream] :
          scenario.frames[stream].size();
    endfunction

    function bit all_received();
      for (int s = 0; s < NUM_STREAMS; s++) if (next_frame[s] < expected_frames(s)) return 0;
      return 1;
    endfunction

    function void report(input string name);
      if (scenario.check_deadlines) begin
        string edges;
        edges = "";
        foreach (deadline_edges[delta]) edges = {edges, $sformatf(" %0d:%0d", delta, deadline_edges[delta])};
        $display("  %s: late flag checked against the traced deadline on %0d frames, commits within two cycles of it (offset:frames):%s",
                 name, deadline_checked, edges.len() != 0 ? edges : " none");
      end
      foreach (scenario.expect_edges[i])
      if (!deadline_edges.exists(scenario.expect_edges[i]))
        errors.push_back($sformatf("no window committed %0d cycles from its deadline",
                                   scenario.expect_edges[i]));
      foreach (scenario.edge_groups[i]) edge_group_check(scenario.edge_groups[i]);
      if (scenario.meets_end_min > 0) begin
        $display("  %s: %0d windows ended on their own after a truncation request", name,
                 meetings);
        if (meetings < scenario.meets_end_min)
          errors.push_back($sformatf("%0d windows ended on their own after a truncation request, expected at least %0d",
                                     meetings, scenario.meets_end_min));
      end
      foreach (scenario.disable_edges[i]) disable_edge_check(scenario.disable_edges[i]);
      foreach (scenario.leg_costs[i]) leg_cost_check(scenario.leg_costs[i]);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (scenario.epoch_cut[s] > 0) begin
          if (hb_trace_pkg::held_wseq[s] < 0)
            errors.push_back($sformatf("stream %0d: no window was held before the epoch change", s));
          else if (hb_trace_pkg::held_wseq[s] >= scenario.epoch_cut[s])
            errors.push_back($sformatf("stream %0d: held window %0d is not one of the old epoch's %0d",
                                       s, hb_trace_pkg::held_wseq[s], scenario.epoch_cut[s]));
          else
            $display("  %s: stream %0d: old epoch frames 0 to %0d left, windows %0d to %0d dropped",
                     name, s, hb_trace_pkg::held_wseq[s] - 1, hb_trace_pkg::held_wseq[s],
                     scenario.epoch_cut[s] - 1);
        end
        if (expected_frames(s) == 0 && received[s] == 0) continue;
        $display("  %s: stream %0d: %0d of %0d frames, %0d mismatched, %0d unexpected", name, s,
                 received[s], expected_frames(s), mismatched[s], unexpected[s]);
        if (next_frame[s] < expected_frames(s))
          errors.push_back($sformatf("stream %0d: %0d expected frames missing", s,
                                     expected_frames(s) - next_frame[s]));
      end
    endfunction
  endclass

  // error-log multiset comparison, exact details first, then wildcards
  function automatic void compare_errlog(input hb_scenario scenario, input logic [31:0] seen[$],
                                         ref string errors[$]);
    bit used[$];
    bit matched[$];
    foreach (scenario.errors[i]) used.push_back(0);
    foreach (seen[j]) matched.push_back(0);

    for (int pass = 0; pass < 2; pass++)
      foreach (seen[j]) begin
        if (matched[j]) continue;
        foreach (scenario.errors[i]) begin
          hb_err_entry entry;
          entry = scenario.errors[i];
          if (used[i] || entry.any_detail != (pass == 1)) continue;
          if (entry.code == int'(seen[j][HB_ERRLOG_CODE_LSB+:HB_ERR_CODE_W]) &&
              entry.stream == int'(seen[j][HB_ERRLOG_STREAM_LSB+:HB_STREAM_W]) &&
              (entry.any_detail || entry.detail == seen[j][HB_ERRLOG_DETAIL_LSB+:HB_ERR_DETAIL_W]))
          begin
            used[i] = 1;
            matched[j] = 1;
            break;
          end
        end
      end

    foreach (seen[j])
      if (!matched[j])
        foreach (scenario.optional_errors[i])
          if (scenario.optional_errors[i].code == int'(seen[j][HB_ERRLOG_CODE_LSB+:HB_ERR_CODE_W]) &&
              scenario.optional_errors[i].stream ==
              int'(seen[j][HB_ERRLOG_STREAM_LSB+:HB_STREAM_W]))
            matched[j] = 1;

    foreach (seen[j])
      if (!matched[j])
        errors.push_back($sformatf("unexpected error-log entry code %0d stream %0d detail %04h",
                                   seen[j][HB_ERRLOG_CODE_LSB+:HB_ERR_CODE_W],
                                   seen[j][HB_ERRLOG_STREAM_LSB+:HB_STREAM_W],
                                   seen[j][HB_ERRLOG_DETAIL_LSB+:HB_ERR_DETAIL_W]));
    foreach (scenario.errors[i])
      if (!used[i])
        errors.push_back($sformatf("missing error-log entry %0d stream %0d detail %s, line %0d",
                                   scenario.errors[i].code, scenario.errors[i].stream,
                                   scenario.errors[i].any_detail ? "*" :
                                   $sformatf("%04h", scenario.errors[i].detail),
                                   scenario.errors[i].line));
  endfunction

endpackage
