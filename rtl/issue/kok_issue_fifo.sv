// In-order issue queue that drops its uncommitted entries on squash.
module kok_issue_fifo
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic squash,
    input logic [COMMIT_WIDTH-1:0] commit_valid,
    input logic [ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH],

    input  logic  push,
    input  ruop_t push_ruop,
    output logic  push_ready,

    output logic  head_valid,
    output ruop_t head_ruop,
    input  logic  pop,

    output logic [QUEUE_CREDIT_W-1:0] leaving,  // popped or dropped this cycle

    output logic [PHYS_REGS-1:0] pregs
);

  ruop_t               entries     [DEPTH];
  logic  [  DEPTH-1:0] valid;
  logic  [  DEPTH-1:0] committed;
  logic  [  DEPTH-1:0] committing;
  logic  [  DEPTH-1:0] keep;
  logic  [  PTR_W-1:0] head;
  logic  [  PTR_W-1:0] tail;
  logic  [  PTR_W-1:0] head_next;
  logic  [COUNT_W-1:0] keep_count;
  logic                push_commit;

  assign push_ready = !valid[tail];
  assign head_valid = valid[head];
  assign head_ruop  = entries[head];
  assign head_next  = pop ? head + 1'b1 : head;

  // COMMIT TRACKING
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      committing[i] = committed[i] ||
          committed_now(entries[i].rob_idx, commit_valid, commit_rob_idx);
    end
  end

  assign push_commit = committed_now(push_ruop.rob_idx, commit_valid, commit_rob_idx);

  // Committed entries form a prefix from the head, because commit is in
  // program order, so a squash keeps the first keep_count entries.
  always_comb begin
    keep_count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      keep[i] = valid[i] && committing[i] && !(pop && PTR_W'(i) == head);
      keep_count += COUNT_W'(keep[i]);
    end
  end

  // A squash drops every entry it does not keep, the popped head included.
  assign leaving = squash ? QUEUE_CREDIT_W'($countones(valid & ~keep)) : QUEUE_CREDIT_W'(pop);

  // POINTERS AND FLAGS
  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
      committed <= '0;
      head <= '0;
      tail <= '0;
    end else if (squash) begin
      valid <= keep;
      committed <= keep;
      head <= head_next;
      tail <= head_next + PTR_W'(keep_count);
    end else begin
      committed <= committing;
      if (pop) valid[head] <= 1'b0;
      if (push) begin
        valid[tail] <= 1'b1;
        committed[tail] <= push_commit;
        tail <= tail + 1'b1;
      end
      head <= head_next;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push && !squash) entries[tail] <= push_ruop;
  end

  // BUSY REGISTERS
  always_comb begin
    pregs = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (valid[i]) pregs |= ruop_pregs(entries[i]);
    end
  end

endmodule
