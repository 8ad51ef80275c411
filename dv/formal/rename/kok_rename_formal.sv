// Rename against a small reorder buffer model, for SymbiYosys.
module kok_rename_formal
  import kok_pkg::*;
#(
    parameter int unsigned ROB_SIZE = 4,
    parameter int unsigned INSN_UOPS = 2,
    parameter int unsigned DST_W = 2
) (
    input logic                    clk,
    input logic                    free_rst,
    input logic                    offer,
    input logic [             1:0] offer_kind,
    input logic                    offer_last,
    input logic                    offer_dst_valid,
    input logic                    offer_chain,
    input logic [       DST_W-1:0] offer_dst,
    input logic [COMMIT_WIDTH-1:0] commit_try,
    input logic [COMMIT_WIDTH-1:0] fault_try,
    input logic                    squash_try,
    input logic                    issue_busy,
    input logic                    vlsu_busy,
    input logic [      PREG_W-1:0] free_watched
);

  localparam int unsigned SLOT_W = $clog2(ROB_SIZE);
  localparam int unsigned POS_W = SLOT_W + 1;

  typedef logic [PREG_W-1:0] preg_t;

  logic started;
  logic rst;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst = free_rst || !started;

  // INTERFACES
  kok_uop_if u_uop ();
  kok_rob_alloc_if u_alloc ();
  kok_issue_in_if u_issue ();
  kok_commit_if u_commit ();
  kok_preg_if u_preg ();
  kok_ctrl_if u_ctrl ();

  kok_rename u_rename (
      .clk      (clk),
      .rst      (rst),
      .uop_in   (u_uop),
      .rob_alloc(u_alloc),
      .issue_in (u_issue),
      .commit   (u_commit),
      .preg     (u_preg),
      .ctrl     (u_ctrl)
  );

  // MICRO-OP STREAM
  // Instructions of one to INSN_UOPS micro-ops, numbered from zero. A chain
  // instruction writes one register through chain micro-ops, and any other
  // instruction writes consecutive registers, so no two micro-ops of one
  // instruction map the same register.
  logic open;
  logic [UOP_IDX_W-1:0] open_index;
  logic [1:0] open_kind;
  logic open_dst_valid;
  logic open_chain;
  logic [DST_W-1:0] open_dst;
  logic [1:0] kind;
  logic chain;
  logic [UOP_IDX_W-1:0] index;
  logic last;
  uop_t uop;
  logic fire;
  logic squash;

  assign kind  = open ? open_kind : offer_kind;
  assign index = open ? open_index : '0;
  assign last  = offer_last || index == UOP_IDX_W'(INSN_UOPS - 1);
  assign chain = (open ? open_chain : offer_chain) && kind == 2'd0;

  always_comb begin
    uop = '0;
    uop.unit = (kind == 2'd1) ? UNIT_MEM : (kind == 2'd2) ? UNIT_NONE : UNIT_INT;
    uop.first = !open;
    uop.last = last;
    uop.index = index;
    uop.dst_valid = (open ? open_dst_valid : offer_dst_valid) && kind != 2'd2;
    uop.dst_chain = uop.dst_valid && chain && !last;
    uop.dst = AREG_W'(open ? open_dst : offer_dst) + (chain ? '0 : AREG_W'(index));
  end

  assign u_uop.uop = uop;
  assign fire = u_uop.valid && u_uop.ready;

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      open <= 1'b0;
    end else if (fire) begin
      open <= !last;
      open_index <= index + 1'b1;
      if (!open) begin
        open_kind <= offer_kind;
        open_dst_valid <= offer_dst_valid;
        open_chain <= offer_chain;
        open_dst <= offer_dst;
      end
    end
  end

  // REORDER BUFFER MODEL
  // Entries commit in order, up to two a cycle, once the last micro-op of
  // their instruction is renamed. A fault is taken at the commit of the last
  // micro-op of a memory instruction, which then keeps its checkpoint, and
  // the squash with the restore follows in any later cycle.
  logic [POS_W-1:0] head;
  logic [POS_W-1:0] tail;
  logic [POS_W-1:0] count;
  logic [ROB_SIZE-1:0] e_open;
  logic [ROB_SIZE-1:0] e_dst;
  logic [ROB_SIZE-1:0] e_release;
  logic [ROB_SIZE-1:0] e_mem_last;
  preg_t e_pdst[ROB_SIZE];
  preg_t e_prelease[ROB_SIZE];
  logic [CKPT_W-1:0] e_ckpt[ROB_SIZE];
  logic fault_pending;
  logic [CKPT_W-1:0] fault_ckpt;
  logic [SLOT_W-1:0] slot[COMMIT_WIDTH];
  logic [COMMIT_WIDTH-1:0] commit_valid;
  logic [COMMIT_WIDTH-1:0] fault;
  logic [1:0] commits;
  logic alloc;

  assign count  = tail - head;
  assign squash = fault_pending && squash_try && !rst;
  assign alloc  = u_alloc.valid && !squash;

  // The stream holds back while the model buffer and rename's output
  // register could fill it, because rename's credits are sized for the full
  // buffer.
  assign u_uop.valid = offer && !rst && count + POS_W'(u_alloc.valid) < POS_W'(ROB_SIZE);

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) slot[k] = SLOT_W'(head + POS_W'(k));
    commit_valid[0] = commit_try[0] && count != '0 && !e_open[slot[0]] && !fault_pending && !rst;
    fault[0] = commit_valid[0] && e_mem_last[slot[0]] && fault_try[0];
    commit_valid[1] = commit_valid[0] && !fault[0] && commit_try[1] && count > POS_W'(1)
        && !e_open[slot[1]];
    fault[1] = commit_valid[1] && e_mem_last[slot[1]] && fault_try[1];
    commits = 2'(commit_valid[0]) + 2'(commit_valid[1]);
  end

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      u_commit.slot[k].release_valid = e_release[slot[k]];
      u_commit.slot[k].prelease = e_prelease[slot[k]];
      u_commit.slot[k].ckpt_free = e_mem_last[slot[k]] && !fault[k];
      u_commit.slot[k].ckpt = e_ckpt[slot[k]];
    end
  end

  assign u_commit.valid = commit_valid;
  assign u_commit.restore = squash;
  assign u_commit.restore_ckpt = fault_ckpt;
  assign u_alloc.rob_idx = ROB_IDX_W'(tail[SLOT_W-1:0]);

  // CREDITS
  // The buffer returns its commits, or every entry at a squash, a cycle
  // later. Each queue entry leaves the cycle after its push, and a push
  // dropped by the squash is returned by rename itself.
  logic [ROB_CREDIT_W-1:0] rob_credit;
  logic [QUEUES-1:0][QUEUE_CREDIT_W-1:0] queue_credit;

  always_ff @(posedge clk) begin
    if (rst) begin
      rob_credit   <= '0;
      queue_credit <= '0;
    end else begin
      rob_credit <= squash ? ROB_CREDIT_W'(count) : ROB_CREDIT_W'(commits);
      for (int q = 0; q < QUEUES; q++) begin
        queue_credit[q] <= QUEUE_CREDIT_W'(u_issue.valid && !squash
            && unit_queue(u_issue.ruop.uop.unit) == queue_e'(q));
      end
    end
  end

  assign u_alloc.credit = rob_credit;
  assign u_issue.credit = queue_credit;

  // Every register is held back or let go together, which keeps the proof
  // small. Which registers drain first does not change the partition.
  assign u_preg.issue_busy = {PHYS_REGS{issue_busy}};
  assign u_preg.vlsu_busy = {PHYS_REGS{vlsu_busy}};
  assign u_ctrl.squash = squash;
  assign u_ctrl.init_done = 1'b1;

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      head <= '0;
      tail <= '0;
      e_open <= '0;
      fault_pending <= 1'b0;
    end else begin
      head <= head + POS_W'(commits);
      if (alloc) begin
        tail <= tail + 1'b1;
        e_open[tail[SLOT_W-1:0]] <= !u_alloc.ruop.uop.last;
      end
      if (alloc && u_alloc.ruop.uop.last) begin
        for (int e = 0; e < ROB_SIZE; e++) begin
          if (e != int'(tail[SLOT_W-1:0])) e_open[e] <= 1'b0;
        end
      end
      if (|fault) fault_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      e_dst[tail[SLOT_W-1:0]] <= u_alloc.ruop.uop.dst_valid;
      e_pdst[tail[SLOT_W-1:0]] <= u_alloc.ruop.pdst;
      e_release[tail[SLOT_W-1:0]] <= u_alloc.ruop.release_valid;
      e_prelease[tail[SLOT_W-1:0]] <= u_alloc.ruop.prelease;
      e_mem_last[tail[SLOT_W-1:0]] <= u_alloc.ruop.uop.unit == UNIT_MEM && u_alloc.ruop.uop.last;
      e_ckpt[tail[SLOT_W-1:0]] <= u_alloc.ruop.ckpt;
    end
    if (fault[0]) fault_ckpt <= e_ckpt[slot[0]];
    else if (fault[1]) fault_ckpt <= e_ckpt[slot[1]];
  end

  // PARTITION OF THE PHYSICAL REGISTERS
  // The watched register, chosen by the solver at reset, is free, mapped,
  // draining or held by a live entry as its destination or release, and in
  // exactly one of these. In the cycle after a restore the map counted is
  // the checkpoint on its way into the table.
  logic [ROB_SIZE-1:0] live;
  preg_t watched;
  preg_t counted_map[ARCH_REGS];
  logic mapped;
  logic mapped_twice;
  logic allocated;
  logic allocated_twice;
  logic released;
  logic [2:0] sets;

  always_ff @(posedge clk) begin
    if (rst) watched <= PREG_W'(free_watched % PHYS_REGS);
  end

  always_comb begin
    for (int e = 0; e < ROB_SIZE; e++) begin
      live[e] = SLOT_W'(e - int'(head)) < SLOT_W'(count) || count == POS_W'(ROB_SIZE);
    end
  end

  always_comb begin
    mapped = 1'b0;
    mapped_twice = 1'b0;
    for (int a = 0; a < ARCH_REGS; a++) begin
      counted_map[a] = u_rename.restoring ? u_rename.ckpt_read_data[a*PREG_W+:PREG_W]
          : u_rename.map_table[a];
      if (counted_map[a] == watched) begin
        mapped_twice = mapped_twice || mapped;
        mapped = 1'b1;
      end
    end
    allocated = 1'b0;
    allocated_twice = 1'b0;
    released = 1'b0;
    if (u_alloc.valid && u_alloc.ruop.uop.dst_valid && u_alloc.ruop.pdst == watched) begin
      allocated = 1'b1;
    end
    if (u_alloc.valid && u_alloc.ruop.release_valid && u_alloc.ruop.prelease == watched) begin
      released = 1'b1;
    end
    for (int e = 0; e < ROB_SIZE; e++) begin
      if (live[e] && e_dst[e] && e_pdst[e] == watched) begin
        allocated_twice = allocated_twice || allocated;
        allocated = 1'b1;
      end
      if (live[e] && e_release[e] && e_prelease[e] == watched) released = 1'b1;
    end
    sets = 3'(u_rename.free_regs[watched]) + 3'(mapped) + 3'(u_rename.draining[watched])
        + 3'((allocated || released) && !mapped);
  end

  always_comb begin
    if (started && !rst) begin
      a_partition : assert (sets == 3'd1);
      a_map_distinct : assert (!mapped_twice);
      a_no_double_allocate : assert (!allocated_twice);
    end
  end

  // REACHED STATES
  always_comb begin
    if (started && !rst) begin
      c_restore_with_younger : cover (squash && count != '0);
      c_free_list_empty : cover (u_rename.free_regs == '0 && u_rename.draining[watched]);
      c_chain_commit :
      cover (commit_valid[0] && e_dst[slot[0]] && !e_open[slot[0]]
                              && commit_valid[1] && e_prelease[slot[1]] == e_pdst[slot[0]]);
    end
  end

endmodule
