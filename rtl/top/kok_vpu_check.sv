// Credit assertions across rename, the reorder buffer and the issue unit.
module kok_vpu_check
  import kok_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      status_busy,
    input logic [  ROB_CREDIT_W-1:0] rob_credit,
    input logic [QUEUE_CREDIT_W-1:0] queue_credit[QUEUES]
);

  // IDLE UNIT
  // Returns arrive a cycle after an entry leaves, so the counters are
  // checked from the second idle cycle on.
  logic idle_before;
  logic [QUEUES-1:0] queue_full_credit;

  always_ff @(posedge clk) begin
    if (rst) idle_before <= 1'b0;
    else idle_before <= !status_busy;
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      queue_full_credit[q] = queue_credit[q] == QUEUE_CREDIT_W'(queue_depth(queue_e'(q)));
    end
  end

  a_credits_back_when_idle :
  assert property (@(posedge clk) disable iff (rst)
      idle_before && !status_busy
      |-> rob_credit == ROB_CREDIT_W'(ROB_ENTRIES) && (&queue_full_credit));

endmodule

bind kok_vpu kok_vpu_check u_vpu_check (
    .clk         (clk),
    .rst         (rst),
    .status_busy (status_busy),
    .rob_credit  (u_rename.rob_credit),
    .queue_credit(u_rename.queue_credit)
);
