// Window scheduler. Each stream queues up to three ready windows with their
// deadlines, and its head window moves through wait, load, run and commit. A
// two-stage tournament picks the waiting head with the earliest deadline, and
// the pick is offered to the context manager together with the lowest free
// engine. Disable retires the stream's windows, aborting a running one, and a
// halt drops them until the stream is enabled again.
module hb_sched (
    input wire clk,
    input wire rst_n,

    // stream configuration
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_enable_pulse,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [ 63:0] cfg_weight,
    input wire [127:0] cfg_cap,
    input wire [383:0] cfg_period,

    // window ready from ingest
    input wire        win_valid,
    input wire [ 3:0] win_stream,
    input wire [15:0] win_wseq,
    input wire [ 7:0] win_erase,
    input wire [ 2:0] win_lag,

    // dispatch and resume to the context manager
    output wire        disp_valid,
    input  wire        disp_ready,
    output wire [ 3:0] disp_stream,
    output wire [ 1:0] disp_engine,
    output wire [15:0] disp_wseq,
    output wire [ 7:0] disp_erase,
    output wire        disp_resume,

    // commit without an engine, to the context manager
    output wire        trunc_valid,
    input  wire        trunc_ready,
    output wire [ 3:0] trunc_stream,
    output wire [15:0] trunc_wseq,
    output wire [ 7:0] trunc_erase,
    output wire        trunc_saved,

    // engines
    input  wire [7:0] eng_state,
    input  wire [3:0] eng_iter_tick,
    input  wire [3:0] eng_leg_tick,
    input  wire [3:0] eng_done,
    output wire [3:0] eng_stop_req,
    output wire [3:0] eng_trunc_req,
    output wire [3:0] eng_abort_req,

    // context manager events
    input wire [ 3:0] ctx_load_abort,
    input wire [27:0] ctx_eng_leglen,
    input wire        save_done_valid,
    input wire [ 3:0] save_done_stream,
    input wire        ctx_drop_valid,
    input wire [ 3:0] ctx_drop_stream,

    // stream halted on a tag or integrity error
    input wire [15:0] sched_halt_set,

    // window committed or discarded by the commit unit
    input wire       cmt_done_valid,
    input wire [3:0] cmt_done_stream,

    // stream status
    output wire [15:0] stream_late,
    output wire [15:0] stream_active,
    output wire [15:0] sched_ref_clr,
    output wire [15:0] cnt_iter_inc,
    output wire [15:0] cnt_preempt_inc
);
  `include "hb_defs.vh"

  localparam integer CountW = 2;
  localparam [CountW-1:0] CountFull = 2'd3;
  localparam integer EntryW = HB_TIME_W + HB_ROUNDS + HB_WSEQ_W;
  localparam integer EntryWseqLsb = 0;
  localparam integer EntryEraseLsb = HB_WSEQ_W;
  localparam integer EntryDeadlineLsb = HB_WSEQ_W + HB_ROUNDS;
  localparam integer Groups = 4;
  localparam integer GroupSize = HB_NUM_STREAMS / Groups;

  // hb_ing pulses win_valid two cycles after it writes the round that
  // completes the window, so the ready time is taken that far back
  localparam [HB_TIME_W-1:0] ReadyLag = 32'd2;

  // head window state
  localparam integer HeadW = 2;
  localparam [1:0] HeadWait = 2'd0;
  localparam [1:0] HeadLoad = 2'd1;
  localparam [1:0] HeadRun = 2'd2;
  localparam [1:0] HeadCommit = 2'd3;

  // Cycle time and the deadlines are compared modulo 2^32. A deadline lies
  // at most 4 x (2^24 - 1) cycles ahead, so the sign of the difference is
  // always the order.
  function automatic time_before;
    input [HB_TIME_W-1:0] time_a;
    input [HB_TIME_W-1:0] time_b;
    reg [HB_TIME_W-1:0] diff;
    begin
      diff = time_a - time_b;
      time_before = diff[HB_TIME_W-1];
    end
  endfunction

  // Weight, leg ticks and done pulses feed the deficit round robin and
  // preemption, which are not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] sched_unused_weight = cfg_weight;
  wire [3:0] sched_unused_leg = eng_leg_tick;
  wire [3:0] sched_unused_done = eng_done;

  // read by the bound checker only
  wire [HB_NUM_STREAMS-1:0] sched_stalled;
  wire [HB_NUM_STREAMS-1:0] sched_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [HB_TIME_W-1:0] sched_now;

  // per-stream view
  wire [HB_NUM_STREAMS-1:0] sched_cand;
  wire [HB_NUM_STREAMS-1:0] sched_retire;
  wire [HB_NUM_STREAMS-1:0] sched_pop;
  wire [HB_NUM_STREAMS*HB_TIME_W-1:0] sched_head_deadline;
  wire [HB_NUM_STREAMS*HB_WSEQ_W-1:0] sched_head_wseq;
  wire [HB_NUM_STREAMS*HB_ROUNDS-1:0] sched_head_erase;
  wire [HB_NUM_STREAMS-1:0] sched_share_ok;

  // per-engine view
  wire [HB_NUM_ENGINES-1:0] eng_reserved;
  wire [HB_NUM_ENGINES*HB_STREAM_W-1:0] eng_owner;
  wire [HB_NUM_ENGINES-1:0] eng_free;

  // selection pipeline
  reg [Groups-1:0] sel_valid_s1;
  reg [Groups*HB_STREAM_W-1:0] sel_stream_s1;
  reg [Groups*HB_TIME_W-1:0] sel_deadline_s1;
  reg sel_valid_s2;
  reg [HB_STREAM_W-1:0] sel_stream_s2;

  // dispatch offer
  reg offer_valid;
  reg [HB_STREAM_W-1:0] offer_stream;
  reg [HB_ENGINE_W-1:0] offer_engine;
  reg [HB_WSEQ_W-1:0] offer_wseq;
  reg [HB_ROUNDS-1:0] offer_erase;
  wire offer_fire;
  wire [HB_ENGINE_W-1:0] offer_engine_next;
  wire [HB_PERIOD_W-1:0] push_period;
  wire [HB_TIME_W-1:0] push_deadline;

  // registered pulses and flags
  reg [HB_NUM_STREAMS-1:0] sched_ref_clr_q;
  reg [HB_NUM_STREAMS-1:0] sched_late_q;
  reg [HB_NUM_STREAMS-1:0] cnt_iter_q;
  wire [HB_NUM_ENGINES-1:0] eng_abort_now;
  reg [HB_NUM_STREAMS-1:0] cnt_iter_next;
  reg [HB_NUM_STREAMS-1:0] sched_late_next;
  wire [HB_NUM_STREAMS-1:0] sched_in_flight;
  wire [HB_NUM_STREAMS-1:0] sched_has_head;

  integer tick;
  integer late;

  // cycle time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_now <= {HB_TIME_W{1'b0}};
    end else begin
      sched_now <= sched_now + 1'b1;
    end
  end

  assign push_period = cfg_period[win_stream*HB_PERIOD_W+:HB_PERIOD_W];
  assign push_deadline = sched_now - ReadyLag +
      {{(HB_TIME_W - HB_PERIOD_W - 2) {1'b0}}, push_period, 2'b00};

  // Deficit round robin is not built yet, so every stream is within its share.
  assign sched_share_ok = {HB_NUM_STREAMS{1'b1}};

  // stream queues and head state
  genvar s;
  generate
    for (s = 0; s < HB_NUM_STREAMS; s = s + 1) begin : g_stream
      reg  [      HeadW-1:0] head_state;
      reg  [     CountW-1:0] count;
      reg                    retire;
      reg                    stalled;
      reg  [HB_ENGINE_W-1:0] engine;
      reg  [     EntryW-1:0] entry0;
      reg  [     EntryW-1:0] entry1;
      reg  [     EntryW-1:0] entry2;

      wire [HB_ESTATE_W-1:0] estate = eng_state[engine*HB_ESTATE_W+:HB_ESTATE_W];
      wire                   full;
      wire                   push;
      wire                   load_abort;
      wire                   halt;
      wire                   aborted;
      wire                   committed;
      wire                   pop;
      wire                   dispatched;
      wire [     CountW-1:0] slot;

      assign full = (count == CountFull) && !pop;
      assign push = win_valid && (win_stream == s) && cfg_enabled[s] && !cfg_disable_pulse[s] &&
          !stalled && !full;
      assign load_abort = (head_state == HeadLoad) && ctx_load_abort[engine];
      assign halt = sched_halt_set[s];
      assign aborted = (head_state == HeadRun) && (estate == HB_ESTATE_IDLE);
      assign committed = cmt_done_valid && (cmt_done_stream == s) &&
          ((head_state == HeadRun) || (head_state == HeadCommit));
      assign pop = load_abort || aborted || committed;
      assign dispatched = offer_fire && (sel_stream_s2 == s);
      assign slot = count - {{(CountW - 1) {1'b0}}, pop};

      // head window state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_state <= HeadWait;
          engine     <= {HB_ENGINE_W{1'b0}};
        end else if (cfg_enable_pulse[s]) begin
          head_state <= HeadWait;
        end else begin
          case (head_state)
            HeadWait: begin
              if (dispatched) begin
                head_state <= HeadLoad;
                engine     <= offer_engine_next;
              end
            end
            HeadLoad: begin
              if (load_abort) begin
                head_state <= HeadWait;
              end else if (estate == HB_ESTATE_DONE) begin
                head_state <= HeadCommit;
              end else if (estate != HB_ESTATE_IDLE) begin
                head_state <= HeadRun;
              end
            end
            HeadRun: begin
              if (pop) begin
                head_state <= HeadWait;
              end else if (estate == HB_ESTATE_DONE) begin
                head_state <= HeadCommit;
              end
            end
            default: begin
              if (committed) begin
                head_state <= HeadWait;
              end
            end
          endcase
        end
      end

      // Disable drops the waiting windows at once and marks a dispatched one
      // for retirement. A halt (failed load, or a window discarded for a tag
      // or integrity error) does the same and also stalls the stream, because
      // its later windows would start from a carry that was never written.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count   <= {CountW{1'b0}};
          retire  <= 1'b0;
          stalled <= 1'b0;
        end else if (cfg_enable_pulse[s]) begin
          count   <= {CountW{1'b0}};
          retire  <= 1'b0;
          stalled <= 1'b0;
        end else if (load_abort) begin
          count   <= {CountW{1'b0}};
          retire  <= 1'b0;
          stalled <= 1'b1;
        end else if (cfg_disable_pulse[s] || halt) begin
          if ((head_state != HeadWait) && !pop) begin
            count  <= {{(CountW - 1) {1'b0}}, 1'b1};
            retire <= 1'b1;
          end else begin
            count  <= {CountW{1'b0}};
            retire <= 1'b0;
          end
          if (halt) begin
            stalled <= 1'b1;
          end
        end else begin
          count <= slot + {{(CountW - 1) {1'b0}}, push};
          if (pop) begin
            retire <= 1'b0;
          end
        end
      end

      // queue entries
      always @(posedge clk) begin
        if (pop) begin
          entry0 <= entry1;
          entry1 <= entry2;
        end
        if (push) begin
          case (slot)
            2'd0: entry0 <= {push_deadline, win_erase, win_wseq};
            2'd1: entry1 <= {push_deadline, win_erase, win_wseq};
            default: entry2 <= {push_deadline, win_erase, win_wseq};
          endcase
        end
      end

      assign sched_cand[s] = (count != {CountW{1'b0}}) && (head_state == HeadWait) &&
          cfg_enabled[s] && !cfg_disable_pulse[s] && !halt && sched_share_ok[s];
      assign sched_retire[s] = retire;
      assign sched_stalled[s] = stalled;
      assign sched_queue_full[s] = full;
      assign sched_pop[s] = pop;
      assign sched_in_flight[s] = head_state != HeadWait;
      assign sched_has_head[s] = count != {CountW{1'b0}};
      assign sched_head_deadline[s*HB_TIME_W+:HB_TIME_W] = entry0[EntryDeadlineLsb+:HB_TIME_W];
      assign sched_head_wseq[s*HB_WSEQ_W+:HB_WSEQ_W] = entry0[EntryWseqLsb+:HB_WSEQ_W];
      assign sched_head_erase[s*HB_ROUNDS+:HB_ROUNDS] = entry0[EntryEraseLsb+:HB_ROUNDS];
    end
  endgenerate

  // Tournament, stage 1: four groups of four streams
  localparam integer PickW = 1 + HB_STREAM_W + HB_TIME_W;
  localparam integer PickStreamLsb = HB_TIME_W;
  localparam integer PickValidBit = HB_TIME_W + HB_STREAM_W;

  // The lower-numbered candidate wins a tie.
  function automatic [PickW-1:0] pick_earlier;
    input [PickW-1:0] pick_a;
    input [PickW-1:0] pick_b;
    begin
      if (pick_a[PickValidBit] && (!pick_b[PickValidBit] || !time_before(
              pick_b[HB_TIME_W-1:0], pick_a[HB_TIME_W-1:0]
          ))) begin
        pick_earlier = pick_a;
      end else begin
        pick_earlier = pick_b;
      end
    end
  endfunction

  reg [HB_NUM_STREAMS*PickW-1:0] sel_leaf;
  reg [Groups*PickW-1:0] sel_group;
  reg [PickW-1:0] sel_pair_lo;
  reg [PickW-1:0] sel_pair_hi;
  reg [PickW-1:0] sel_top_lo;
  reg [PickW-1:0] sel_top_hi;
  reg [PickW-1:0] sel_final;
  reg [Groups-1:0] sel_group_valid;
  reg [Groups*HB_STREAM_W-1:0] sel_group_stream;
  reg [Groups*HB_TIME_W-1:0] sel_group_deadline;
  reg [Groups*PickW-1:0] sel_group_s1;
  integer leaf;
  integer g;
  integer g1;

  always @(*) begin
    for (leaf = 0; leaf < HB_NUM_STREAMS; leaf = leaf + 1) begin
      sel_leaf[leaf*PickW+:PickW] = {
        sched_cand[leaf], leaf[HB_STREAM_W-1:0], sched_head_deadline[leaf*HB_TIME_W+:HB_TIME_W]
      };
    end
    for (g = 0; g < Groups; g = g + 1) begin
      sel_pair_lo = pick_earlier(sel_leaf[(GroupSize*g)*PickW+:PickW],
                                 sel_leaf[(GroupSize*g+1)*PickW+:PickW]);
      sel_pair_hi = pick_earlier(sel_leaf[(GroupSize*g+2)*PickW+:PickW],
                                 sel_leaf[(GroupSize*g+3)*PickW+:PickW]);
      sel_group[g*PickW+:PickW] = pick_earlier(sel_pair_lo, sel_pair_hi);
      sel_group_valid[g] = sel_group[g*PickW+PickValidBit];
      sel_group_stream[g*HB_STREAM_W+:HB_STREAM_W] = sel_group[g*PickW+PickStreamLsb+:HB_STREAM_W];
      sel_group_deadline[g*HB_TIME_W+:HB_TIME_W] = sel_group[g*PickW+:HB_TIME_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_s1 <= {Groups{1'b0}};
    end else begin
      sel_valid_s1 <= sel_group_valid;
    end
  end

  always @(posedge clk) begin
    sel_stream_s1   <= sel_group_stream;
    sel_deadline_s1 <= sel_group_deadline;
  end

  // Tournament, stage 2: the four group winners
  always @(*) begin
    for (g1 = 0; g1 < Groups; g1 = g1 + 1) begin
      sel_group_s1[g1*PickW+:PickW] = {
        sel_valid_s1[g1],
        sel_stream_s1[g1*HB_STREAM_W+:HB_STREAM_W],
        sel_deadline_s1[g1*HB_TIME_W+:HB_TIME_W]
      };
    end
    sel_top_lo = pick_earlier(sel_group_s1[0+:PickW], sel_group_s1[PickW+:PickW]);
    sel_top_hi = pick_earlier(sel_group_s1[2*PickW+:PickW], sel_group_s1[3*PickW+:PickW]);
    sel_final  = pick_earlier(sel_top_lo, sel_top_hi);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_s2  <= 1'b0;
      sel_stream_s2 <= {HB_STREAM_W{1'b0}};
    end else begin
      sel_valid_s2  <= sel_final[PickValidBit];
      sel_stream_s2 <= sel_final[PickStreamLsb+:HB_STREAM_W];
    end
  end

  // The pick reflects the candidates of two cycles ago. A stream that became a
  // candidate since then may have an earlier deadline, so the offer waits until
  // the tournament has seen it. Candidates that drop out are caught by
  // checking the picked stream against its current state.
  reg [HB_NUM_STREAMS-1:0] sel_cand_q;
  reg sel_cand_new_q;
  wire sel_cand_new = |(sched_cand & ~sel_cand_q);
  wire sel_current = !sel_cand_new && !sel_cand_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_cand_q     <= {HB_NUM_STREAMS{1'b0}};
      sel_cand_new_q <= 1'b0;
    end else begin
      sel_cand_q     <= sched_cand;
      sel_cand_new_q <= sel_cand_new;
    end
  end

  // Dispatch offer. An offer is made only while the context manager is idle,
  // so it is taken in the next cycle.
  genvar e;
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_free
      assign eng_free[e] = !eng_reserved[e] &&
          (eng_state[e*HB_ESTATE_W+:HB_ESTATE_W] == HB_ESTATE_IDLE);
    end
  endgenerate

  assign offer_engine_next = eng_free[0] ? 2'd0 : eng_free[1] ? 2'd1 : eng_free[2] ? 2'd2 : 2'd3;
  assign offer_fire = sel_valid_s2 && sel_current && sched_cand[sel_stream_s2] && (|eng_free) &&
      disp_ready && !offer_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid  <= 1'b0;
      offer_stream <= {HB_STREAM_W{1'b0}};
      offer_engine <= {HB_ENGINE_W{1'b0}};
      offer_wseq   <= {HB_WSEQ_W{1'b0}};
      offer_erase  <= {HB_ROUNDS{1'b0}};
    end else if (offer_fire) begin
      offer_valid  <= 1'b1;
      offer_stream <= sel_stream_s2;
      offer_engine <= offer_engine_next;
      offer_wseq   <= sched_head_wseq[sel_stream_s2*HB_WSEQ_W+:HB_WSEQ_W];
      offer_erase  <= sched_head_erase[sel_stream_s2*HB_ROUNDS+:HB_ROUNDS];
    end else if (disp_ready) begin
      offer_valid <= 1'b0;
    end
  end

  // engine reservations and abort requests
  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_engine
      reg reserved;
      reg started;
      reg abort_sent;
      reg [HB_STREAM_W-1:0] owner;
      wire [HB_ESTATE_W-1:0] estate = eng_state[e*HB_ESTATE_W+:HB_ESTATE_W];
      wire release_engine = reserved &&
          ((started && (estate == HB_ESTATE_IDLE)) || ctx_load_abort[e]);
      wire abort_now = reserved && (estate == HB_ESTATE_RUNNING) && sched_retire[owner] &&
          !abort_sent;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserved   <= 1'b0;
          started    <= 1'b0;
          abort_sent <= 1'b0;
          owner      <= {HB_STREAM_W{1'b0}};
        end else begin
          if (offer_fire && (offer_engine_next == e)) begin
            reserved   <= 1'b1;
            started    <= 1'b0;
            abort_sent <= 1'b0;
            owner      <= sel_stream_s2;
          end else if (release_engine) begin
            reserved   <= 1'b0;
            started    <= 1'b0;
            abort_sent <= 1'b0;
          end else begin
            if (reserved && (estate != HB_ESTATE_IDLE)) begin
              started <= 1'b1;
            end
            if (abort_now) begin
              abort_sent <= 1'b1;
            end
          end
        end
      end

      assign eng_reserved[e] = reserved;
      assign eng_owner[e*HB_STREAM_W+:HB_STREAM_W] = owner;
      assign eng_abort_now[e] = abort_now;
    end
  endgenerate

  // Status, reference release and iteration counts. The late flag is
  // registered, so it is compared against the time of the cycle in which it
  // is read: a window committed in that cycle is late when the flag is set.
  wire [HB_TIME_W-1:0] sched_now_next = sched_now + 1'b1;

  always @(*) begin
    cnt_iter_next = {HB_NUM_STREAMS{1'b0}};
    for (tick = 0; tick < HB_NUM_ENGINES; tick = tick + 1) begin
      if (eng_iter_tick[tick] && eng_reserved[tick]) begin
        cnt_iter_next[eng_owner[tick*HB_STREAM_W+:HB_STREAM_W]] = 1'b1;
      end
    end
    for (late = 0; late < HB_NUM_STREAMS; late = late + 1) begin
      sched_late_next[late] = sched_has_head[late] &&
          time_before(sched_head_deadline[late*HB_TIME_W+:HB_TIME_W], sched_now_next);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ref_clr_q <= {HB_NUM_STREAMS{1'b0}};
      sched_late_q    <= {HB_NUM_STREAMS{1'b0}};
      cnt_iter_q      <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      sched_ref_clr_q <= sched_pop;
      cnt_iter_q      <= cnt_iter_next;
      sched_late_q    <= sched_late_next;
    end
  end

  assign disp_valid = offer_valid;
  assign disp_stream = offer_stream;
  assign disp_engine = offer_engine;
  assign disp_wseq = offer_wseq;
  assign disp_erase = offer_erase;
  // The abort is decoded from the engine state of this cycle, so it never
  // reaches an engine that has just finished.
  assign eng_abort_req = eng_abort_now;
  assign stream_active = sched_in_flight;
  assign stream_late = sched_late_q;
  assign sched_ref_clr = sched_ref_clr_q;
  assign cnt_iter_inc = cnt_iter_q;

  // Reserved until preemption, truncation and resume are built
  assign disp_resume = 1'b0;
  assign eng_stop_req = {HB_NUM_ENGINES{1'b0}};
  assign eng_trunc_req = {HB_NUM_ENGINES{1'b0}};
  assign cnt_preempt_inc = {HB_NUM_STREAMS{1'b0}};

endmodule
