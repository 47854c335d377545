// Linger of one stream after its last window. The stream stays backlogged for
// a few cycles after the queue empties, and after a truncated last window
// until some time past that window's deadline.
module hb_sched_linger (
    input wire clk,
    input wire rst_n,

    input wire cfg_enable_pulse,
    input wire emptied,
    input wire committed,
    input wire truncated,
    input wire head_clear,
    input wire empty_kept,
    input wire slack_ok,

    output wire lingering
);
  `include "hb_defs.vh"

  localparam integer LingerW = 3;
  localparam [LingerW-1:0] LingerCycles = HB_SCHED_LINGER[LingerW-1:0];

  // A stream stays backlogged for a few cycles after its last window is
  // committed, so a window announced with its lag keeps the stream's credit.
  reg [LingerW-1:0] linger_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linger_q <= {LingerW{1'b0}};
    end else if (cfg_enable_pulse) begin
      linger_q <= {LingerW{1'b0}};
    end else if (emptied) begin
      linger_q <= LingerCycles;
    end else if (linger_q != {LingerW{1'b0}}) begin
      linger_q <= linger_q - 1'b1;
    end
  end

  // The guard commits a truncated window ahead of its deadline, and the next
  // window of the stream is ready only around that deadline, as late as
  // ingest lands its round behind ring reads. So after a truncated last window
  // the stream lingers until HB_SCHED_TRUNC_LINGER cycles past the deadline.
  // The emptied queue keeps that window in entry 0 to count it down.
  reg  trunc_marked;
  reg  linger_hold_q;
  wire linger_start = emptied && committed && trunc_marked;
  wire linger_keep = linger_hold_q && empty_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_marked  <= 1'b0;
      linger_hold_q <= 1'b0;
    end else begin
      if (cfg_enable_pulse || head_clear) begin
        trunc_marked <= 1'b0;
      end else if (truncated) begin
        trunc_marked <= 1'b1;
      end
      linger_hold_q <= !cfg_enable_pulse && (linger_start || linger_keep) && slack_ok;
    end
  end

  assign lingering = (linger_q != {LingerW{1'b0}}) || linger_hold_q;

endmodule
