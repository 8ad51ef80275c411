// Index fetch and coalescing assertions of the element generator.
module kok_vlsu_egen_check
  import kok_pkg::*;
  import kok_vlsu_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic squash,

    input logic                  group_push,
    input logic                  group_ready,
    input logic [           2:0] group_entries,
    input logic [           1:0] in_flight,
    input logic [           1:0] buffered,
    input logic                  buffer_pop,
    input logic                  a_busy,
    input logic                  a_finished,
    input logic                  a_indexed,
    input logic [   UOP_IDX_W:0] a_regs_left,
    input logic [REG_OFFSET_W:0] work_left,
    input logic                  consume,
    input logic                  head_valid,
    input logic                  start,
    input logic                  done,
    input logic                  last
);

  // INDEX FETCH
  a_group_room :
  assert property (@(posedge clk) disable iff (rst || squash) group_push |-> group_ready);

  a_groups_bounded :
  assert property (@(posedge clk) disable iff (rst) group_entries <= 3'd3);

  a_buffers_bounded :
  assert property (@(posedge clk) disable iff (rst)
      3'(in_flight) + 3'(buffered) <= 3'(INDEX_BUFFERS));

  a_pop_buffered :
  assert property (@(posedge clk) disable iff (rst) buffer_pop |-> buffered != '0);

  // An unfinished indexed micro-op always has an index left to come.
  a_indices_left :
  assert property (@(posedge clk) disable iff (rst || squash)
      a_busy && a_indexed && !a_finished && work_left == '0 |-> a_regs_left != '0);

  // COALESCING
  a_consume_head :
  assert property (@(posedge clk) disable iff (rst) consume |-> head_valid);

  a_start_when_done :
  assert property (@(posedge clk) disable iff (rst) start |-> done || last);

endmodule

bind kok_vlsu_egen kok_vlsu_egen_check u_egen_check (
    .clk          (clk),
    .rst          (rst),
    .squash       (squash),
    .group_push   (group_push),
    .group_ready  (group_ready),
    .group_entries(group_entries),
    .in_flight    (in_flight),
    .buffered     (buffered),
    .buffer_pop   (buffer_pop),
    .a_busy       (a_busy),
    .a_finished   (a_finished),
    .a_indexed    (a_indexed),
    .a_regs_left  (a_regs_left),
    .work_left    (work_left),
    .consume      (consume),
    .head_valid   (head_valid),
    .start        (start),
    .done         (done),
    .last         (last)
);
