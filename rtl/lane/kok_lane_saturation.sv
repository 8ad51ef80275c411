// Saturation flag of a two-beat micro-op, reported one cycle after its last beat leaves W.
module kok_lane_saturation
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                  valid,  // beat in W
    input logic                  beat,
    input logic [LANE_BYTES-1:0] flags,  // bytes of saturated elements
    input logic [LANE_BYTES-1:0] active,

    output logic saturated
);

  // Beat 0 is held until beat 1 leaves W, so the flag covers the micro-op.
  logic held;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 1'b0;
      saturated <= 1'b0;
    end else begin
      if (valid && !beat) held <= |(flags & active);
      saturated <= valid && beat && (held || |(flags & active));
    end
  end

endmodule
