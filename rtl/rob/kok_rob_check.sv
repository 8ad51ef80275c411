// Ordering, occupancy and response assertions for the reorder buffer.
module kok_rob_check
  import kok_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    alloc_valid,
    input logic                    squash_settled,
    input logic [   ROB_IDX_W-1:0] alloc_idx,
    input logic                    alloc_first,
    input logic                    alloc_last,
    input logic [COMMIT_WIDTH-1:0] commit_valid,
    input logic [   ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH],
    input logic                    squash,
    input logic                    restore,
    input logic                    trap_hold,
    input logic                    trap_taken,
    input logic                    resp_valid,
    input logic                    resp_ready,
    input logic [             1:0] resp_kind,
    input logic [        XLEN-1:0] resp_data,
    input logic [             4:0] resp_cause,
    input logic [        VL_W-1:0] resp_vstart,
    input logic [        XLEN-1:0] resp_tval,
    input logic                    resp_vxsat,
    input logic [     ROB_IDX_W:0] count,
    input logic [             1:0] resp_count
);

  typedef logic [ROB_IDX_W-1:0] idx_t;

  // SHADOW OCCUPANCY
  logic alloc_fire;
  idx_t head;
  idx_t tail;
  int unsigned occupancy;
  int unsigned commits;
  logic [ROB_ENTRIES-1:0] first;
  logic [ROB_ENTRIES-1:0] last;
  logic [ROB_ENTRIES-1:0] open;  // instruction still misses its last micro-op

  assign alloc_fire = alloc_valid && !squash;

  always_comb begin
    commits = 0;
    for (int k = 0; k < COMMIT_WIDTH; k++) commits += int'(commit_valid[k]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head <= '0;
      tail <= '0;
      occupancy <= 0;
      open <= '0;
    end else if (squash) begin
      tail <= head;
      occupancy <= 0;
      open <= '0;
    end else begin
      head <= head + idx_t'(commits);
      occupancy <= occupancy + int'(alloc_fire) - commits;
      if (alloc_fire) begin
        tail <= tail + 1'b1;
        first[alloc_idx] <= alloc_first;
        last[alloc_idx] <= alloc_last;
        if (alloc_last) begin
          open <= '0;
        end else begin
          if (alloc_first) open <= '0;
          open[alloc_idx] <= 1'b1;
        end
      end
    end
  end

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (rst) count <= (ROB_IDX_W + 1)'(ROB_ENTRIES));

  a_occupancy_matches :
  assert property (@(posedge clk) disable iff (rst) int'(count) == occupancy);

  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (rst) alloc_fire |-> alloc_idx == tail);

  a_no_alloc_when_full :
  assert property (@(posedge clk) disable iff (rst) occupancy == ROB_ENTRIES |-> !alloc_valid);

  // Reports of squashed micro-ops are ignored for two cycles after a squash,
  // so no new entry may be allocated in that window.
  a_no_alloc_after_squash :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> squash || squash_settled);

  // IN-ORDER COMMIT
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (rst) commit_valid[0] |-> commit_rob_idx[0] == head);

  a_commit_second_follows :
  assert property (@(posedge clk) disable iff (rst)
      commit_valid[1] |-> commit_valid[0] && commit_rob_idx[1] == head + 1'b1);

  a_commit_live :
  assert property (@(posedge clk) disable iff (rst) commits <= occupancy);

  a_commit_whole_instruction :
  assert property (@(posedge clk) disable iff (rst) commit_valid[0] |-> !open[commit_rob_idx[0]]);

  a_commit_whole_instruction_second :
  assert property (@(posedge clk) disable iff (rst) commit_valid[1] |-> !open[commit_rob_idx[1]]);

  a_no_commit_in_squash :
  assert property (@(posedge clk) disable iff (rst) squash |-> commit_valid == '0);

  // TRAP SEQUENCE
  // While a trap is held, at most one instruction start commits, and only
  // as the first commit of the hold.
  logic hold_committed;

  always_ff @(posedge clk) begin
    if (rst || !trap_hold) begin
      hold_committed <= 1'b0;
    end else if (commit_valid != '0) begin
      hold_committed <= 1'b1;
    end
  end

  a_hold_no_younger_first :
  assert property (@(posedge clk) disable iff (rst)
      trap_hold && commit_valid[0] && first[commit_rob_idx[0]] |-> !hold_committed);

  a_hold_no_younger_second :
  assert property (@(posedge clk) disable iff (rst)
      trap_hold && commit_valid[1] |-> !first[commit_rob_idx[1]]);

  a_squash_is_restore :
  assert property (@(posedge clk) disable iff (rst) squash == restore);

  a_squash_held :
  assert property (@(posedge clk) disable iff (rst) squash |-> trap_hold);

  a_squash_empties :
  assert property (@(posedge clk) disable iff (rst) squash |=> count == '0);

  // The faulting instruction has committed whole when the squash comes, so
  // the head, if any, starts a younger instruction.
  a_squash_after_whole_instruction :
  assert property (@(posedge clk) disable iff (rst) squash && occupancy != 0 |-> first[head]);

  // A fault at element 0 traps, so a trimmed vl is never zero.
  a_trim_past_zero :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && resp_kind == RESP_VL |-> resp_data != '0);

  a_trap_taken_on_trap :
  assert property (@(posedge clk) disable iff (rst)
      trap_taken == (resp_valid && resp_ready && resp_kind == RESP_TRAP));

  // ONE RESPONSE PER INSTRUCTION
  int unsigned responses_due;
  int unsigned lasts_committed;

  always_comb begin
    lasts_committed = 0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_valid[k] && last[commit_rob_idx[k]]) lasts_committed++;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      responses_due <= 0;
    end else begin
      responses_due <= responses_due + lasts_committed - int'(resp_valid && resp_ready);
    end
  end

  a_response_owed :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> responses_due > 0);

  a_queue_owed :
  assert property (@(posedge clk) disable iff (rst) int'(resp_count) <= responses_due);

  a_response_bound :
  assert property (@(posedge clk) disable iff (rst) responses_due <= 3);

  a_one_last_per_cycle :
  assert property (@(posedge clk) disable iff (rst) lasts_committed <= 1);

  localparam int unsigned RESPONSE_W = 2 + XLEN + 5 + VL_W + XLEN + 1;

  logic [RESPONSE_W-1:0] response;
  logic [RESPONSE_W-1:0] response_previous;

  assign response = {resp_kind, resp_data, resp_cause, resp_vstart, resp_tval, resp_vxsat};

  always_ff @(posedge clk) response_previous <= response;

  a_response_stable :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && !resp_ready |=> resp_valid && response == response_previous);

endmodule

bind kok_rob kok_rob_check u_rob_check (
    .clk           (clk),
    .rst           (rst),
    .alloc_valid   (alloc.valid),
    .squash_settled(squash_settled),
    .alloc_idx     (alloc.ruop.rob_idx),
    .alloc_first   (alloc.ruop.uop.first),
    .alloc_last    (alloc.ruop.uop.last),
    .commit_valid  (ctrl.commit_valid),
    .commit_rob_idx(ctrl.commit_rob_idx),
    .squash        (ctrl.squash),
    .restore       (commit.restore),
    .trap_hold     (ctrl.trap_hold),
    .trap_taken    (ctrl.trap_taken),
    .resp_valid    (resp_valid),
    .resp_ready    (resp_ready),
    .resp_kind     (resp_kind),
    .resp_data     (resp_data),
    .resp_cause    (resp_cause),
    .resp_vstart   (resp_vstart),
    .resp_tval     (resp_tval),
    .resp_vxsat    (resp_vxsat),
    .count         (count),
    .resp_count    (resp_count)
);
