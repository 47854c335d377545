// Schedule cache of the edge memory and the variable-phase issue sequencer.
// Every class copy has its own slot of four macros, written only by the code
// tables' broadcast, and a phase reads the slot of the window's copy. Rows 0
// and 1 of that slot are prefetched into flops while no phase runs, so a phase
// issues row 0 in its start cycle and reads rows 2 to 35 from the macros two
// cycles ahead of their issue. Without a valid prefetch (right after the copy
// id changes) the phase reads every row itself and issues two cycles late.
module hb_emem_sched (
    input wire clk,
    input wire rst_n,

    input wire       phase_start,
    input wire [1:0] phase_kind,

    // slot of the window's copy
    input wire [2:0] sched_slot,

    // broadcast writes of schedule words
    input wire        sc_wr_valid,
    input wire [ 2:0] sc_wr_copy,
    input wire [ 5:0] sc_wr_row,
    input wire [ 1:0] sc_wr_word,
    input wire [63:0] sc_wr_data,

    // issued row
    output wire         emem_issue_valid,
    output wire [  5:0] emem_issue_b,
    output wire         emem_issue_init,
    output wire         emem_issue_last,
    output wire [239:0] emem_issue_row,
    output wire [ 31:0] emem_issue_meas
);
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RowW = HB_SCHED_TYPE_LSB + HB_POSITIONS * HB_TYPE_W;
  localparam integer RamWords = 64;
  localparam integer RamAddrW = 6;
  localparam integer MeasAddrLsb = HB_MEAS_LANES * HB_LANE_W;
  localparam [HB_VCYC_W-1:0] SecondRow = 1;
  localparam [HB_VCYC_W-1:0] LastRow = HB_VAR_CYCLES[HB_VCYC_W-1:0] - 1'b1;
  localparam [HB_VCYC_W-1:0] FirstFetchedRow = 2;
  localparam [HB_LANE_W-1:0] LaneStep = HB_MEAS_LANES[HB_LANE_W-1:0];
  localparam [HB_LANE_W-1:0] LaneCount = HB_CHECK_LANES[HB_LANE_W-1:0];
  localparam [HB_LANE_W-1:0] LastLane = LaneCount - 1'b1;

  // phase fetch
  reg emem_fetch_run;
  reg [HB_VCYC_W-1:0] emem_fetch_row;
  reg emem_prefetch_have0;
  reg emem_prefetch_have1;
  reg [HB_COPY_W-1:0] emem_prefetch_slot;

  // The prefetched rows belong to one slot. A change of the window's copy id
  // or a broadcast write into that slot drops them, and any prefetch read
  // still in flight, because that read may return the word before the write.
  wire emem_prefetch_drop = (sched_slot != emem_prefetch_slot) ||
      (sc_wr_valid && sc_wr_copy == emem_prefetch_slot);
  wire emem_prefetch_valid = emem_prefetch_have0 && emem_prefetch_have1 && !emem_prefetch_drop;

  wire emem_var_start = phase_start && (phase_kind == HB_PHASE_INIT || phase_kind == HB_PHASE_VAR);
  wire emem_start_early = emem_var_start && emem_prefetch_valid;
  wire emem_fetch_rd = emem_var_start || emem_fetch_run;
  wire [HB_VCYC_W-1:0] emem_fetch_row_s0 = emem_var_start ?
      (emem_prefetch_valid ? FirstFetchedRow : {HB_VCYC_W{1'b0}}) : emem_fetch_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_fetch_run <= 1'b0;
      emem_fetch_row <= {HB_VCYC_W{1'b0}};
    end else if (emem_fetch_rd) begin
      emem_fetch_run <= (emem_fetch_row_s0 != LastRow);
      emem_fetch_row <= emem_fetch_row_s0 + 1'b1;
    end
  end

  // prefetch of rows 0 and 1
  reg emem_prefetch_s1;
  reg emem_prefetch_s2;
  reg emem_fetch_s1;
  reg emem_fetch_s2;
  reg [HB_VCYC_W-1:0] emem_row_s1;
  reg [HB_VCYC_W-1:0] emem_row_s2;
  reg [HB_COPY_W-1:0] emem_slot_s1;
  reg [HB_COPY_W-1:0] emem_slot_s2;

  wire emem_row0_pending = (emem_prefetch_s1 && emem_row_s1 == 0) ||
      (emem_prefetch_s2 && emem_row_s2 == 0);
  wire emem_row1_pending = (emem_prefetch_s1 && emem_row_s1 == 1) ||
      (emem_prefetch_s2 && emem_row_s2 == 1);
  wire emem_need_row0 = !emem_prefetch_have0 && !emem_row0_pending;
  wire emem_need_row1 = !emem_prefetch_have1 && !emem_row1_pending;
  wire emem_prefetch_rd = !emem_prefetch_drop && !emem_fetch_rd &&
      (emem_need_row0 || emem_need_row1);
  wire [HB_VCYC_W-1:0] emem_prefetch_row_s0 = emem_need_row0 ? {HB_VCYC_W{1'b0}} : SecondRow;

  // cache slots
  wire emem_sched_rd = emem_fetch_rd || emem_prefetch_rd;
  wire [HB_VCYC_W-1:0] emem_rd_row_s0 = emem_fetch_rd ? emem_fetch_row_s0 : emem_prefetch_row_s0;

  // Each slot's macro outputs go to their own flops, and the slot select
  // follows them. The reserved top bits of a row are stored but never read.
  wire [RowW*HB_SC_SLOTS-1:0] emem_slot_data_s2;

  genvar slot;
  genvar word;
  generate
    for (slot = 0; slot < HB_SC_SLOTS; slot = slot + 1) begin : g_slot
      wire slot_wr = sc_wr_valid && (sc_wr_copy == slot);
      wire slot_rd = emem_sched_rd && (sched_slot == slot);
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HB_SCHED_ROW_W-1:0] slot_dout;
      /* verilator lint_on UNUSEDSIGNAL */

      for (word = 0; word < HB_SCHED_WORDS; word = word + 1) begin : g_word
        wire word_wr = slot_wr && (sc_wr_word == word);
        wire [HB_VCYC_W-1:0] word_row = word_wr ? sc_wr_row : emem_rd_row_s0;

        hb_ram_1p #(
            .WORDS (RamWords),
            .WIDTH (HB_WORD_W),
            .ADDR_W(RamAddrW)
        ) u_sched (
            .clk      (clk),
            .ram_en   (word_wr || slot_rd),
            .ram_we   (word_wr),
            .ram_addr (word_row),
            .ram_wdata(sc_wr_data),
            .ram_bmask({HB_WORD_W{1'b1}}),
            .ram_rdata(slot_dout[HB_WORD_W*word+:HB_WORD_W])
        );
      end

      reg [RowW-1:0] slot_data_s2;

      always @(posedge clk) begin
        slot_data_s2 <= slot_dout[RowW-1:0];
      end

      assign emem_slot_data_s2[RowW*slot+:RowW] = slot_data_s2;
    end
  endgenerate

  // read tags and row select
  wire [RowW-1:0] emem_row_data_s2 = emem_slot_data_s2[RowW*emem_slot_s2+:RowW];
  reg  [RowW-1:0] emem_prefetch_row0;
  reg  [RowW-1:0] emem_prefetch_row1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_fetch_s1 <= 1'b0;
      emem_fetch_s2 <= 1'b0;
      emem_prefetch_s1 <= 1'b0;
      emem_prefetch_s2 <= 1'b0;
      emem_row_s1 <= {HB_VCYC_W{1'b0}};
      emem_row_s2 <= {HB_VCYC_W{1'b0}};
      emem_slot_s1 <= {HB_COPY_W{1'b0}};
      emem_slot_s2 <= {HB_COPY_W{1'b0}};
    end else begin
      emem_fetch_s1 <= emem_fetch_rd;
      emem_fetch_s2 <= emem_fetch_s1;
      emem_prefetch_s1 <= emem_prefetch_rd;
      emem_prefetch_s2 <= emem_prefetch_s1 && !emem_prefetch_drop;
      emem_row_s1 <= emem_rd_row_s0;
      emem_row_s2 <= emem_row_s1;
      emem_slot_s1 <= sched_slot;
      emem_slot_s2 <= emem_slot_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_prefetch_have0 <= 1'b0;
      emem_prefetch_have1 <= 1'b0;
      emem_prefetch_slot  <= {HB_COPY_W{1'b0}};
    end else begin
      emem_prefetch_slot <= sched_slot;
      if (emem_prefetch_drop) begin
        emem_prefetch_have0 <= 1'b0;
        emem_prefetch_have1 <= 1'b0;
      end else if (emem_prefetch_s2) begin
        if (emem_row_s2 == 0) begin
          emem_prefetch_have0 <= 1'b1;
        end
        if (emem_row_s2 == 1) begin
          emem_prefetch_have1 <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (emem_prefetch_s2 && emem_row_s2 == 0) begin
      emem_prefetch_row0 <= emem_row_data_s2;
    end
    if (emem_prefetch_s2 && emem_row_s2 == 1) begin
      emem_prefetch_row1 <= emem_row_data_s2;
    end
  end

  // issue
  reg emem_issue_second;
  reg emem_init_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_issue_second <= 1'b0;
      emem_init_phase   <= 1'b0;
    end else begin
      emem_issue_second <= emem_start_early;
      if (emem_var_start) begin
        emem_init_phase <= (phase_kind == HB_PHASE_INIT);
      end
    end
  end

  assign emem_issue_valid = emem_start_early || emem_issue_second || emem_fetch_s2;
  assign emem_issue_b = emem_start_early ? {HB_VCYC_W{1'b0}} :
      emem_issue_second ? SecondRow : emem_row_s2;
  assign emem_issue_row = emem_start_early ? emem_prefetch_row0 :
      emem_issue_second ? emem_prefetch_row1 : emem_row_data_s2;
  assign emem_issue_init = emem_start_early ? (phase_kind == HB_PHASE_INIT) : emem_init_phase;
  assign emem_issue_last = emem_issue_valid && (emem_issue_b == LastRow);

  // Measurement lane l in cycle b serves check c = 4b + l. We step the lane
  // and address of c = 4b by 4 checks per issue instead of dividing by 6.
  reg [HB_LANE_W-1:0] emem_meas_lane_next;
  reg [HB_ADDR_W-1:0] emem_meas_addr_next;

  wire emem_first_issue = (emem_issue_b == 0);
  wire [HB_LANE_W-1:0] emem_meas_lane_base =
      emem_first_issue ? {HB_LANE_W{1'b0}} : emem_meas_lane_next;
  wire [HB_ADDR_W-1:0] emem_meas_addr_base =
      emem_first_issue ? {HB_ADDR_W{1'b0}} : emem_meas_addr_next;
  wire [HB_LANE_W:0] emem_meas_lane_sum = {1'b0, emem_meas_lane_base} + {1'b0, LaneStep};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emem_meas_lane_next <= {HB_LANE_W{1'b0}};
      emem_meas_addr_next <= {HB_ADDR_W{1'b0}};
    end else if (emem_issue_valid) begin
      if (emem_meas_lane_sum > {1'b0, LastLane}) begin
        emem_meas_lane_next <= emem_meas_lane_sum[HB_LANE_W-1:0] - LaneCount;
        emem_meas_addr_next <= emem_meas_addr_base + 1'b1;
      end else begin
        emem_meas_lane_next <= emem_meas_lane_sum[HB_LANE_W-1:0];
        emem_meas_addr_next <= emem_meas_addr_base;
      end
    end
  end

  genvar meas;
  generate
    for (meas = 0; meas < HB_MEAS_LANES; meas = meas + 1) begin : g_meas
      wire [HB_LANE_W-1:0] lane_sum = emem_meas_lane_base + meas;
      wire wrap = (lane_sum > LastLane);

      assign emem_issue_meas[HB_LANE_W*meas+:HB_LANE_W] = wrap ? lane_sum - LaneCount : lane_sum;
      assign emem_issue_meas[MeasAddrLsb+HB_ADDR_W*meas+:HB_ADDR_W] = emem_meas_addr_base + wrap;
    end
  endgenerate

endmodule
