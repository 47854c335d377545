// Error log with one small queue per error source.
// Errors raised by several units in one cycle all wait in their own queues,
// and a round-robin pointer moves one entry per cycle into the 16-entry log.
// A push into a full queue or a full log is dropped and reported as overflow.
module hb_csr_errlog (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  4:0] errlog_src_valid,
    input  wire [124:0] errlog_src_entry,
    input  wire         errlog_pop,
    output wire         errlog_valid,
    output wire [ 24:0] errlog_entry,
    output wire [  4:0] errlog_level,
    output wire         errlog_overflow
);
  `include "hb_defs.vh"

  localparam integer SOURCES = 5;
  localparam integer SOURCE_W = 3;
  localparam integer ENTRY_W = HB_ERR_CODE_W + HB_STREAM_W + HB_ERR_DETAIL_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_LEVEL_W = 3;
  localparam integer LOG_LEVEL_W = 5;
  localparam [SOURCE_W-1:0] LAST_SOURCE = SOURCES[SOURCE_W-1:0] - 1'b1;

  wire [        SOURCES-1:0] queue_valid;
  wire [SOURCES*ENTRY_W-1:0] queue_entry;
  wire [        SOURCES-1:0] queue_overflow;
  reg  [        SOURCES-1:0] queue_pop;
  reg  [       SOURCE_W-1:0] pointer_q;

  genvar g_src;
  generate
    for (g_src = 0; g_src < SOURCES; g_src = g_src + 1) begin : g_source
      // read by the checker only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QUEUE_LEVEL_W-1:0] level;
      /* verilator lint_on UNUSEDSIGNAL */

      hb_csr_errq #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (QUEUE_DEPTH),
          .LEVEL_W(QUEUE_LEVEL_W)
      ) u_queue (
          .clk            (clk),
          .rst_n          (rst_n),
          .errq_push      (errlog_src_valid[g_src]),
          .errq_push_entry(errlog_src_entry[ENTRY_W*g_src+:ENTRY_W]),
          .errq_pop       (queue_pop[g_src]),
          .errq_valid     (queue_valid[g_src]),
          .errq_entry     (queue_entry[ENTRY_W*g_src+:ENTRY_W]),
          .errq_level     (level),
          .errq_overflow  (queue_overflow[g_src])
      );
    end
  endgenerate

  // round robin from the pointer
  // The sum gets a spare bit because pointer plus offset reaches
  // 2 x SOURCES - 2, and a wrap in SOURCE_W bits would skip a source for good.
  reg                    pick_valid;
  reg     [SOURCE_W-1:0] pick;
  reg     [  SOURCE_W:0] candidate;
  integer                offset;
  always @(*) begin
    pick_valid = 1'b0;
    pick       = {SOURCE_W{1'b0}};
    for (offset = SOURCES - 1; offset >= 0; offset = offset - 1) begin
      candidate = {1'b0, pointer_q} + offset[SOURCE_W:0];
      if (candidate > {1'b0, LAST_SOURCE}) candidate = candidate - SOURCES[SOURCE_W:0];
      if (queue_valid[candidate[SOURCE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick       = candidate[SOURCE_W-1:0];
      end
    end
    queue_pop = {SOURCES{1'b0}};
    queue_pop[pick] = pick_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pointer_q <= {SOURCE_W{1'b0}};
    else if (pick_valid) pointer_q <= (pick == LAST_SOURCE) ? {SOURCE_W{1'b0}} : pick + 1'b1;
  end

  // the log
  wire log_overflow;

  hb_csr_errq #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (HB_ERRLOG_DEPTH),
      .LEVEL_W(LOG_LEVEL_W)
  ) u_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .errq_push      (pick_valid),
      .errq_push_entry(queue_entry[ENTRY_W*pick+:ENTRY_W]),
      .errq_pop       (errlog_pop),
      .errq_valid     (errlog_valid),
      .errq_entry     (errlog_entry),
      .errq_level     (errlog_level),
      .errq_overflow  (log_overflow)
  );

  assign errlog_overflow = log_overflow || (|queue_overflow);

endmodule
