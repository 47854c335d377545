// Load sequencer of one engine. A new window gets its events (read from the
// ring and transposed, carry folded into round 0), WIN0, WIN1 and the three
// class words through the engine's 64-bit port, then a start pulse. A soft
// window also gets its three soft prior words there and its 8 code rounds
// through the wide port. A restore also reads the context from the banks,
// writes the marginal and decision rows through the wide port and the relay
// state words through the 64-bit port, and ends with a resume pulse. Every
// step runs as soon as its data is in, so the ring, the code ring, the code
// tables and the banks are all busy at once.
module hb_ctx_seq (
    input wire clk,
    input wire rst_n,

    // dispatch to this engine
    input  wire        seq_take,
    input  wire        seq_take_resume,
    input  wire [ 3:0] seq_take_stream,
    input  wire [ 7:0] seq_take_epoch,
    input  wire [15:0] seq_take_wseq,
    input  wire [63:0] seq_take_win0,
    input  wire [31:0] seq_take_seed,
    input  wire        seq_take_soft,
    output wire        seq_busy,

    // abort requests and engine status
    input wire seq_abort_req,
    input wire seq_gone,
    input wire seq_eng_idle,
    input wire seq_eng_release,
    input wire seq_port_open,
    input wire seq_row_open,

    // ring reads
    output wire         seq_rd_valid,
    output wire [  3:0] seq_rd_slot,
    output wire [  1:0] seq_rd_word,
    input  wire         seq_rd_ready,
    input  wire         seq_rsp_valid,
    input  wire [ 63:0] seq_rsp_data,
    input  wire         seq_rsp_tag_err,
    input  wire [143:0] seq_carry,

    // code ring reads
    output wire         seq_code_rd_valid,
    output wire [  3:0] seq_code_rd_slot,
    input  wire         seq_code_rd_ready,
    input  wire         seq_code_rsp_valid,
    input  wire [575:0] seq_code_rsp_data,
    input  wire         seq_code_rsp_tag_err,

    // class words
    output wire        seq_tab_valid,
    output wire [ 2:0] seq_tab_copy,
    output wire [ 7:0] seq_tab_word,
    input  wire        seq_tab_ready,
    input  wire        seq_tab_rsp_valid,
    input  wire [63:0] seq_tab_rsp_data,
    input  wire        seq_tab_rsp_tag_err,

    // context banks
    output wire         seq_bid_valid,
    output wire [ 11:0] seq_bid_mask,
    input  wire         seq_grant,
    input  wire         seq_grant_ok,
    output wire         seq_exe_valid,
    output wire [ 11:0] seq_exe_mask,
    output wire [  5:0] seq_exe_offset,
    input  wire [767:0] mem_rdata,

    // engine ports
    output wire         seq_wr_valid,
    output wire [ 10:0] seq_wr_addr,
    output wire [ 63:0] seq_wr_data,
    output wire         seq_cx_wr_valid,
    output wire [  7:0] seq_cx_wr_row,
    output wire [767:0] seq_cx_wr_data,
    output wire         seq_start,
    output wire         seq_resume,

    // window in the engine
    output wire [63:0] seq_rec_win0,
    output wire [31:0] seq_rec_seed,
    output wire        seq_leglen_load,
    output wire [ 6:0] seq_leglen_next,

    // owner record release and outcome
    output wire        seq_own_clr,
    output wire        seq_rep_valid,
    output wire        seq_rep_err,
    output wire [15:0] seq_rep_detail,
    input  wire        seq_rep_ack,

    // window and state
    output wire [3:0] seq_stream,
    output wire [7:0] seq_epoch,
    output wire       seq_restore,
    output wire       seq_quiet,
    output wire       seq_error,
    output wire [2:0] seq_dec_count,
    output wire       seq_dec_arrive
);
  `include "hb_defs.vh"

  localparam integer MiscW = 4;
  localparam integer SynW = 5;
  localparam integer TabW = 3;
  localparam integer SoftW = 2;
  localparam integer SynWords = HB_SYN_WORDS * HB_ROUNDS;
  localparam integer ClassWords = 3;
  localparam integer TableWords = ClassWords + HB_SOFT_WORDS;
  localparam [SynW-1:0] SynTotal = SynWords[SynW-1:0];
  localparam [TabW-1:0] TabHard = ClassWords[TabW-1:0];
  localparam [TabW-1:0] TabSoft = TableWords[TabW-1:0];
  localparam [SoftW-1:0] SoftTotal = HB_SOFT_WORDS[SoftW-1:0];
  localparam [7:0] ClassWordFirst = HB_CTAB_CLS_WORD[7:0];

  // Window words go out in this order, with the four relay state words of a
  // restore last. The syndrome words fill the other cycles.
  localparam [MiscW-1:0] MiscWin0 = 4'd0;
  localparam [MiscW-1:0] MiscWin1 = 4'd1;
  localparam [MiscW-1:0] MiscCls0 = 4'd2;
  localparam [MiscW-1:0] MiscCls1 = 4'd3;
  localparam [MiscW-1:0] MiscCls2 = 4'd4;
  localparam [MiscW-1:0] MiscNew = 4'd5;
  localparam [MiscW-1:0] MiscRestore = 4'd9;

  // sequencer states
  localparam integer StateW = 2;
  localparam [StateW-1:0] SqIdle = 2'd0;
  localparam [StateW-1:0] SqRun = 2'd1;
  localparam [StateW-1:0] SqDrain = 2'd2;
  localparam [StateW-1:0] SqReport = 2'd3;

  reg [StateW-1:0] sq_state;
  reg sq_restore;
  reg sq_soft;
  reg [HB_STREAM_W-1:0] sq_stream;
  reg [HB_EPOCH_W-1:0] sq_epoch;
  reg [HB_WSEQ_W-1:0] sq_wseq;
  reg [HB_WORD_W-1:0] sq_win0;
  reg [HB_SEED_W-1:0] sq_seed;
  reg sq_win_valid;
  reg sq_error;
  reg sq_quiet;
  wire sq_stop;
  wire [HB_COPY_W-1:0] sq_copy = sq_win0[HB_WIN0_COPY_LSB+:HB_COPY_W];

  assign sq_stop = sq_error || sq_quiet;

  // events
  wire ev_drained;
  wire ev_tag_err;
  wire ev_syn_ready;
  wire [HB_SYN_BITS_W-1:0] ev_syn_bits;
  reg [SynW-1:0] syn_ptr;

  hb_ctx_events u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .ev_start      (seq_take),
      .ev_halt       (sq_stop),
      .ev_wseq_low   (sq_wseq[1:0]),
      .ev_rd_valid   (seq_rd_valid),
      .ev_rd_slot    (seq_rd_slot),
      .ev_rd_word    (seq_rd_word),
      .ev_rd_ready   (seq_rd_ready),
      .ev_rsp_valid  (seq_rsp_valid),
      .ev_rsp_data   (seq_rsp_data),
      .ev_rsp_tag_err(seq_rsp_tag_err),
      .ev_carry      (seq_carry),
      .ev_syn_index  (syn_ptr),
      .ev_syn_ready  (ev_syn_ready),
      .ev_syn_bits   (ev_syn_bits),
      .ev_drained    (ev_drained),
      .ev_tag_err    (ev_tag_err)
  );

  // codes of a soft window
  wire code_row_valid;
  wire [HB_ECX_ROW_W-1:0] code_row;
  wire [HB_CODE_ROW_W-1:0] code_row_data;
  wire code_row_take;
  wire code_done;
  wire code_drained;
  wire code_tag_err;

  hb_ctx_codes u_codes (
      .clk           (clk),
      .rst_n         (rst_n),
      .cd_start      (seq_take),
      .cd_start_soft (seq_take_soft),
      .cd_halt       (sq_stop),
      .cd_throttle   (sq_restore),
      .cd_wseq_low   (sq_wseq[1:0]),
      .cd_rd_valid   (seq_code_rd_valid),
      .cd_rd_slot    (seq_code_rd_slot),
      .cd_rd_ready   (seq_code_rd_ready),
      .cd_rsp_valid  (seq_code_rsp_valid),
      .cd_rsp_data   (seq_code_rsp_data),
      .cd_rsp_tag_err(seq_code_rsp_tag_err),
      .cd_row_valid  (code_row_valid),
      .cd_row        (code_row),
      .cd_row_data   (code_row_data),
      .cd_row_take   (code_row_take),
      .cd_done       (code_done),
      .cd_drained    (code_drained),
      .cd_tag_err    (code_tag_err)
  );

  // class words, then the soft prior words of a soft window
  reg tab_valid_q;
  reg [TabW-1:0] tab_issued;
  reg [TabW-1:0] tab_received;
  reg [HB_WORD_W-1:0] cls_word[0:TableWords-1];
  wire [TabW-1:0] tab_total = sq_soft ? TabSoft : TabHard;
  wire tab_fire = tab_valid_q && seq_tab_ready;
  wire tab_drained = !tab_valid_q && (tab_received == tab_issued);
  wire tab_go = (sq_state == SqRun) && sq_win_valid && !sq_stop && !tab_valid_q &&
      (tab_issued == {TabW{1'b0}});
  integer cls;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q  <= 1'b0;
      tab_issued   <= {TabW{1'b0}};
      tab_received <= {TabW{1'b0}};
    end else if (seq_take) begin
      tab_valid_q  <= 1'b0;
      tab_issued   <= {TabW{1'b0}};
      tab_received <= {TabW{1'b0}};
    end else begin
      // A request already offered stays valid until it is taken.
      if (tab_go) begin
        tab_valid_q <= 1'b1;
      end else if (tab_fire) begin
        tab_valid_q <= ((tab_issued + 1'b1) != tab_total) && !sq_stop;
      end
      if (tab_fire) begin
        tab_issued <= tab_issued + 1'b1;
      end
      if (seq_tab_rsp_valid) begin
        tab_received <= tab_received + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (cls = 0; cls < TableWords; cls = cls + 1) begin
      if (seq_tab_rsp_valid && (tab_received == cls[TabW-1:0])) begin
        cls_word[cls] <= seq_tab_rsp_data;
      end
    end
  end

  // context reads of a restore
  wire rec_load;
  wire rec_in;
  wire [HB_EA_STATE_WORDS*HB_WORD_W-1:0] rec_state;
  wire bank_reads_done;
  wire rows_in;
  wire pipe_empty;
  wire ctx_bad;
  wire rs_cx_valid;
  wire [HB_ECX_ROW_W-1:0] rs_cx_row;
  wire [HB_ECX_DATA_W-1:0] rs_cx_data;

  hb_ctx_restore u_restore (
      .clk           (clk),
      .rst_n         (rst_n),
      .rs_start      (seq_take),
      .rs_active     ((sq_state == SqRun) && sq_restore && seq_eng_idle && !sq_stop),
      .rs_stream     (sq_stream),
      .rs_epoch      (sq_epoch),
      .rs_bid_valid  (seq_bid_valid),
      .rs_bid_mask   (seq_bid_mask),
      .rs_grant      (seq_grant),
      .rs_grant_ok   (seq_grant_ok),
      .rs_exe_valid  (seq_exe_valid),
      .rs_exe_mask   (seq_exe_mask),
      .rs_exe_offset (seq_exe_offset),
      .mem_rdata     (mem_rdata),
      .rs_cx_wr_valid(rs_cx_valid),
      .rs_cx_wr_row  (rs_cx_row),
      .rs_cx_wr_data (rs_cx_data),
      .rs_rec_load   (rec_load),
      .rs_rec_in     (rec_in),
      .rs_rec_state  (rec_state),
      .rs_reads_done (bank_reads_done),
      .rs_rows_done  (rows_in),
      .rs_pipe_empty (pipe_empty),
      .rs_bad        (ctx_bad),
      .rs_dec_count  (seq_dec_count),
      .rs_dec_arrive (seq_dec_arrive)
  );

  // window words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_restore   <= 1'b0;
      sq_soft      <= 1'b0;
      sq_stream    <= {HB_STREAM_W{1'b0}};
      sq_epoch     <= {HB_EPOCH_W{1'b0}};
      sq_wseq      <= {HB_WSEQ_W{1'b0}};
      sq_win0      <= {HB_WORD_W{1'b0}};
      sq_seed      <= {HB_SEED_W{1'b0}};
      sq_win_valid <= 1'b0;
    end else if (seq_take) begin
      sq_restore   <= seq_take_resume;
      sq_soft      <= seq_take_soft;
      sq_stream    <= seq_take_stream;
      sq_epoch     <= seq_take_epoch;
      sq_wseq      <= seq_take_wseq;
      sq_win0      <= seq_take_win0;
      sq_seed      <= seq_take_seed;
      sq_win_valid <= !seq_take_resume;
    end else if (rec_load) begin
      sq_win0      <= mem_rdata[HB_CTX_REC_WIN0*HB_WORD_W+:HB_WORD_W];
      sq_seed      <= mem_rdata[HB_CTX_REC_WIN1*HB_WORD_W+:HB_SEED_W];
      sq_win_valid <= 1'b1;
    end
  end

  // 64-bit engine writes
  reg [MiscW-1:0] misc_ptr;
  reg [SoftW-1:0] soft_ptr;
  reg wr_valid_q;
  reg [HB_EACC_ADDR_W-1:0] wr_addr_q;
  reg [HB_WORD_W-1:0] wr_data_q;
  reg misc_ready;
  reg [HB_EACC_ADDR_W-1:0] misc_addr;
  reg [HB_WORD_W-1:0] misc_data;
  wire [MiscW-1:0] misc_total = sq_restore ? MiscRestore : MiscNew;
  // state word misc_ptr - 5, with misc_ptr from 5 to 8
  wire [1:0] state_index = misc_ptr[1:0] - 2'd1;
  wire write_open = (sq_state == SqRun) && !sq_stop && seq_port_open;
  wire [SoftW-1:0] soft_total = sq_soft ? SoftTotal : {SoftW{1'b0}};
  wire [TabW-1:0] soft_index = TabHard + {{(TabW - SoftW) {1'b0}}, soft_ptr};
  wire misc_write = write_open && (misc_ptr != misc_total) && misc_ready;
  wire soft_write = write_open && !misc_write && (soft_ptr != soft_total) &&
      (tab_received > soft_index);
  wire syn_write = write_open && !misc_write && !soft_write && (syn_ptr != SynTotal) &&
      ev_syn_ready;

  always @(*) begin
    misc_addr  = HB_EA_WIN0;
    misc_data  = sq_win0;
    misc_ready = sq_win_valid;
    case (misc_ptr)
      MiscWin0: ;
      MiscWin1: begin
        misc_addr = HB_EA_WIN1;
        misc_data = {{(HB_WORD_W - HB_SEED_W) {1'b0}}, sq_seed};
      end
      MiscCls0: begin
        misc_addr  = HB_EA_CLS0;
        misc_data  = cls_word[0];
        misc_ready = tab_received > 3'd0;
      end
      MiscCls1: begin
        misc_addr  = HB_EA_CLS1;
        misc_data  = cls_word[1];
        misc_ready = tab_received > 3'd1;
      end
      MiscCls2: begin
        misc_addr  = HB_EA_CLS2;
        misc_data  = cls_word[2];
        misc_ready = tab_received > 3'd2;
      end
      default: begin
        misc_addr  = HB_EA_STATE + {{(HB_EACC_ADDR_W - MiscW) {1'b0}}, misc_ptr - MiscNew};
        misc_data  = rec_state[state_index*HB_WORD_W+:HB_WORD_W];
        misc_ready = rec_in && seq_eng_idle;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_ptr   <= {MiscW{1'b0}};
      soft_ptr   <= {SoftW{1'b0}};
      syn_ptr    <= {SynW{1'b0}};
      wr_valid_q <= 1'b0;
      wr_addr_q  <= {HB_EACC_ADDR_W{1'b0}};
      wr_data_q  <= {HB_WORD_W{1'b0}};
    end else begin
      if (seq_take) begin
        misc_ptr <= {MiscW{1'b0}};
        soft_ptr <= {SoftW{1'b0}};
        syn_ptr  <= {SynW{1'b0}};
      end else if (misc_write) begin
        misc_ptr <= misc_ptr + 1'b1;
      end else if (soft_write) begin
        soft_ptr <= soft_ptr + 1'b1;
      end else if (syn_write) begin
        syn_ptr <= syn_ptr + 1'b1;
      end
      wr_valid_q <= misc_write || soft_write || syn_write;
      if (misc_write) begin
        wr_addr_q <= misc_addr;
        wr_data_q <= misc_data;
      end else if (soft_write) begin
        wr_addr_q <= HB_EA_SOFT0 + {{(HB_EACC_ADDR_W - SoftW) {1'b0}}, soft_ptr};
        wr_data_q <= cls_word[soft_index];
      end else begin
        wr_addr_q <= HB_EA_SYN + {{(HB_EACC_ADDR_W - SynW) {1'b0}}, syn_ptr};
        wr_data_q <= {{(HB_WORD_W - HB_SYN_BITS_W) {1'b0}}, ev_syn_bits};
      end
    end
  end

  // sequence
  wire writes_done = (misc_ptr == misc_total) && (soft_ptr == soft_total) && (syn_ptr == SynTotal);
  wire rows_done = (!sq_restore || rows_in) && code_done;
  // A new window beside a save finishes in the cycle of the save's release,
  // so that its start meets the engine's first idle cycle.
  wire finish = (sq_state == SqRun) && !sq_stop && writes_done && rows_done &&
      (seq_eng_idle || seq_eng_release);
  wire load_err = ev_tag_err || code_tag_err || (seq_tab_rsp_valid && seq_tab_rsp_tag_err) ||
      ctx_bad;
  wire drained = ev_drained && code_drained && tab_drained && pipe_empty;

  // A new window leaves at once when the scheduler asks or its stream is
  // gone. A restore leaves only while it still reads the context, because the
  // disable has cleared the owner record. Past that point it completes and
  // the scheduler retires the engine.
  wire quiet_abort = sq_restore ? (seq_gone && !bank_reads_done) : (seq_gone || seq_abort_req);
  reg start_q;
  reg resume_q;
  reg own_clr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state <= SqIdle;
      sq_error <= 1'b0;
      sq_quiet <= 1'b0;
    end else begin
      case (sq_state)
        SqIdle: begin
          sq_error <= 1'b0;
          sq_quiet <= 1'b0;
          if (seq_take) begin
            sq_state <= SqRun;
          end
        end
        SqRun: begin
          // The start wins over an abort that comes in its finish cycle, and
          // the scheduler then truncates the running window instead.
          if (load_err && !sq_quiet) begin
            sq_error <= 1'b1;
            sq_state <= SqDrain;
          end else if (finish) begin
            sq_state <= SqIdle;
          end else if (quiet_abort) begin
            sq_quiet <= 1'b1;
            sq_state <= SqDrain;
          end
        end
        SqDrain: begin
          if (drained) begin
            sq_state <= SqReport;
          end
        end
        default: begin
          if (seq_rep_ack) begin
            sq_state <= SqIdle;
          end
        end
      endcase
    end
  end

  // start or resume
  reg [  HB_WORD_W-1:0] rec_win0;
  reg [  HB_SEED_W-1:0] rec_seed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q    <= 1'b0;
      resume_q   <= 1'b0;
      own_clr_q  <= 1'b0;
      rec_win0   <= {HB_WORD_W{1'b0}};
      rec_seed   <= {HB_SEED_W{1'b0}};
    end else begin
      start_q   <= finish && !sq_restore;
      resume_q  <= finish && sq_restore;
      own_clr_q <= sq_restore && (finish || ((sq_state == SqDrain) && drained));
      if (finish) begin
        rec_win0   <= sq_win0;
        rec_seed   <= sq_seed;
      end
    end
  end

  // outputs
  assign seq_busy = sq_state != SqIdle;

  assign seq_tab_valid = tab_valid_q;
  assign seq_tab_copy = sq_copy;
  assign seq_tab_word = ClassWordFirst + {{(8 - TabW) {1'b0}}, tab_issued};

  assign seq_wr_valid = wr_valid_q;
  assign seq_wr_addr = wr_addr_q;
  assign seq_wr_data = wr_data_q;

  // Code rows take the wide port in the cycles that the restore leaves, while
  // the engine is idle or stopped.
  assign code_row_take = (sq_state == SqRun) && !sq_stop && seq_row_open && !rs_cx_valid;
  assign seq_cx_wr_valid = rs_cx_valid || (code_row_valid && code_row_take);
  assign seq_cx_wr_row = rs_cx_valid ? rs_cx_row : code_row;
  assign seq_cx_wr_data = rs_cx_valid ? rs_cx_data :
      {{(HB_ECX_DATA_W - HB_CODE_ROW_W) {1'b0}}, code_row_data};
  assign seq_start = start_q;
  assign seq_resume = resume_q;

  assign seq_rec_win0 = rec_win0;
  assign seq_rec_seed = rec_seed;

  // The scheduler holds the leg length itself, so that its guard arithmetic
  // starts from a flop of its own block.
  assign seq_leglen_load = finish;
  assign seq_leglen_next = cls_word[0][HB_CLS0_LEGLEN_LSB+:HB_LEGLEN_W];

  assign seq_own_clr = own_clr_q;
  assign seq_rep_valid = sq_state == SqReport;
  assign seq_rep_err = sq_error && !sq_quiet;
  assign seq_rep_detail = sq_wseq;

  assign seq_stream = sq_stream;
  assign seq_epoch = sq_epoch;
  assign seq_restore = sq_restore;
  assign seq_quiet = sq_quiet;
  assign seq_error = sq_error;

endmodule
