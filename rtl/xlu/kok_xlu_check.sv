// Result timing assertions of the cross-lane unit.
module kok_xlu_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic squash,
    input logic read_valid,
    input op_e  read_op,
    input logic done_valid
);

  // Only the scalar move has a datapath behind the network read.
  a_supported_op :
  assert property (@(posedge clk) disable iff (rst) read_valid |-> read_op == OP_MV_X_S);

  // A scalar move reports exactly two cycles after its read unless squashed.
  a_done_follows_read :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> $past(
      read_valid && read_op == OP_MV_X_S, 2
  ));

  a_read_gives_done :
  assert property (@(posedge clk) disable iff (rst)
      read_valid && read_op == OP_MV_X_S && !squash ##1 !squash |=> done_valid || squash);

  a_no_done_on_squash :
  assert property (@(posedge clk) disable iff (rst) squash |-> !done_valid);

endmodule

bind kok_xlu kok_xlu_check u_xlu_check (
    .clk       (clk),
    .rst       (rst),
    .squash    (ctrl.squash),
    .read_valid(cmd.net_cmd.valid),
    .read_op   (cmd.net_cmd.op),
    .done_valid(xlu_done.valid)
);
