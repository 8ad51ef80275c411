// Occupancy and in-order leave assertions of the in-order issue queues.
module kok_issue_fifo_check #(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst,
    input logic             push,
    input logic             push_ready,
    input logic             pop,
    input logic             head_valid,
    input logic [PTR_W-1:0] head,
    input logic [PTR_W-1:0] tail,
    input logic [DEPTH-1:0] valid
);

  // Entries are stamped in push order, and the one that leaves must carry
  // the oldest stamp of every entry present.
  logic [31:0] stamp[DEPTH];
  logic [31:0] next_stamp;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_stamp <= '0;
    end else if (push) begin
      stamp[tail] <= next_stamp;
      next_stamp  <= next_stamp + 1;
    end
  end

  initial begin
    assert (DEPTH == 2 ** PTR_W)
    else $error("in-order queue depth must be a power of two");
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) $countones(valid) <= DEPTH);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_valid);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_oldest_leaves :
    assert property (@(posedge clk) disable iff (rst)
        pop && valid[i] && PTR_W'(i) != head |-> stamp[head] < stamp[i]);
  end

endmodule

bind kok_issue_fifo kok_issue_fifo_check #(
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .push_ready(push_ready),
    .pop       (pop),
    .head_valid(head_valid),
    .head      (head),
    .tail      (tail),
    .valid     (valid)
);
