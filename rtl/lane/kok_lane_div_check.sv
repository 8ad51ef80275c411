// Handshake and latency assertions of the lane divider.
module kok_lane_div_check
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic start,
    input logic flush,
    input sew_e sew,
    input logic busy,
    input logic done
);

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (rst) start |-> !busy);
  assert property (@(posedge clk) disable iff (rst) done |-> !busy);
  assert property (@(posedge clk) disable iff (rst) done |=> !done);

  // FIXED LATENCY
  // All lanes must finish together, so done follows start by exactly the
  // cycle count of its SEW unless a flush comes first.
  assert property (@(posedge clk) disable iff (rst || flush)
      start && !flush && sew == SEW_8 |=> !done [* 80] ##1 done);
  assert property (@(posedge clk) disable iff (rst || flush)
      start && !flush && sew == SEW_16 |=> !done [* 72] ##1 done);
  assert property (@(posedge clk) disable iff (rst || flush)
      start && !flush && sew == SEW_32 |=> !done [* 68] ##1 done);
  assert property (@(posedge clk) disable iff (rst || flush)
      start && !flush && sew == SEW_64 |=> !done [* 66] ##1 done);

endmodule

bind kok_lane_div kok_lane_div_check u_div_check (
    .clk  (clk),
    .rst  (rst),
    .start(start),
    .flush(flush),
    .sew  (sew),
    .busy (busy),
    .done (done)
);
