// Codes of a soft window for one load sequencer. The 8 rounds are read from
// the code ring in round order and each round goes to the engine as wide row
// 0xC0 + t, straight from the answer when the wide port is free, else from a
// two-row buffer. A restore's context rows go first on the wide port, so
// during a restore a read is only issued while the buffer has room for its
// answer.
module hb_ctx_codes (
    input wire clk,
    input wire rst_n,

    // window from the sequencer
    input wire       cd_start,
    input wire       cd_start_soft,
    input wire       cd_halt,
    input wire       cd_throttle,
    input wire [1:0] cd_wseq_low,

    // code ring reads
    output wire         cd_rd_valid,
    output wire [  3:0] cd_rd_slot,
    input  wire         cd_rd_ready,
    input  wire         cd_rsp_valid,
    input  wire [575:0] cd_rsp_data,
    input  wire         cd_rsp_tag_err,

    // engine wide rows
    output wire         cd_row_valid,
    output wire [  7:0] cd_row,
    output wire [575:0] cd_row_data,
    input  wire         cd_row_take,

    // status
    output wire cd_done,
    output wire cd_drained,
    output wire cd_tag_err
);
  `include "hb_defs.vh"

  localparam integer CountW = 4;
  localparam integer RoundW = 3;
  localparam integer Depth = 2;
  localparam [CountW-1:0] RoundsTotal = HB_ROUNDS[CountW-1:0];
  localparam [CountW-1:0] DepthLimit = Depth[CountW-1:0];

  reg code_soft;
  reg code_halted;
  reg code_valid_q;
  reg [CountW-1:0] code_issued;
  reg [CountW-1:0] code_received;
  reg [CountW-1:0] code_written;
  reg [1:0] held_count;
  reg held_head;
  reg [HB_CODE_ROW_W-1:0] held_row[0:Depth-1];

  wire code_fire = code_valid_q && cd_rd_ready;
  wire rsp_good = cd_rsp_valid && !cd_rsp_tag_err;
  wire from_held = held_count != 2'd0;
  wire row_valid = from_held || rsp_good;
  wire row_taken = row_valid && cd_row_take;
  wire rsp_held = rsp_good && !cd_halt && (from_held || !cd_row_take);
  wire held_tail = held_head ^ held_count[0];

  // A read is issued while its answer is sure of a place. In a new load the
  // wide port carries only these rows and takes one in every cycle, and in a
  // restore the held rows and the reads in flight must leave room.
  wire [CountW-1:0] next_issued = code_issued + {{(CountW - 1) {1'b0}}, code_fire};
  wire [CountW-1:0] next_flight = next_issued - code_received -
      {{(CountW - 1) {1'b0}}, cd_rsp_valid};
  wire [CountW-1:0] next_held = {{(CountW - 2) {1'b0}}, held_count} +
      {{(CountW - 1) {1'b0}}, rsp_held} - {{(CountW - 1) {1'b0}}, row_taken && from_held};
  wire room = !cd_throttle || ((next_flight + next_held) < DepthLimit);
  // The halt stays in force after the sequencer has reported and dropped it.
  wire more = code_soft && (next_issued != RoundsTotal) && !cd_halt && !code_halted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_soft     <= 1'b0;
      code_halted   <= 1'b0;
      code_valid_q  <= 1'b0;
      code_issued   <= {CountW{1'b0}};
      code_received <= {CountW{1'b0}};
      code_written  <= {CountW{1'b0}};
      held_count    <= 2'd0;
      held_head     <= 1'b0;
    end else if (cd_start) begin
      code_soft     <= cd_start_soft;
      code_halted   <= 1'b0;
      code_valid_q  <= cd_start_soft;
      code_issued   <= {CountW{1'b0}};
      code_received <= {CountW{1'b0}};
      code_written  <= {CountW{1'b0}};
      held_count    <= 2'd0;
      held_head     <= 1'b0;
    end else begin
      if (cd_halt) begin
        code_halted <= 1'b1;
      end
      // A request already offered stays valid until it is taken.
      if (!code_valid_q || code_fire) begin
        code_valid_q <= more && room;
      end
      code_issued <= next_issued;
      if (cd_rsp_valid) begin
        code_received <= code_received + 1'b1;
      end
      if (row_taken) begin
        code_written <= code_written + 1'b1;
      end
      held_count <= next_held[1:0];
      if (row_taken && from_held) begin
        held_head <= !held_head;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_held) begin
      held_row[held_tail] <= cd_rsp_data;
    end
  end

  assign cd_rd_valid = code_valid_q;
  assign cd_rd_slot = {cd_wseq_low, 2'b00} + {{(HB_RING_W - RoundW) {1'b0}}, code_issued[RoundW-1:0]};
  assign cd_row_valid = row_valid;
  assign cd_row = HB_ECX_CODE + {{(HB_ECX_ROW_W - RoundW) {1'b0}}, code_written[RoundW-1:0]};
  assign cd_row_data = from_held ? held_row[held_head] : cd_rsp_data;
  assign cd_done = !code_soft || (code_written == RoundsTotal);
  assign cd_drained = !code_valid_q && (code_received == code_issued);
  assign cd_tag_err = cd_rsp_valid && cd_rsp_tag_err;

endmodule
