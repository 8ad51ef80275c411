// Port, credit and release assertions across rename, the reorder buffer and issue.
module kok_vpu_check
  import kok_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      status_busy,
    input logic [  ROB_CREDIT_W-1:0] rob_credit,
    input logic [QUEUE_CREDIT_W-1:0] queue_credit   [QUEUES],
    input logic [     PHYS_REGS-1:0] free_regs,
    input logic [     PHYS_REGS-1:0] issue_busy_now,           // issue's OR before its register
    input logic                      dispatch_ready,
    input logic                      resp_valid,
    input logic                      mmu_req_valid,
    input logic                      mmu_flush_ready,
    input logic                      inval_ready,
    input logic                      axi_awvalid,
    input logic                      axi_wvalid,
    input logic                      axi_bready,
    input logic                      axi_arvalid,
    input logic                      axi_rready
);

  // NO TRANSFER IN RESET
  // The trace and bus error reports have no ready and may still show an
  // event of the cycle before the reset, so they are left out.
  a_no_handshake_in_reset :
  assert property (@(posedge clk) rst |-> !(dispatch_ready || resp_valid || mmu_req_valid
      || mmu_flush_ready || inval_ready || axi_awvalid || axi_wvalid || axi_bready
      || axi_arvalid || axi_rready));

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

  // REGISTER RELEASE
  // Rename sees the issue unit's busy bits a cycle late, so a register that
  // joins the free list must not be named by anything in the issue unit now.
  // The registered load done is left out. It marks a write that landed a
  // cycle after the load-store unit let the register go.
  logic [PHYS_REGS-1:0] free_before;

  always_ff @(posedge clk) free_before <= free_regs;

  a_freed_not_in_issue :
  assert property (@(posedge clk) disable iff (rst) ##1 !$past(
      rst
  ) |-> (free_regs & ~free_before & issue_busy_now) == '0);

endmodule

bind kok_vpu kok_vpu_check u_vpu_check (
    .clk            (clk),
    .rst            (rst),
    .status_busy    (status_busy),
    .rob_credit     (u_rename.rob_credit),
    .queue_credit   (u_rename.queue_credit),
    .free_regs      (u_rename.free_regs),
    .issue_busy_now (u_issue.busy_now & ~u_issue.load_done_pregs),
    .dispatch_ready (dispatch_ready),
    .resp_valid     (resp_valid),
    .mmu_req_valid  (mmu_req_valid),
    .mmu_flush_ready(mmu_flush_ready),
    .inval_ready    (inval_ready),
    .axi_awvalid    (axi_awvalid),
    .axi_wvalid     (axi_wvalid),
    .axi_bready     (axi_bready),
    .axi_arvalid    (axi_arvalid),
    .axi_rready     (axi_rready)
);
