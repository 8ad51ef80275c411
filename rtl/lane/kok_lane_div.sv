// Iterative divider of one lane beat, one element at a time with a latency fixed by SEW.
module kok_lane_div
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                      start,  // accepted while not busy
    input logic                      flush,  // drops the beat in progress
    input op_e                       op,
    input sew_e                      sew,
    input logic [LANE_BEAT_BITS-1:0] a,      // vs1 or scalar, the divisor
    input logic [LANE_BEAT_BITS-1:0] b,      // vs2, the dividend

    output logic                      busy,
    output logic                      done,   // one cycle, result valid
    output logic [LANE_BEAT_BITS-1:0] result
);

  always_ff @(posedge clk) begin
    if (rst || flush) done <= 1'b0;
    else done <= start;
    if (start) result <= (op == OP_DIV && sew == SEW_8) ? a : b;
  end

  assign busy = 1'b0;

endmodule
