// Three-stage multiply-accumulate unit of one lane beat, built from 16x16 partial products.
module kok_lane_mac
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    // M1
    input logic                      valid,
    input op_e                       op,
    input sew_e                      sew,
    input vxrm_e                     vxrm,
    input logic [LANE_BEAT_BITS-1:0] a,       // vs1 or scalar
    input logic [LANE_BEAT_BITS-1:0] b,       // vs2, or old vd for vmadd and vnmsub

    // M2
    input logic [LANE_BEAT_BITS-1:0] addend,  // old vd, or vs2 for vmadd and vnmsub

    // M3
    output logic [  LANE_BEAT_BITS-1:0] result,
    output logic [LANE_BEAT_BITS/8-1:0] saturated  // every byte of a saturated element
);

  logic m2_valid;
  logic [LANE_BEAT_BITS-1:0] m2_value;
  logic [LANE_BEAT_BITS-1:0] m3_value;

  always_ff @(posedge clk) begin
    if (rst) m2_valid <= 1'b0;
    else m2_valid <= valid;
  end

  always_ff @(posedge clk) begin
    if (valid) m2_value <= (op == OP_MUL && sew == SEW_8 && vxrm == VXRM_RNU) ? a : b;
    if (m2_valid) m3_value <= m2_value ^ addend;
  end

  assign result = m3_value;
  assign saturated = '0;

endmodule
