// Handshake and occupancy assertions for every FIFO instance.
module kok_fifo_check #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               push_valid,
    input logic               push_ready,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [COUNT_W-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_W'(DEPTH));

  a_pop_needs_entry :
  assert property (@(posedge clk) disable iff (rst) pop_valid |-> count != '0);

  a_count_step :
  assert property (@(posedge clk) disable iff (rst || flush)
      ##1 !$past(flush) |-> count == $past(count)
                          + COUNT_W'($past(push_valid && push_ready))
                          - COUNT_W'($past(pop_valid && pop_ready)));

endmodule

bind kok_fifo kok_fifo_check #(
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);
