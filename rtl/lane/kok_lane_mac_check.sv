// Operation and SEW assertions of the lane multiply-accumulate unit.
module kok_lane_mac_check
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic valid,
    input op_e  op,
    input sew_e sew
);

  // OPERATIONS
  // The two multipliers above bit 63 are left out, so the high half of a
  // 64-bit product must never be asked for.
  assert property (@(posedge clk) disable iff (rst)
      valid |-> op inside {OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU, OP_MACC, OP_NMSAC, OP_MADD,
                           OP_NMSUB, OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC,
                           OP_WMACCSU, OP_WMACCUS, OP_SMUL});
  assert property (@(posedge clk) disable iff (rst)
      valid && sew == SEW_64 |-> op inside {OP_MUL, OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB});
  assert property (@(posedge clk) disable iff (rst) !$isunknown(valid));

endmodule

bind kok_lane_mac kok_lane_mac_check u_mac_check (
    .clk  (clk),
    .rst  (rst),
    .valid(valid),
    .op   (op),
    .sew  (sew)
);
