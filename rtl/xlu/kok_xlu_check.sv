// Dispatch, write and result assertions of the cross-lane unit.
module kok_xlu_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   squash,
    input logic [XLU_ENGINES-1:0] engine_cmd,
    input logic [XLU_ENGINES-1:0] engine_cmd_ready,
    input logic [XLU_ENGINES-1:0] engine_in,
    input logic [XLU_ENGINES-1:0] engine_in_ready,
    input logic [XLU_ENGINES-1:0] engine_out_valid,
    input logic [XLU_ENGINES-1:0] engine_out_ready,
    input logic                   write_request,
    input logic                   write_grant,
    input logic                   net_wr_valid,
    input logic                   net_wr_beat,
    input logic                   done_valid
);

  // A property that samples the previous cycle is off in the first cycle
  // after a reset, because that sample was taken before the reset edge
  // cleared anything.
  logic reset_before;

  always_ff @(posedge clk) reset_before <= rst;

  // DISPATCH
  // The issue unit selects a micro-op only for an idle engine and sends its
  // beats at a fixed rate, so nothing here ever waits.
  a_one_command :
  assert property (@(posedge clk) disable iff (rst) $onehot0(engine_cmd));

  a_command_taken :
  assert property (@(posedge clk) disable iff (rst) (engine_cmd & ~engine_cmd_ready) == '0);

  a_beat_taken :
  assert property (@(posedge clk) disable iff (rst) (engine_in & ~engine_in_ready) == '0);

  // WRITES
  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) write_grant |-> write_request);

  // The grant leaves a register in the issue unit, one cycle after the slot
  // check, and the write follows the check by two cycles.
  a_write_follows_grant :
  assert property (@(posedge clk) disable iff (rst)
      write_grant |-> ##1 (net_wr_valid && !net_wr_beat) ##1 (net_wr_valid && net_wr_beat));

  a_write_granted :
  assert property (@(posedge clk) disable iff (rst || reset_before)
      net_wr_valid && !net_wr_beat |-> $past(
      write_grant
  ));

  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) write_grant |=> !write_grant);

  a_write_has_result :
  assert property (@(posedge clk) disable iff (rst)
      net_wr_valid |-> $onehot(engine_out_valid & engine_out_ready));

  // SCALARS
  a_no_done_on_squash :
  assert property (@(posedge clk) disable iff (rst) squash |-> !done_valid);

endmodule

bind kok_xlu kok_xlu_check u_xlu_check (
    .clk             (clk),
    .rst             (rst),
    .squash          (ctrl.squash),
    .engine_cmd      (engine_cmd),
    .engine_cmd_ready(engine_cmd_ready),
    .engine_in       (engine_in),
    .engine_in_ready (engine_in_ready),
    .engine_out_valid(engine_out_valid),
    .engine_out_ready(engine_out_ready),
    .write_request   (cmd.xlu_wr_request),
    .write_grant     (cmd.xlu_wr_grant),
    .net_wr_valid    (cmd.net_wr_valid),
    .net_wr_beat     (cmd.net_wr_beat),
    .done_valid      (xlu_done.valid)
);
