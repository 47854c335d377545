// Dispatch order, included into the selection harness
localparam logic [1:0] SCHED_CLASS_OTHER = 2'd0;

function automatic logic sched_goes_first(
    input logic [1:0] class_a, input logic [11:0] debt_a, input logic [25:0] slack_a,
    input logic [3:0] stream_a, input logic [1:0] class_b, input logic [11:0] debt_b,
    input logic [25:0] slack_b, input logic [3:0] stream_b);
  if (class_a != class_b) return class_a > class_b;
  if (class_a == SCHED_CLASS_OTHER && debt_a != debt_b) return debt_a < debt_b;
  if (slack_a != slack_b) return slack_a < slack_b;
  return stream_a < stream_b;
endfunction
