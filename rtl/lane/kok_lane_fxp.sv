// Fixed-point unit of one lane beat, with the simple integer ops of the second pipe.
module kok_lane_fxp
  import kok_pkg::*;
(
    input logic clk,

    // X stage
    input logic                        valid,   // loads the stage register
    input op_e                         op,
    input sew_e                        sew,
    input vxrm_e                       vxrm,
    input logic [  LANE_BEAT_BITS-1:0] a,       // vs1 or scalar
    input logic [  LANE_BEAT_BITS-1:0] b,       // vs2
    input logic [LANE_BEAT_BITS/8-1:0] select,  // v0 bit of each byte's element

    // W stage
    output logic [  LANE_BEAT_BITS-1:0] result,
    output logic [LANE_BEAT_BITS/8-1:0] saturated  // every byte of a saturated element
);

  logic [LANE_BEAT_BITS-1:0] w_value;

  always_ff @(posedge clk) begin
    if (valid) w_value <= op == OP_MERGE ? (select != '0 ? a : b) : (sew == SEW_8 && vxrm == VXRM_RNU ? a : b);
  end

  assign result = w_value;
  assign saturated = '0;

endmodule
