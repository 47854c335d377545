// Engine side of a load. It streams the class words and, unless the engine
// holds the copy, the schedule from the code tables, writes WIN0, WIN1 and the
// transposed event words in the free cycles, and passes the context words of
// a restore through. Once every word is in, the engine is started or resumed
// and the window is recorded for a later save.
module hb_ctx_fill (
    input wire clk,
    input wire rst_n,

    // window and phase from the load channel
    input  wire        fill_go,
    input  wire        fill_go_sched,
    input  wire [ 1:0] fill_go_engine,
    input  wire        fill_busy,
    input  wire        fill_body,
    input  wire        fill_load,
    input  wire        fill_error,
    input  wire        fill_error_now,
    input  wire        fill_restore,
    input  wire        fill_sched,
    input  wire [ 1:0] fill_engine,
    input  wire [ 3:0] fill_stream,
    input  wire [63:0] fill_win0,
    input  wire [31:0] fill_seed,
    input  wire        fill_body_valid,
    input  wire [10:0] fill_body_addr,
    input  wire [63:0] fill_body_data,
    output wire        fill_written,
    output wire        fill_tab_err,
    output wire        fill_tab_drained,

    // code tables and the copies held by the engines
    input  wire [ 7:0] ctab_copy_dirty,
    output wire [ 3:0] fill_held_valid,
    output wire [11:0] fill_held_copy,
    output wire        tab_rd_valid,
    input  wire        tab_rd_ready,
    output wire [ 3:0] tab_rd_stream,
    output wire [ 2:0] tab_rd_copy,
    output wire [ 7:0] tab_rd_word,
    input  wire        tab_rsp_valid,
    input  wire [63:0] tab_rsp_data,
    input  wire        tab_rsp_tag_err,

    // window events
    input  wire [47:0] ev_bits,
    input  wire        ev_complete,
    output wire        ev_shift,

    // engines
    output wire [  3:0] eng_wr_valid,
    output wire [ 10:0] eng_wr_addr,
    output wire [ 63:0] eng_wr_data,
    output wire [  3:0] eng_start,
    output wire [  3:0] eng_resume,
    output wire [ 27:0] ctx_eng_leglen,
    output wire [255:0] ld_rec_win0,
    output wire [127:0] ld_rec_seed
);
  `include "hb_defs.vh"

  localparam integer TabWordW = 8;
  localparam integer TabCountW = 8;
  localparam [TabCountW-1:0] TabTotalShort = 8'd3;
  localparam [TabCountW-1:0] TabTotalFull = 8'd147;
  localparam [TabWordW-1:0] ClassWordFirst = 8'd144;
  localparam [TabWordW-1:0] ClassWordLast = 8'd146;
  localparam [HB_EACC_ADDR_W-1:0] ClassWordsAddr = 11'd3;
  localparam integer LocalCountW = 5;
  localparam [LocalCountW-1:0] LocalWin0 = 0;
  localparam [LocalCountW-1:0] LocalWin1 = 1;
  localparam [LocalCountW-1:0] LocalSynFirst = 2;
  localparam [LocalCountW-1:0] LocalTotal = 5'd26;

  wire [HB_COPY_W-1:0] fill_copy = fill_win0[HB_WIN0_COPY_LSB+:HB_COPY_W];
  wire [HB_NUM_ENGINES-1:0] fill_engine_hot;
  wire fill_written_now;
  wire fill_finish;
  reg fill_dirty;
  reg [HB_LEGLEN_W-1:0] fill_leglen;

  // held schedule per engine
  reg [HB_NUM_ENGINES-1:0] held_valid;
  reg [HB_NUM_ENGINES*HB_COPY_W-1:0] held_copy;
  reg [HB_NUM_ENGINES-1:0] held_dirty;

  // table reads
  reg tab_valid_q;
  reg [TabCountW-1:0] tab_issued;
  reg [TabCountW-1:0] tab_received;
  reg [TabWordW-1:0] tab_word_q;
  wire [TabCountW-1:0] tab_total;
  wire tab_fire;

  // engine write port
  reg tab_wr_s1;
  reg [HB_EACC_ADDR_W-1:0] tab_wr_addr_s1;
  reg [HB_WORD_W-1:0] tab_wr_data_s1;
  reg [LocalCountW-1:0] local_count;
  wire local_win;
  wire local_syn;
  wire wr_local;
  reg [HB_NUM_ENGINES-1:0] wr_valid_q;
  reg [HB_EACC_ADDR_W-1:0] wr_addr_q;
  reg [HB_WORD_W-1:0] wr_data_q;
  reg [HB_EACC_ADDR_W-1:0] wr_addr_next;
  reg [HB_WORD_W-1:0] wr_data_next;

  // per-engine record of the loaded window
  reg [HB_NUM_ENGINES*HB_WORD_W-1:0] rec_win0;
  reg [HB_NUM_ENGINES*HB_SEED_W-1:0] rec_seed;
  reg [HB_NUM_ENGINES*HB_LEGLEN_W-1:0] rec_leglen;
  reg [HB_NUM_ENGINES-1:0] start_q;
  reg [HB_NUM_ENGINES-1:0] resume_q;

  integer engine;

  assign fill_engine_hot = {{(HB_NUM_ENGINES - 1) {1'b0}}, 1'b1} << fill_engine;
  assign tab_total = fill_sched ? TabTotalFull : TabTotalShort;
  assign fill_written_now = (local_count == LocalTotal) && (tab_received == tab_total) &&
      !tab_wr_s1;
  assign fill_finish = fill_load && fill_written_now && !fill_error_now;

  // table reads, class words first
  assign tab_fire = tab_valid_q && tab_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q  <= 1'b0;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= {TabWordW{1'b0}};
    end else if (fill_go) begin
      tab_valid_q  <= 1'b1;
      tab_issued   <= {TabCountW{1'b0}};
      tab_received <= {TabCountW{1'b0}};
      tab_word_q   <= ClassWordFirst;
    end else begin
      if (tab_fire) begin
        tab_issued  <= tab_issued + 1'b1;
        tab_valid_q <= ((tab_issued + 1'b1) != tab_total) && fill_load && !fill_error;
        if (tab_word_q == ClassWordLast) begin
          tab_word_q <= {TabWordW{1'b0}};
        end else begin
          tab_word_q <= tab_word_q + 1'b1;
        end
      end
      if (tab_rsp_valid) begin
        tab_received <= tab_received + 1'b1;
      end
    end
  end

  // leg length from CLS0, the first table word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_leglen <= {HB_LEGLEN_W{1'b0}};
    end else if (tab_rsp_valid && (tab_received == {TabCountW{1'b0}})) begin
      fill_leglen <= tab_rsp_data[HB_CLS0_LEGLEN_LSB+:HB_LEGLEN_W];
    end
  end

  // Table responses are written in the cycle after they arrive and have
  // priority. WIN0, WIN1 and the event words fill the free cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_wr_s1 <= 1'b0;
    end else begin
      tab_wr_s1 <= tab_rsp_valid && fill_load && !tab_rsp_tag_err;
    end
  end

  always @(posedge clk) begin
    if (tab_rsp_valid) begin
      tab_wr_data_s1 <= tab_rsp_data;
      if (tab_received < TabTotalShort) begin
        tab_wr_addr_s1 <= HB_EA_CLS0 + {{(HB_EACC_ADDR_W - TabCountW) {1'b0}}, tab_received};
      end else begin
        tab_wr_addr_s1 <= HB_EA_SCHED + {{(HB_EACC_ADDR_W - TabCountW) {1'b0}}, tab_received} -
            ClassWordsAddr;
      end
    end
  end

  assign local_win = local_count < LocalSynFirst;
  assign local_syn = (local_count != LocalTotal) && !local_win && ev_complete;
  assign wr_local  = fill_load && !tab_wr_s1 && (local_win || local_syn);

  // engine write select
  always @(*) begin
    wr_addr_next = tab_wr_addr_s1;
    wr_data_next = tab_wr_data_s1;
    if (fill_body) begin
      wr_addr_next = fill_body_addr;
      wr_data_next = fill_body_data;
    end else if (!tab_wr_s1) begin
      if (local_count == LocalWin0) begin
        wr_addr_next = HB_EA_WIN0;
        wr_data_next = fill_win0;
      end else if (local_count == LocalWin1) begin
        wr_addr_next = HB_EA_WIN1;
        wr_data_next = {{(HB_WORD_W - HB_SEED_W) {1'b0}}, fill_seed};
      end else begin
        wr_addr_next = HB_EA_SYN + {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, local_count} -
            {{(HB_EACC_ADDR_W - LocalCountW) {1'b0}}, LocalSynFirst};
        wr_data_next = {{(HB_WORD_W - HB_SYN_BITS_W) {1'b0}}, ev_bits};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_count <= {LocalCountW{1'b0}};
      wr_valid_q  <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      if (fill_go) begin
        local_count <= {LocalCountW{1'b0}};
      end else if (wr_local) begin
        local_count <= local_count + 1'b1;
      end
      if ((fill_load && !fill_error && (tab_wr_s1 || wr_local)) || fill_body_valid) begin
        wr_valid_q <= fill_engine_hot;
      end else begin
        wr_valid_q <= {HB_NUM_ENGINES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    wr_addr_q <= wr_addr_next;
    wr_data_q <= wr_data_next;
  end

  // held copies hit by a host write or commit
  always @(*) begin
    for (engine = 0; engine < HB_NUM_ENGINES; engine = engine + 1) begin
      held_dirty[engine] = ctab_copy_dirty[held_copy[engine*HB_COPY_W+:HB_COPY_W]];
    end
  end

  // Held copies. A load that writes the schedule clears the engine's flag
  // until it ends, and a copy written during the load is not trusted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= {HB_NUM_ENGINES{1'b0}};
      held_copy  <= {(HB_NUM_ENGINES * HB_COPY_W) {1'b0}};
      fill_dirty <= 1'b0;
    end else begin
      held_valid <= held_valid & ~held_dirty;
      if (fill_go) begin
        fill_dirty <= 1'b0;
      end else if (fill_busy && ctab_copy_dirty[fill_copy]) begin
        fill_dirty <= 1'b1;
      end
      if (fill_go && fill_go_sched) begin
        held_valid[fill_go_engine] <= 1'b0;
      end
      if (fill_load && fill_written_now && fill_sched && !fill_dirty &&
          !ctab_copy_dirty[fill_copy] && !fill_error_now) begin
        held_valid[fill_engine] <= 1'b1;
        held_copy[fill_engine*HB_COPY_W+:HB_COPY_W] <= fill_copy;
      end
    end
  end

  // record of the window in each engine, taken at start or resume
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_win0   <= {(HB_NUM_ENGINES * HB_WORD_W) {1'b0}};
      rec_seed   <= {(HB_NUM_ENGINES * HB_SEED_W) {1'b0}};
      rec_leglen <= {(HB_NUM_ENGINES * HB_LEGLEN_W) {1'b0}};
    end else if (fill_load && fill_written_now && !fill_error_now) begin
      rec_win0[fill_engine*HB_WORD_W+:HB_WORD_W] <= fill_win0;
      rec_seed[fill_engine*HB_SEED_W+:HB_SEED_W] <= fill_seed;
      rec_leglen[fill_engine*HB_LEGLEN_W+:HB_LEGLEN_W] <= fill_leglen;
    end
  end

  // start or resume once every word is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= {HB_NUM_ENGINES{1'b0}};
      resume_q <= {HB_NUM_ENGINES{1'b0}};
    end else begin
      start_q  <= (fill_finish && !fill_restore) ? fill_engine_hot : {HB_NUM_ENGINES{1'b0}};
      resume_q <= (fill_finish && fill_restore) ? fill_engine_hot : {HB_NUM_ENGINES{1'b0}};
    end
  end

  assign fill_written = fill_written_now;
  assign fill_tab_err = tab_rsp_valid && tab_rsp_tag_err;
  assign fill_tab_drained = !tab_valid_q && (tab_received == tab_issued);
  assign fill_held_valid = held_valid;
  assign fill_held_copy = held_copy;

  assign tab_rd_valid = tab_valid_q;
  assign tab_rd_stream = fill_stream;
  assign tab_rd_copy = fill_copy;
  assign tab_rd_word = tab_word_q;
  assign ev_shift = wr_local && local_syn;

  assign eng_wr_valid = wr_valid_q;
  assign eng_wr_addr = wr_addr_q;
  assign eng_wr_data = wr_data_q;
  assign eng_start = start_q;
  assign eng_resume = resume_q;
  assign ctx_eng_leglen = rec_leglen;
  assign ld_rec_win0 = rec_win0;
  assign ld_rec_seed = rec_seed;

endmodule
