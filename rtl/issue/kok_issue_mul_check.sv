// Sequencing assertions of the multiply queue and its pipes.
module kok_issue_mul_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic                 report_push,
    input logic                 report_push_ready,
    input logic                 mac_sel,
    input logic                 div_sel,
    input logic                 div_active,
    input logic                 mac_start,
    input logic                 div_start,
    input logic                 mac_cmd_valid,
    input logic                 mac_cmd_beat,
    input logic                 div_cmd_valid,
    input logic                 div_cmd_beat,
    input logic                 div_write,
    input logic [   PREG_W-1:0] div_pdst,
    input logic [PHYS_REGS-1:0] pregs
);

  a_report_room :
  assert property (@(posedge clk) disable iff (rst) report_push |-> report_push_ready);

  a_one_pick :
  assert property (@(posedge clk) disable iff (rst) !(mac_sel && div_sel));

  a_one_divide :
  assert property (@(posedge clk) disable iff (rst) div_sel |-> !div_active);

  a_mac_free :
  assert property (@(posedge clk) disable iff (rst) mac_start |-> !(mac_cmd_valid && !mac_cmd_beat));

  a_div_free :
  assert property (@(posedge clk) disable iff (rst) div_start |-> !(div_cmd_valid && !div_cmd_beat));

  // A divide keeps its destination busy until its last write.
  a_div_busy_to_write :
  assert property (@(posedge clk) disable iff (rst) div_write |-> div_active && pregs[div_pdst]);

endmodule

bind kok_issue_mul kok_issue_mul_check u_mul_check (
    .clk              (clk),
    .rst              (rst),
    .report_push      (report_push),
    .report_push_ready(report_push_ready),
    .mac_sel          (mac_sel),
    .div_sel          (div_sel),
    .div_active       (div_active),
    .mac_start        (mac_start),
    .div_start        (div_start),
    .mac_cmd_valid    (mac_cmd.valid),
    .mac_cmd_beat     (mac_cmd.beat),
    .div_cmd_valid    (div_cmd.valid),
    .div_cmd_beat     (div_cmd.beat),
    .div_write        (div_write),
    .div_pdst         (div_ruop.pdst),
    .pregs            (pregs)
);
