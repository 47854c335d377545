// Save channel of the context manager. It takes one stopped engine at a time,
// reads its 580 context words through the access port into a small FIFO and
// writes them to the stream's slot, followed by WIN0, the seed, the result at
// the stop and the tag. Reads are issued only while the FIFO has room for
// every read in flight, because a bank write can wait a cycle for the load
// channel. The engine is released at the end, and the slot is owned from then.
module hb_ctx_save (
    input wire clk,
    input wire rst_n,

    // stream configuration
    input wire [ 15:0] cfg_enabled,
    input wire [ 15:0] cfg_disable_pulse,
    input wire [127:0] cfg_epoch,

    // engines and the windows loaded into them
    input  wire [  7:0] eng_state,
    input  wire [ 95:0] eng_result,
    input  wire [255:0] ld_rec_win0,
    input  wire [127:0] ld_rec_seed,
    output wire [  3:0] ctx_rd_valid,
    output wire [ 10:0] ctx_rd_addr,
    input  wire [  3:0] eng_rd_data_valid,
    input  wire [255:0] eng_rd_data,
    output wire [  3:0] ctx_eng_release,

    // context writes and the owner record
    output wire        svm_req_valid,
    output wire [ 3:0] svm_req_stream,
    output wire [ 9:0] svm_req_word,
    output wire [63:0] svm_req_data,
    input  wire        svm_req_ready,
    input  wire        svm_req_ok,
    output wire        sv_own_set,
    output wire [ 3:0] sv_own_stream,
    output wire [ 7:0] sv_own_epoch,

    // outcome
    output wire        save_done_valid,
    output wire [ 3:0] save_done_stream,
    output wire        sv_drop_valid,
    output wire [ 3:0] sv_drop_stream,
    output wire        sv_err_valid,
    output wire [ 3:0] sv_err_stream,
    output wire [15:0] sv_err_detail,
    output wire [15:0] sv_halt_set,
    output wire        sv_fifo_overrun
);
  `include "hb_defs.vh"

  localparam integer WordW = 10;
  localparam [WordW-1:0] WordBody = HB_CTX_ENG_WORDS[WordW-1:0];
  localparam [WordW-1:0] WordWin0 = HB_CTX_WIN0[WordW-1:0];
  localparam [WordW-1:0] WordWin1 = HB_CTX_WIN1[WordW-1:0];
  localparam [WordW-1:0] WordResult = HB_CTX_RESULT[WordW-1:0];
  localparam [WordW-1:0] WordEnd = HB_CTX_WORDS[WordW-1:0];
  localparam integer TagEpochLsb = 8;

  // read FIFO
  localparam integer FifoDepth = 8;
  localparam integer FifoAddrW = 3;
  localparam integer PendW = 3;

  // engine addresses where the context walk jumps
  localparam integer CycleLastIndex = HB_VAR_CYCLES - 1;
  localparam integer DecLastIndex = 2 * HB_VAR_CYCLES - 1;
  localparam integer MargLastIndex = (HB_POSITIONS - 1) * HB_EA_MARG_LANE_STRIDE + CycleLastIndex;
  localparam [HB_EACC_ADDR_W-1:0] MargLast = HB_EA_MARG + MargLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [HB_EACC_ADDR_W-1:0] SolLast = HB_EA_DEC_SOL + DecLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [HB_EACC_ADDR_W-1:0] UncLast = HB_EA_DEC_UNC + DecLastIndex[HB_EACC_ADDR_W-1:0];
  localparam [5:0] CycleLast = CycleLastIndex[5:0];

  // channel states
  localparam integer StateW = 2;
  localparam [StateW-1:0] SvIdle = 2'd0;
  localparam [StateW-1:0] SvCopy = 2'd1;
  localparam [StateW-1:0] SvDone = 2'd2;
  localparam [StateW-1:0] SvSettle = 2'd3;

  // next engine word of the context walk
  function automatic [HB_EACC_ADDR_W-1:0] walk_next;
    input [HB_EACC_ADDR_W-1:0] addr;
    begin
      if (addr == MargLast) begin
        walk_next = HB_EA_DEC_SOL;
      end else if (addr == SolLast) begin
        walk_next = HB_EA_DEC_UNC;
      end else if (addr == UncLast) begin
        walk_next = HB_EA_STATE;
      end else if ((addr < HB_EA_DEC_SOL) && (addr[5:0] == CycleLast)) begin
        walk_next = {addr[HB_EACC_ADDR_W-1:6] + 1'b1, 6'd0};
      end else begin
        walk_next = addr + 1'b1;
      end
    end
  endfunction

  reg     [        StateW-1:0] sv_state;

  // engine picked, round robin from the one after the last saved
  reg     [   HB_ENGINE_W-1:0] sv_engine;
  reg     [   HB_ENGINE_W-1:0] sv_next_first;
  reg                          pick_valid;
  reg     [   HB_ENGINE_W-1:0] pick_engine;
  reg     [   HB_ENGINE_W-1:0] pick_probe;
  wire    [HB_NUM_ENGINES-1:0] stopped;
  wire    [HB_NUM_ENGINES-1:0] sv_engine_hot;
  integer                      step;
  genvar e;

  // window being saved
  reg  [     HB_WORD_W-1:0] sv_win0;
  reg  [     HB_SEED_W-1:0] sv_seed;
  reg  [   HB_RESULT_W-1:0] sv_result;
  reg                       sv_discard;
  reg                       sv_tag_err;
  wire [   HB_STREAM_W-1:0] sv_stream = sv_win0[HB_WIN0_STREAM_LSB+:HB_STREAM_W];
  wire [    HB_EPOCH_W-1:0] sv_epoch = sv_win0[HB_WIN0_EPOCH_LSB+:HB_EPOCH_W];
  wire [     HB_WSEQ_W-1:0] sv_wseq = sv_win0[HB_WIN0_WSEQ_LSB+:HB_WSEQ_W];
  wire                      sv_stop;
  wire                      sv_gone;

  // engine reads
  reg                       rd_valid_q;
  reg  [HB_EACC_ADDR_W-1:0] rd_addr_q;
  reg  [         WordW-1:0] rd_issued;
  reg  [         PendW-1:0] rd_pending;
  wire                      rd_issue;
  wire                      rd_return;

  // FIFO and bank writes
  wire                      fifo_pop;
  wire [     HB_WORD_W-1:0] fifo_rdata;
  wire                      fifo_empty;
  wire                      fifo_full;
  wire [       FifoAddrW:0] fifo_count;
  reg                       wreq_valid;
  reg  [         WordW-1:0] wreq_word;
  reg  [     HB_WORD_W-1:0] wreq_data;
  reg  [         WordW-1:0] wr_next;
  reg  [     HB_WORD_W-1:0] tail_data;
  wire                      wreq_fire;
  wire                      wreq_free;
  wire                      wreq_load;
  wire                      copy_over;

  // pulses
  reg  [HB_NUM_ENGINES-1:0] release_q;
  reg                       done_q;
  reg                       drop_q;
  reg                       err_q;
  reg                       own_set_q;
  reg  [HB_NUM_STREAMS-1:0] halt_q;

  generate
    for (e = 0; e < HB_NUM_ENGINES; e = e + 1) begin : g_stopped
      assign stopped[e] = eng_state[e*HB_ESTATE_W+:HB_ESTATE_W] == HB_ESTATE_STOPPED;
    end
  endgenerate

  always @(*) begin
    pick_valid  = 1'b0;
    pick_engine = sv_next_first;
    for (step = HB_NUM_ENGINES - 1; step >= 0; step = step - 1) begin
      pick_probe = sv_next_first + step[HB_ENGINE_W-1:0];
      if (stopped[pick_probe]) begin
        pick_valid  = 1'b1;
        pick_engine = pick_probe;
      end
    end
  end

  assign sv_engine_hot = {{(HB_NUM_ENGINES - 1) {1'b0}}, 1'b1} << sv_engine;

  // A save whose stream was disabled, or whose slot is still owned, reads
  // and writes nothing more and only drains what is in flight.
  assign sv_gone = !cfg_enabled[sv_stream] || cfg_disable_pulse[sv_stream] ||
      (cfg_epoch[sv_stream*HB_EPOCH_W+:HB_EPOCH_W] != sv_epoch);
  assign sv_stop = sv_discard || sv_tag_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_state      <= SvIdle;
      sv_engine     <= {HB_ENGINE_W{1'b0}};
      sv_next_first <= {HB_ENGINE_W{1'b0}};
      sv_win0       <= {HB_WORD_W{1'b0}};
      sv_seed       <= {HB_SEED_W{1'b0}};
      sv_result     <= {HB_RESULT_W{1'b0}};
      sv_discard    <= 1'b0;
      sv_tag_err    <= 1'b0;
    end else begin
      case (sv_state)
        SvIdle: begin
          sv_discard <= 1'b0;
          sv_tag_err <= 1'b0;
          if (pick_valid) begin
            sv_state      <= SvCopy;
            sv_engine     <= pick_engine;
            sv_next_first <= pick_engine + 1'b1;
            sv_win0       <= ld_rec_win0[pick_engine*HB_WORD_W+:HB_WORD_W];
            sv_seed       <= ld_rec_seed[pick_engine*HB_SEED_W+:HB_SEED_W];
            sv_result     <= eng_result[pick_engine*HB_RESULT_W+:HB_RESULT_W];
          end
        end
        SvCopy: begin
          if (sv_gone) begin
            sv_discard <= 1'b1;
          end
          if (wreq_fire && !svm_req_ok) begin
            sv_tag_err <= 1'b1;
          end
          if (copy_over) begin
            sv_state <= SvDone;
          end
        end
        SvDone: begin
          sv_state <= SvSettle;
        end
        default: begin
          sv_state <= SvIdle;
        end
      endcase
    end
  end

  // engine reads, issued while the FIFO has room for all of them
  assign rd_issue = (sv_state == SvCopy) && !sv_stop && !sv_gone && (rd_issued != WordBody) &&
      (({1'b0, fifo_count} + {{(FifoAddrW + 2 - PendW) {1'b0}}, rd_pending}) <
       FifoDepth[FifoAddrW+1:0]);
  assign rd_return = eng_rd_data_valid[sv_engine] && (rd_pending != {PendW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_addr_q  <= HB_EA_MARG;
      rd_issued  <= {WordW{1'b0}};
      rd_pending <= {PendW{1'b0}};
    end else begin
      rd_valid_q <= rd_issue;
      if (sv_state == SvIdle) begin
        rd_addr_q <= HB_EA_MARG;
        rd_issued <= {WordW{1'b0}};
      end else if (rd_issue) begin
        rd_issued <= rd_issued + 1'b1;
      end
      if (rd_valid_q) begin
        rd_addr_q <= walk_next(rd_addr_q);
      end
      if (rd_issue && !rd_return) begin
        rd_pending <= rd_pending + 1'b1;
      end else if (rd_return && !rd_issue) begin
        rd_pending <= rd_pending - 1'b1;
      end
    end
  end

  hb_fifo #(
      .WIDTH (HB_WORD_W),
      .DEPTH (FifoDepth),
      .ADDR_W(FifoAddrW)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (rd_return),
      .fifo_wdata(eng_rd_data[sv_engine*HB_WORD_W+:HB_WORD_W]),
      .fifo_pop  (fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_empty(fifo_empty),
      .fifo_full (fifo_full),
      .fifo_count(fifo_count)
  );

  // bank writes: the engine words in order, then the four words of the record
  always @(*) begin
    case (wr_next)
      WordWin0:   tail_data = sv_win0;
      WordWin1:   tail_data = {{(HB_WORD_W - HB_SEED_W) {1'b0}}, sv_seed};
      WordResult: tail_data = {{(HB_WORD_W - HB_RESULT_W) {1'b0}}, sv_result};
      default: begin
        tail_data = {HB_WORD_W{1'b0}};
        tail_data[HB_WIN0_STREAM_LSB+:HB_STREAM_W] = sv_stream;
        tail_data[TagEpochLsb+:HB_EPOCH_W] = sv_epoch;
      end
    endcase
  end

  assign wreq_fire = wreq_valid && svm_req_ready;
  assign wreq_free = !wreq_valid || wreq_fire;
  assign fifo_pop = !fifo_empty && (sv_stop || wreq_free);
  assign wreq_load = wreq_free && !sv_stop && (sv_state == SvCopy) && (wr_next != WordEnd) &&
      ((wr_next < WordBody) ? !fifo_empty : 1'b1);
  assign copy_over = !wreq_valid && fifo_empty && (rd_pending == {PendW{1'b0}}) && !rd_valid_q &&
      (sv_stop || (wr_next == WordEnd));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wreq_valid <= 1'b0;
      wreq_word  <= {WordW{1'b0}};
      wreq_data  <= {HB_WORD_W{1'b0}};
      wr_next    <= {WordW{1'b0}};
    end else begin
      if (sv_state == SvIdle) begin
        wr_next <= {WordW{1'b0}};
      end else if (wreq_load) begin
        wr_next <= wr_next + 1'b1;
      end
      if (wreq_load) begin
        wreq_valid <= 1'b1;
        wreq_word  <= wr_next;
        wreq_data  <= (wr_next < WordBody) ? fifo_rdata : tail_data;
      end else if (wreq_fire) begin
        wreq_valid <= 1'b0;
      end
    end
  end

  // outcome, with the engine released in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= {HB_NUM_ENGINES{1'b0}};
      done_q    <= 1'b0;
      drop_q    <= 1'b0;
      err_q     <= 1'b0;
      own_set_q <= 1'b0;
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
    end else begin
      release_q <= (sv_state == SvDone) ? sv_engine_hot : {HB_NUM_ENGINES{1'b0}};
      done_q    <= (sv_state == SvDone) && !sv_tag_err && !sv_discard && !sv_gone;
      own_set_q <= (sv_state == SvDone) && !sv_tag_err && !sv_discard && !sv_gone;
      drop_q    <= (sv_state == SvDone) && (sv_tag_err || sv_discard || sv_gone);
      err_q     <= (sv_state == SvDone) && sv_tag_err;
      halt_q    <= {HB_NUM_STREAMS{1'b0}};
      if ((sv_state == SvDone) && sv_tag_err) begin
        halt_q[sv_stream] <= 1'b1;
      end
    end
  end

  assign ctx_rd_valid = rd_valid_q ? sv_engine_hot : {HB_NUM_ENGINES{1'b0}};
  assign ctx_rd_addr = rd_addr_q;
  assign ctx_eng_release = release_q;

  assign svm_req_valid = wreq_valid;
  assign svm_req_stream = sv_stream;
  assign svm_req_word = wreq_word;
  assign svm_req_data = wreq_data;
  assign sv_own_set = own_set_q;
  assign sv_own_stream = sv_stream;
  assign sv_own_epoch = sv_epoch;

  assign save_done_valid = done_q;
  assign save_done_stream = sv_stream;
  assign sv_drop_valid = drop_q;
  assign sv_drop_stream = sv_stream;
  assign sv_err_valid = err_q;
  assign sv_err_stream = sv_stream;
  assign sv_err_detail = sv_wseq;
  assign sv_halt_set = halt_q;
  assign sv_fifo_overrun = rd_return && fifo_full && !fifo_pop;

endmodule
