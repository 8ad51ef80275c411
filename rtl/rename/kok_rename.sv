// Register rename with map table, free list and map checkpoints.
module kok_rename
  import kok_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
          kok_uop_if.sink         uop_in,
          kok_rob_alloc_if.rename rob_alloc,
          kok_issue_in_if.rename  issue_in,
          kok_commit_if.rename    commit,
          kok_preg_if.rename      preg,
          kok_ctrl_if.rename      ctrl
);

  localparam int unsigned MAP_W = ARCH_REGS * PREG_W;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [PHYS_REGS-1:0] preg_set_t;

  // MAP AND FREE LIST
  preg_t map_table[ARCH_REGS];
  preg_t map_next[ARCH_REGS];
  preg_set_t free_regs;
  preg_set_t draining;  // released, waiting for readers and writer
  preg_set_t drained;
  preg_set_t alloc_set;
  preg_set_t release_set;
  preg_set_t reclaim_set;

  // DEFERRED MAP WRITES OF THE OPEN INSTRUCTION
  logic [MAX_UOPS-1:0] defer_valid;
  logic [AREG_W-1:0] defer_areg[MAX_UOPS];
  preg_t defer_preg[MAX_UOPS];
  logic chain_valid;
  preg_t chain_preg;

  // CHECKPOINTS
  logic [CHECKPOINTS-1:0] ckpt_busy;  // reserved by a memory instruction
  logic [CHECKPOINTS-1:0] ckpt_armed;  // map saved, collecting later allocations
  logic [CKPT_W-1:0] ckpt_current;
  preg_set_t allocated_since[CHECKPOINTS];
  logic restoring;
  logic [MAP_W-1:0] ckpt_write_data;
  logic [MAP_W-1:0] ckpt_read_data;

  // CREDITS AND OUTPUT REGISTER
  logic [ROB_CREDIT_W-1:0] rob_credit;
  logic [QUEUE_CREDIT_W-1:0] queue_credit[QUEUES];
  logic out_valid;
  ruop_t out_ruop;
  queue_e out_queue;
  logic out_issue_valid;  // bound for an issue queue
  queue_e uop_queue;
  logic uop_issued;
  logic out_dropped;

  // RENAME STAGE SIGNALS
  uop_t uop;
  logic mem_uop;
  logic ckpt_needed;
  logic ckpt_available;
  logic [CKPT_W-1:0] ckpt_pick;
  logic [CKPT_W-1:0] ckpt_id;
  logic preg_available;
  preg_t preg_pick;
  logic queue_ok;
  logic rename_ready;
  logic fire;
  logic alloc_fire;
  logic chain_active;
  logic ckpt_take;
  ruop_t ruop;

  assign uop = uop_in.uop;
  assign mem_uop = (uop.unit == UNIT_MEM);
  assign ckpt_needed = mem_uop && uop.first;
  assign chain_active = chain_valid && !uop.first;

  // FREE REGISTER PICK
  always_comb begin
    preg_pick = '0;
    for (int p = PHYS_REGS - 1; p >= 0; p--) begin
      if (free_regs[p]) preg_pick = preg_t'(p);
    end
  end

  assign preg_available = |free_regs;

  // FREE CHECKPOINT PICK
  always_comb begin
    ckpt_pick = '0;
    for (int c = CHECKPOINTS - 1; c >= 0; c--) begin
      if (!ckpt_busy[c]) ckpt_pick = CKPT_W'(c);
    end
  end

  assign ckpt_available = !(&ckpt_busy);

  // ACCEPT
  assign uop_queue = unit_queue(uop.unit);
  assign uop_issued = (uop.unit != UNIT_NONE);
  assign queue_ok = !uop_issued || (queue_credit[uop_queue] != '0);

  assign rename_ready = !rst
      && ctrl.init_done
      && !ctrl.squash
      && !restoring
      && (rob_credit != '0)
      && queue_ok
      && (!uop.dst_valid || preg_available)
      && (!ckpt_needed || ckpt_available);

  assign uop_in.ready = rename_ready;
  assign fire = uop_in.valid && rename_ready;
  assign alloc_fire = fire && uop.dst_valid;
  assign ckpt_id = uop.first ? ckpt_pick : ckpt_current;
  assign ckpt_take = fire && mem_uop && uop.last;

  // RENAMED MICRO-OP
  // Sources read the map as it stood before the instruction, because
  // destination writes are held back until the last micro-op. The reorder
  // buffer's tail does not yet count a micro-op in the output register.
  always_comb begin
    ruop       = '0;
    ruop.uop   = uop;
    ruop.pdst  = uop.dst_valid ? preg_pick : '0;
    ruop.psrc1 = map_table[uop.src1];
    ruop.psrc2 = map_table[uop.src2];
    ruop.psrc3 = map_table[uop.src3];
    ruop.pold  = chain_active ? chain_preg : map_table[uop.dst];
    ruop.pmask = map_table[0];
    for (int k = 0; k < MAX_UOPS; k++) begin
      ruop.pgroup_valid[k] = uop.group_valid && (UOP_IDX_W + 1)'(k) < uop.group_count;
      ruop.pgroup[k]       = map_table[AREG_W'(uop.group_base+AREG_W'(k))];
    end
    ruop.release_valid = uop.dst_valid;
    ruop.prelease      = ruop.pold;
    ruop.rob_idx       = rob_alloc.rob_idx + ROB_IDX_W'(out_valid);
    ruop.ckpt          = mem_uop ? ckpt_id : '0;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid       <= 1'b0;
      out_issue_valid <= 1'b0;
    end else begin
      out_valid       <= fire;
      out_issue_valid <= fire && uop_issued;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) out_ruop <= ruop;
  end

  assign out_queue = unit_queue(out_ruop.uop.unit);

  // The valids are held off in the first reset cycle, before the register
  // has cleared, because the units behind them are in reset.
  assign rob_alloc.valid = out_valid && !rst;
  assign rob_alloc.ruop = out_ruop;
  assign issue_in.valid = out_issue_valid && !rst;
  assign issue_in.ruop = out_ruop;

  // CREDITS
  // Both units drop a micro-op sent in the squash cycle, so its credits
  // come back here rather than from them.
  assign out_dropped = out_valid && ctrl.squash;

  always_ff @(posedge clk) begin
    if (rst) begin
      rob_credit <= ROB_CREDIT_W'(ROB_ENTRIES);
    end else begin
      rob_credit <= rob_credit - ROB_CREDIT_W'(fire) + rob_alloc.credit
          + ROB_CREDIT_W'(out_dropped);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      if (rst) begin
        queue_credit[q] <= QUEUE_CREDIT_W'(queue_depth(queue_e'(q)));
      end else begin
        queue_credit[q] <= queue_credit[q]
            - QUEUE_CREDIT_W'(fire && uop_issued && uop_queue == queue_e'(q))
            + issue_in.credit[q]
            + QUEUE_CREDIT_W'(out_issue_valid && ctrl.squash && out_queue == queue_e'(q));
      end
    end
  end

  // MAP UPDATE
  always_comb begin
    for (int a = 0; a < ARCH_REGS; a++) map_next[a] = map_table[a];
    if (fire && uop.last) begin
      for (int s = 0; s < MAX_UOPS; s++) begin
        if (defer_valid[s]) map_next[defer_areg[s]] = defer_preg[s];
      end
      if (uop.dst_valid && !uop.dst_chain) map_next[uop.dst] = preg_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int a = 0; a < ARCH_REGS; a++) map_table[a] <= preg_t'(a);
    end else if (restoring) begin
      for (int a = 0; a < ARCH_REGS; a++) map_table[a] <= ckpt_read_data[a*PREG_W+:PREG_W];
    end else begin
      map_table <= map_next;
    end
  end

  // OPEN INSTRUCTION
  always_ff @(posedge clk) begin
    if (rst || ctrl.squash) begin
      defer_valid <= '0;
      chain_valid <= 1'b0;
    end else if (fire) begin
      if (uop.last) begin
        defer_valid <= '0;
        chain_valid <= 1'b0;
      end else if (uop.dst_valid && uop.dst_chain) begin
        chain_valid <= 1'b1;
        chain_preg  <= preg_pick;
      end else if (uop.dst_valid) begin
        defer_valid[uop.index] <= 1'b1;
        chain_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && !uop.last && uop.dst_valid && !uop.dst_chain) begin
      defer_areg[uop.index] <= uop.dst;
      defer_preg[uop.index] <= preg_pick;
    end
  end

  // FREE LIST
  // A released register waits in the draining set until no queued, executing
  // or load-store micro-op still has it, so it is never written or read late.
  always_comb begin
    alloc_set = '0;
    if (alloc_fire) alloc_set[preg_pick] = 1'b1;
    release_set = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit.valid[k] && commit.slot[k].release_valid) begin
        release_set[commit.slot[k].prelease] = 1'b1;
      end
    end
  end

  assign drained = draining & ~preg.issue_busy & ~preg.vlsu_busy;
  assign reclaim_set = commit.restore ? allocated_since[commit.restore_ckpt] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_regs <= '0;
      for (int p = ARCH_REGS; p < PHYS_REGS; p++) free_regs[p] <= 1'b1;
      draining <= '0;
    end else begin
      free_regs <= (free_regs & ~alloc_set) | drained;
      draining  <= (draining & ~drained) | release_set | reclaim_set;
    end
  end

  // CHECKPOINT ALLOCATION
  always_ff @(posedge clk) begin
    if (rst || commit.restore) begin
      ckpt_busy  <= '0;
      ckpt_armed <= '0;
    end else begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit.valid[k] && commit.slot[k].ckpt_free) begin
          ckpt_busy[commit.slot[k].ckpt]  <= 1'b0;
          ckpt_armed[commit.slot[k].ckpt] <= 1'b0;
        end
      end
      if (fire && ckpt_needed) ckpt_busy[ckpt_pick] <= 1'b1;
      if (ckpt_take) ckpt_armed[ckpt_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ckpt_current <= '0;
    end else if (fire && ckpt_needed) begin
      ckpt_current <= ckpt_pick;
    end
  end

  // ALLOCATIONS AFTER EACH CHECKPOINT
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHECKPOINTS; c++) begin
      if (ckpt_take && (ckpt_id == CKPT_W'(c))) begin
        allocated_since[c] <= '0;
      end else if (ckpt_armed[c]) begin
        allocated_since[c] <= allocated_since[c] | alloc_set;
      end
    end
  end

  // CHECKPOINT STORAGE
  always_comb begin
    for (int a = 0; a < ARCH_REGS; a++) ckpt_write_data[a*PREG_W+:PREG_W] = map_next[a];
  end

  kok_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(CHECKPOINTS)
  ) u_ckpt_ram (
      .clk    (clk),
      .rd_en  (commit.restore),
      .rd_addr(commit.restore_ckpt),
      .rd_data(ckpt_read_data),
      .wr_en  (ckpt_take),
      .wr_addr(ckpt_id),
      .wr_data(ckpt_write_data)
  );

  // The map is written from the checkpoint one cycle after the restore
  // request, because the checkpoint RAM has a registered read.
  always_ff @(posedge clk) begin
    if (rst) begin
      restoring <= 1'b0;
    end else begin
      restoring <= commit.restore;
    end
  end

endmodule
