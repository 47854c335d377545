// Commit check pass over the 144 schedule words of one shadow copy.
// For every word we read the shadow copy and then the same word of the four
// active copies, so each row is checked once it is complete and each active
// copy is compared word by word. Reads are issued one per granted cycle and
// come back in order two cycles later in the shared read register.
module hb_ctab_check (
    input wire clk,
    input wire rst_n,

    input  wire       check_start,
    input  wire [2:0] check_shadow_copy,
    input  wire [3:0] check_active_index,
    output wire       check_done,
    output wire       check_bank_conflict,
    output wire       check_out_of_range,
    output wire       check_coverage_bad,
    output wire [3:0] check_differs,

    output wire        check_rd_valid,
    input  wire        check_rd_grant,
    output wire [10:0] check_rd_addr,
    input  wire [63:0] check_rd_data_s2
);
  `include "hb_defs.vh"

  localparam integer READS_PER_WORD = 5;
  localparam integer READ_W = 3;
  localparam integer WORD_INDEX_W = 8;
  localparam integer SCHED_WORDS = HB_VAR_CYCLES * HB_SCHED_WORDS;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = SCHED_WORDS[WORD_INDEX_W-1:0] - 1'b1;
  localparam [READ_W-1:0] LAST_READ = READS_PER_WORD[READ_W-1:0] - 1'b1;
  localparam [HB_LANE_W-1:0] LANE_LIMIT = HB_CHECK_LANES[HB_LANE_W-1:0];
  localparam [HB_ADDR_W-1:0] ADDR_LIMIT = HB_CHECK_CYCLES[HB_ADDR_W-1:0];
  localparam integer COVER_WORDS = HB_DATA_SLOTS * HB_CHECK_LANES * HB_CHECK_CYCLES;
  localparam integer SLOT_WORDS = HB_CHECK_LANES * HB_CHECK_CYCLES;
  // word 3 of a row holds the position types in [47:24], and [63:48] is reserved
  localparam [HB_WORD_W-1:0] LAST_WORD_GRAPH_MASK = 64'h0000_FFFF_FFFF_FFFF;

  // issue
  reg                     busy_q;
  reg  [WORD_INDEX_W-1:0] issue_word_q;
  reg  [      READ_W-1:0] issue_read_q;
  reg                     issue_done_q;

  wire                    issue_valid = busy_q && !issue_done_q;
  wire                    issue_fire = issue_valid && check_rd_grant;
  wire                    issue_last_read = (issue_read_q == LAST_READ);
  wire                    issue_last_word = (issue_word_q == LAST_WORD);

  // read 0 shadow, read 1 + c active
  reg  [   HB_COPY_W-1:0] issue_copy;
  always @(*) begin
    if (issue_read_q == {READ_W{1'b0}}) issue_copy = check_shadow_copy;
    else issue_copy = {issue_read_q[1:0] - 2'd1, check_active_index[issue_read_q[1:0]-2'd1]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      issue_word_q <= {WORD_INDEX_W{1'b0}};
      issue_read_q <= {READ_W{1'b0}};
      issue_done_q <= 1'b0;
    end else if (check_start) begin
      busy_q       <= 1'b1;
      issue_word_q <= {WORD_INDEX_W{1'b0}};
      issue_read_q <= {READ_W{1'b0}};
      issue_done_q <= 1'b0;
    end else begin
      if (issue_fire) begin
        if (issue_last_read) begin
          issue_read_q <= {READ_W{1'b0}};
          issue_word_q <= issue_word_q + 1'b1;
          if (issue_last_word) issue_done_q <= 1'b1;
        end else begin
          issue_read_q <= issue_read_q + 1'b1;
        end
      end
      if (check_done) busy_q <= 1'b0;
    end
  end

  assign check_rd_valid = issue_valid;
  assign check_rd_addr  = {issue_copy, issue_word_q};

  // read tags
  reg                    tag_valid_s1;
  reg [      READ_W-1:0] tag_read_s1;
  reg [WORD_INDEX_W-1:0] tag_word_s1;
  reg                    tag_valid_s2;
  reg [      READ_W-1:0] tag_read_s2;
  reg [WORD_INDEX_W-1:0] tag_word_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s1 <= 1'b0;
      tag_read_s1  <= {READ_W{1'b0}};
      tag_word_s1  <= {WORD_INDEX_W{1'b0}};
      tag_valid_s2 <= 1'b0;
      tag_read_s2  <= {READ_W{1'b0}};
      tag_word_s2  <= {WORD_INDEX_W{1'b0}};
    end else begin
      tag_valid_s1 <= issue_fire;
      tag_read_s1  <= issue_read_q;
      tag_word_s1  <= issue_word_q;
      tag_valid_s2 <= tag_valid_s1;
      tag_read_s2  <= tag_read_s1;
      tag_word_s2  <= tag_word_s1;
    end
  end

  wire rsp_shadow = tag_valid_s2 && (tag_read_s2 == {READ_W{1'b0}});
  wire rsp_active = tag_valid_s2 && (tag_read_s2 != {READ_W{1'b0}});
  wire [1:0] rsp_part = tag_word_s2[1:0];
  wire rsp_row_end = rsp_shadow && (rsp_part == 2'd3);
  wire rsp_last = tag_valid_s2 && (tag_word_s2 == LAST_WORD) && (tag_read_s2 == LAST_READ);

  // row assembly
  reg [HB_SCHED_ROW_W-1:0] row_q;
  reg row_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q       <= {HB_SCHED_ROW_W{1'b0}};
      row_ready_q <= 1'b0;
    end else begin
      if (rsp_shadow) row_q[HB_WORD_W*rsp_part+:HB_WORD_W] <= check_rd_data_s2;
      row_ready_q <= rsp_row_end;
    end
  end

  // graph comparison
  wire [HB_WORD_W-1:0] compare_mask = (rsp_part == 2'd3) ? LAST_WORD_GRAPH_MASK : {HB_WORD_W{1'b1}};
  wire [HB_WORD_W-1:0] shadow_word = row_q[HB_WORD_W*rsp_part+:HB_WORD_W];
  wire word_differs = |((check_rd_data_s2 ^ shadow_word) & compare_mask);
  wire [1:0] rsp_class = tag_read_s2[1:0] - 2'd1;

  reg [HB_NUM_CLASSES-1:0] differs_q;

  // Slot s < 3 is served by port s of positions 0 to 3, slot s >= 3 by port
  // s - 3 of positions 4 to 7, so field 3j + p lands on slot p or p + 3.
  localparam integer MEMBERS = HB_DATA_LANES / 2;

  wire [HB_DATA_PORTS-1:0] field_out_of_range;
  wire [HB_DATA_SLOTS*MEMBERS*HB_LANE_W-1:0] member_lane;
  wire [HB_DATA_SLOTS*MEMBERS*HB_CHECK_LANES-1:0] member_lane_hot;
  wire [HB_DATA_SLOTS*MEMBERS*HB_CHECK_CYCLES-1:0] member_addr_hot;
  wire [HB_DATA_SLOTS-1:0] slot_conflict;
  wire [COVER_WORDS-1:0] row_cover;

  genvar g_field, g_slot, g_member, g_lane, g_addr;
  generate
    for (g_field = 0; g_field < HB_DATA_PORTS; g_field = g_field + 1) begin : g_range
      assign field_out_of_range[g_field] =
          (row_q[HB_SCHED_FIELD_W*g_field+HB_SCHED_LANE_LSB+:HB_LANE_W] >= LANE_LIMIT) ||
          (row_q[HB_SCHED_FIELD_W*g_field+HB_SCHED_ADDR_LSB+:HB_ADDR_W] >= ADDR_LIMIT);
    end

    for (g_slot = 0; g_slot < HB_DATA_SLOTS; g_slot = g_slot + 1) begin : g_slot_fields
      for (g_member = 0; g_member < MEMBERS; g_member = g_member + 1) begin : g_member_field
        localparam integer FIELD = (g_slot < HB_PORTS) ? HB_PORTS * g_member + g_slot :
            HB_PORTS * (g_member + MEMBERS) + g_slot - HB_PORTS;
        localparam integer MEMBER = MEMBERS * g_slot + g_member;
        wire [HB_LANE_W-1:0] lane = row_q[HB_SCHED_FIELD_W*FIELD+HB_SCHED_LANE_LSB+:HB_LANE_W];
        wire [HB_ADDR_W-1:0] addr = row_q[HB_SCHED_FIELD_W*FIELD+HB_SCHED_ADDR_LSB+:HB_ADDR_W];

        assign member_lane[HB_LANE_W*MEMBER+:HB_LANE_W] = lane;
        for (g_lane = 0; g_lane < HB_CHECK_LANES; g_lane = g_lane + 1) begin : g_lane_hot
          localparam [HB_LANE_W-1:0] LANE_ID = g_lane;
          assign member_lane_hot[HB_CHECK_LANES*MEMBER+g_lane] = (lane == LANE_ID);
        end
        for (g_addr = 0; g_addr < HB_CHECK_CYCLES; g_addr = g_addr + 1) begin : g_addr_hot
          localparam [HB_ADDR_W-1:0] ADDR_ID = g_addr;
          assign member_addr_hot[HB_CHECK_CYCLES*MEMBER+g_addr] = (addr == ADDR_ID);
        end
      end

      // two ports on one bank: equal lanes among the four members of a slot
      wire [HB_LANE_W*MEMBERS-1:0] lanes = member_lane[HB_LANE_W*MEMBERS*g_slot+:HB_LANE_W*MEMBERS];
      assign slot_conflict[g_slot] =
          (lanes[0+:HB_LANE_W] == lanes[HB_LANE_W+:HB_LANE_W]) ||
          (lanes[0+:HB_LANE_W] == lanes[2*HB_LANE_W+:HB_LANE_W]) ||
          (lanes[0+:HB_LANE_W] == lanes[3*HB_LANE_W+:HB_LANE_W]) ||
          (lanes[HB_LANE_W+:HB_LANE_W] == lanes[2*HB_LANE_W+:HB_LANE_W]) ||
          (lanes[HB_LANE_W+:HB_LANE_W] == lanes[3*HB_LANE_W+:HB_LANE_W]) ||
          (lanes[2*HB_LANE_W+:HB_LANE_W] == lanes[3*HB_LANE_W+:HB_LANE_W]);

      // words named by the row
      for (g_lane = 0; g_lane < HB_CHECK_LANES; g_lane = g_lane + 1) begin : g_cover_lane
        for (g_addr = 0; g_addr < HB_CHECK_CYCLES; g_addr = g_addr + 1) begin : g_cover_addr
          wire [MEMBERS-1:0] hit;
          for (g_member = 0; g_member < MEMBERS; g_member = g_member + 1) begin : g_hit
            localparam integer MEMBER = MEMBERS * g_slot + g_member;
            assign hit[g_member] = member_lane_hot[HB_CHECK_LANES*MEMBER+g_lane] &&
                member_addr_hot[HB_CHECK_CYCLES*MEMBER+g_addr];
          end
          assign row_cover[SLOT_WORDS*g_slot+HB_CHECK_CYCLES*g_lane+g_addr] = |hit;
        end
      end
    end
  endgenerate

  wire                   row_conflict = |slot_conflict;

  // sticky results
  reg  [COVER_WORDS-1:0] seen_q;
  reg                    conflict_q;
  reg                    range_q;
  reg                    repeat_q;
  reg                    done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q     <= {COVER_WORDS{1'b0}};
      conflict_q <= 1'b0;
      range_q    <= 1'b0;
      repeat_q   <= 1'b0;
      differs_q  <= {HB_NUM_CLASSES{1'b0}};
      done_q     <= 1'b0;
    end else if (check_start) begin
      seen_q     <= {COVER_WORDS{1'b0}};
      conflict_q <= 1'b0;
      range_q    <= 1'b0;
      repeat_q   <= 1'b0;
      differs_q  <= {HB_NUM_CLASSES{1'b0}};
      done_q     <= 1'b0;
    end else begin
      if (row_ready_q) begin
        seen_q <= seen_q | row_cover;
        if (row_conflict) conflict_q <= 1'b1;
        if (|field_out_of_range) range_q <= 1'b1;
        if (|(seen_q & row_cover)) repeat_q <= 1'b1;
      end
      if (rsp_active && word_differs) differs_q[rsp_class] <= 1'b1;
      done_q <= rsp_last;
    end
  end

  // The last row is folded in one cycle after its last shadow word, which is
  // four reads before the pass ends, so done_q sees every row.
  assign check_done          = done_q;
  assign check_bank_conflict = conflict_q;
  assign check_out_of_range  = range_q;
  assign check_coverage_bad  = repeat_q || !(&seen_q);
  assign check_differs       = differs_q;

endmodule
