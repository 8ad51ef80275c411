// Register conservation and free-list assertions for rename.
module kok_rename_check
  import kok_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic                                uop_valid,
    input logic                                uop_ready,
    input uop_t                                uop,
    input logic                                alloc_valid,
    input logic         [       ROB_IDX_W-1:0] alloc_idx,
    input logic                                alloc_dst_valid,
    input logic         [          PREG_W-1:0] alloc_pdst,
    input logic                                alloc_release_valid,
    input logic         [          PREG_W-1:0] alloc_prelease,
    input logic         [    COMMIT_WIDTH-1:0] commit_valid,
    input commit_slot_t                        commit_slot        [COMMIT_WIDTH],
    input logic                                restore,
    input logic         [          CKPT_W-1:0] restore_ckpt,
    input logic                                squash,
    input logic                                init_done,
    input logic         [       PHYS_REGS-1:0] issue_busy,
    input logic         [       PHYS_REGS-1:0] vlsu_busy,
    input logic         [          PREG_W-1:0] map_table          [   ARCH_REGS],
    input logic         [       PHYS_REGS-1:0] free_regs,
    input logic         [       PHYS_REGS-1:0] draining,
    input logic                                restoring,
    input logic         [ARCH_REGS*PREG_W-1:0] restore_map,
    input logic         [       PHYS_REGS-1:0] allocated_since    [ CHECKPOINTS],
    input logic         [     CHECKPOINTS-1:0] ckpt_armed,
    input logic         [    ROB_CREDIT_W-1:0] rob_credit,
    input logic         [  QUEUE_CREDIT_W-1:0] queue_credit       [      QUEUES],
    input logic                                fire_issued,
    input queue_e                              fire_queue
);

  typedef logic [ROB_IDX_W-1:0] idx_t;

  // LIVE MICRO-OPS
  // A micro-op is live from the cycle after rename accepts it, while it
  // still sits in the output register.
  logic [ROB_ENTRIES-1:0] live;
  logic [ROB_ENTRIES-1:0] live_dst;
  logic [ROB_ENTRIES-1:0] live_release;
  logic [PREG_W-1:0] live_pdst[ROB_ENTRIES];
  logic [PREG_W-1:0] live_prelease[ROB_ENTRIES];
  idx_t head;
  logic [PHYS_REGS-1:0] commit_release;
  int unsigned commits;

  always_comb begin
    commits = 0;
    commit_release = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_valid[k]) begin
        commits++;
        if (commit_slot[k].release_valid) commit_release[commit_slot[k].prelease] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      live <= '0;
    end else begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit_valid[k]) live[head+idx_t'(k)] <= 1'b0;
      end
      if (alloc_valid) live[alloc_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head <= '0;
    end else begin
      head <= head + idx_t'(commits);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      live_dst[alloc_idx]      <= alloc_dst_valid;
      live_pdst[alloc_idx]     <= alloc_pdst;
      live_release[alloc_idx]  <= alloc_release_valid;
      live_prelease[alloc_idx] <= alloc_prelease;
    end
  end

  // PARTITION OF THE PHYSICAL REGISTERS
  // Every register is exactly one of free, mapped, draining, or held by a
  // live micro-op as its unmapped destination or the register it releases.
  // In the cycle after a restore the squashed registers are already
  // draining and the checkpoint is on its way into the table, so the map
  // counted in that cycle is the one being written.
  logic [PREG_W-1:0] counted_map[ARCH_REGS];
  logic [ARCH_REGS*PREG_W-1:0] counted_flat;
  logic [ARCH_REGS*PREG_W-1:0] table_flat;
  logic [ARCH_REGS*PREG_W-1:0] counted_previous;
  int unsigned accounted;  // registers in any of the four sets
  logic [PHYS_REGS-1:0] mapped;
  logic [PHYS_REGS-1:0] in_flight;
  logic [PHYS_REGS-1:0] multi_mapped;
  logic [PHYS_REGS-1:0] multi_allocated;
  logic [PHYS_REGS-1:0] partition_bad;
  logic commit_matches;

  always_comb begin
    mapped = '0;
    multi_mapped = '0;
    for (int a = 0; a < ARCH_REGS; a++) begin
      counted_map[a] = restoring ? restore_map[a*PREG_W+:PREG_W] : map_table[a];
      counted_flat[a*PREG_W+:PREG_W] = counted_map[a];
      table_flat[a*PREG_W+:PREG_W] = map_table[a];
      if (mapped[counted_map[a]]) multi_mapped[counted_map[a]] = 1'b1;
      mapped[counted_map[a]] = 1'b1;
    end
    in_flight = '0;
    multi_allocated = '0;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (live[e] && live_dst[e]) begin
        if (in_flight[live_pdst[e]]) multi_allocated[live_pdst[e]] = 1'b1;
        in_flight[live_pdst[e]] = 1'b1;
      end
    end
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (live[e] && live_release[e]) in_flight[live_prelease[e]] = 1'b1;
    end
    for (int p = 0; p < PHYS_REGS; p++) begin
      partition_bad[p] = (2'(free_regs[p]) + 2'(mapped[p]) + 2'(draining[p])
                          + 2'(in_flight[p] && !mapped[p])) != 2'd1;
    end
  end

  always_comb begin
    commit_matches = 1'b1;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_valid[k]) begin
        if (!live[head+idx_t'(k)]
            || (commit_slot[k].release_valid != live_release[head+idx_t'(k)])
            || (commit_slot[k].release_valid
                && (commit_slot[k].prelease != live_prelease[head+idx_t'(k)]))) begin
          commit_matches = 1'b0;
        end
      end
    end
  end

  always_comb begin
    accounted = $countones(free_regs) + $countones(mapped) + $countones(draining) +
        $countones(in_flight & ~mapped);
  end

  always_ff @(posedge clk) counted_previous <= counted_flat;

  a_conservation :
  assert property (@(posedge clk) disable iff (rst) partition_bad == '0);

  a_conservation_count :
  assert property (@(posedge clk) disable iff (rst) accounted == PHYS_REGS);

  a_map_distinct :
  assert property (@(posedge clk) disable iff (rst) multi_mapped == '0);

  a_restore_written :
  assert property (@(posedge clk) disable iff (rst) restoring |=> table_flat == counted_previous);

  a_map_never_free :
  assert property (@(posedge clk) disable iff (rst) (mapped & free_regs) == '0);

  a_no_double_allocate :
  assert property (@(posedge clk) disable iff (rst) multi_allocated == '0);

  a_allocate_from_free :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid && alloc_dst_valid |-> free_regs[alloc_pdst]);

  // RELEASE AND FREE
  a_commit_matches_rename :
  assert property (@(posedge clk) disable iff (rst) commit_matches);

  a_release_held :
  assert property (@(posedge clk) disable iff (rst)
      (commit_release & (free_regs | draining)) == '0);

  a_release_distinct :
  assert property (@(posedge clk) disable iff (rst)
      commit_valid[0] && commit_valid[1] && commit_slot[0].release_valid
      && commit_slot[1].release_valid |-> commit_slot[0].prelease != commit_slot[1].prelease);

  a_reclaim_held :
  assert property (@(posedge clk) disable iff (rst)
      restore |-> (allocated_since[restore_ckpt] & (free_regs | draining)) == '0);

  a_free_only_when_idle :
  assert property (@(posedge clk) disable iff (rst) ##1 !$past(
      rst
  ) |-> (free_regs & ~$past(
      free_regs
  ) & ~$past(
      draining & ~issue_busy & ~vlsu_busy
  )) == '0);

  // RESTORE
  a_restore_with_squash :
  assert property (@(posedge clk) disable iff (rst) restore |-> squash);

  a_restore_armed :
  assert property (@(posedge clk) disable iff (rst) restore |-> ckpt_armed[restore_ckpt]);

  // CREDITS
  a_rob_credit_bound :
  assert property (@(posedge clk) disable iff (rst) rob_credit <= ROB_CREDIT_W'(ROB_ENTRIES));

  a_rob_credit_taken :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> rob_credit != '0);

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int unsigned DEPTH = queue_depth(queue_e'(q));

    a_queue_credit_bound :
    assert property (@(posedge clk) disable iff (rst) queue_credit[q] <= QUEUE_CREDIT_W'(DEPTH));

    a_queue_credit_taken :
    assert property (@(posedge clk) disable iff (rst)
        alloc_valid && fire_issued && fire_queue == queue_e'(q) |-> queue_credit[q] != '0);
  end

  // SEQUENCER SIDE
  a_chain_not_last :
  assert property (@(posedge clk) disable iff (rst) uop_valid && uop.dst_chain |-> !uop.last);

  uop_t uop_previous;

  always_ff @(posedge clk) uop_previous <= uop;

  a_uop_stable :
  assert property (@(posedge clk) disable iff (rst)
      init_done && uop_valid && !uop_ready && !squash
      |=> squash || (uop_valid && uop == uop_previous));

endmodule

bind kok_rename kok_rename_check u_rename_check (
    .clk                (clk),
    .rst                (rst),
    .uop_valid          (uop_in.valid),
    .uop_ready          (uop_in.ready),
    .uop                (uop_in.uop),
    .alloc_valid        (fire),
    .alloc_idx          (ruop.rob_idx),
    .alloc_dst_valid    (ruop.uop.dst_valid),
    .alloc_pdst         (ruop.pdst),
    .alloc_release_valid(ruop.release_valid),
    .alloc_prelease     (ruop.prelease),
    .commit_valid       (commit.valid),
    .commit_slot        (commit.slot),
    .restore            (commit.restore),
    .restore_ckpt       (commit.restore_ckpt),
    .squash             (ctrl.squash),
    .init_done          (ctrl.init_done),
    .issue_busy         (preg.issue_busy),
    .vlsu_busy          (preg.vlsu_busy),
    .map_table          (map_table),
    .free_regs          (free_regs),
    .draining           (draining),
    .restoring          (restoring),
    .restore_map        (ckpt_read_data),
    .allocated_since    (allocated_since),
    .ckpt_armed         (ckpt_armed),
    .rob_credit         (rob_credit),
    .queue_credit       (queue_credit),
    .fire_issued        (uop_issued),
    .fire_queue         (uop_queue)
);
