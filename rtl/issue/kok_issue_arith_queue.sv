// Out-of-order queue of the two integer pipes with oldest-first select.
module kok_issue_arith_queue
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    localparam int unsigned SLOT_W = $clog2(DEPTH),
    localparam int unsigned STARVE_LIMIT = 4,
    localparam int unsigned STARVE_W = $clog2(STARVE_LIMIT + 1)
) (
    input logic clk,
    input logic rst,
    input logic squash,
    input logic [COMMIT_WIDTH-1:0] commit_valid,
    input logic [ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH],

    input  logic  push,
    input  ruop_t push_ruop,
    output logic  push_ready,

    // select inputs, all registered state
    input logic                        select_enable,
    input logic        [PHYS_REGS-1:0] preg_ready,
    input bank_slots_t                 slots_used,
    input logic        [          1:0] mask_busy,      // v0 read two, three cycles on, taken
    input logic        [          1:0] spread_busy,    // spread read two, three cycles on, taken
    input logic                        r0_pipe,        // pipe whose first read is next cycle
    input logic        [LATE_DELAY:0]  delay_blocked,  // per start delay, its first read is taken

    output logic        sel_valid,
    output ruop_t       sel_ruop,
    output logic [1:0]  sel_delay,  // start delay, see start_delay()
    output logic        sel_pipe,
    output bank_slots_t sel_slots,

    output logic [PHYS_REGS-1:0] pregs,
    output logic [QUEUE_CREDIT_W-1:0] leaving,  // picked or dropped this cycle
    output logic                 starving  // only the oldest may go, other heads hold off
);

  ruop_t                      entries       [DEPTH];
  bank_slots_t                entry_slots   [DEPTH];
  logic        [   DEPTH-1:0] valid;
  logic        [   DEPTH-1:0] committed;
  logic        [   DEPTH-1:0] committing;
  logic        [   DEPTH-1:0] older         [DEPTH];  // older[i][j]: entry i is older than entry j
  logic        [   DEPTH-1:0] candidate;
  logic        [   DEPTH-1:0] sources_met;
  logic        [   DEPTH-1:0] oldest;
  logic                       oldest_waits;
  logic                       oldest_passed;
  logic                       hold_younger;
  logic        [STARVE_W-1:0] starve_count;
  logic        [   DEPTH-1:0] pick;
  logic        [   DEPTH-1:0] target_pipe;
  logic        [         1:0] delay         [DEPTH];
  logic        [   DEPTH-1:0] free_slot;
  logic        [  SLOT_W-1:0] push_slot;
  logic        [  SLOT_W-1:0] pick_slot;
  logic                       push_commit;

  function automatic logic sources_ready(ruop_t ruop, logic [PHYS_REGS-1:0] ready);
    return (!ruop.uop.src1_valid || ruop.uop.use_scalar || ready[ruop.psrc1])
        && (!ruop.uop.src2_valid || ready[ruop.psrc2])
        && (!ruop.uop.src3_valid || ready[ruop.psrc3])
        && (!ruop.uop.old_valid || ready[ruop.pold])
        && (!ruop.uop.mask_valid || ready[ruop.pmask]);
  endfunction

  function automatic logic pipe_allowed(unit_e unit, logic pipe);
    unique case (unit)
      UNIT_INT: return 1'b1;
      UNIT_ALU: return pipe == 1'(PIPE_ALU);
      UNIT_FXP: return pipe == 1'(PIPE_FXP);
      default:  return 1'b0;
    endcase
  endfunction

  // FREE SLOT
  always_comb begin
    free_slot = ~valid;
    push_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (free_slot[i]) push_slot = SLOT_W'(i);
    end
  end

  assign push_ready  = |free_slot;
  assign push_commit = committed_now(push_ruop.rob_idx, commit_valid, commit_rob_idx);

  // CANDIDATES
  // A micro-op that starts one cycle late has its first source read in the
  // slot after next and goes to the other pipe. One that starts two cycles
  // late goes back to the same pipe, two of its read cycles later.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      delay[i] = start_delay(entries[i].uop);
      target_pipe[i] = delay[i][0] ? !r0_pipe : r0_pipe;
      sources_met[i] = valid[i] && sources_ready(entries[i], preg_ready);
      candidate[i] = select_enable && sources_met[i] && pipe_allowed(
          entries[i].uop.unit, target_pipe[i]) && !delay_blocked[delay[i]] &&
          !(entries[i].uop.mask_valid && mask_busy[delay[i] == 2'(LATE_DELAY)]) &&
          !(spread_uop(entries[i].uop) && spread_busy[0]) &&
          !(delay[i] == 2'(LATE_DELAY) && spread_busy[1]) && slots_fit(slots_used, entry_slots[i]) &&
          (!hold_younger || oldest[i]);
    end
  end

  // STARVATION GUARD
  // Younger micro-ops can keep taking the bank slots that the oldest ready
  // one needs. After STARVE_LIMIT such cycles only the oldest may go, and the
  // slot table drains within SLOT_OFFSETS cycles.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      oldest[i] = valid[i];
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (valid[j] && older[j][i]) oldest[i] = 1'b0;
      end
    end
  end

  assign oldest_waits  = |(oldest & sources_met);
  assign oldest_passed = select_enable && oldest_waits && !(|(oldest & candidate));
  assign hold_younger  = starve_count == STARVE_W'(STARVE_LIMIT);
  assign starving      = hold_younger;

  // A cycle with select disabled holds the count. Clearing it there would
  // let a squash or a starving multiply head restart the guard every few
  // cycles and keep the oldest waiting past its bound.
  always_ff @(posedge clk) begin
    if (rst || !oldest_waits || |(oldest & pick)) starve_count <= '0;
    else if (oldest_passed && !hold_younger) starve_count <= starve_count + 1'b1;
  end

  // OLDEST FIRST
  always_comb begin
    pick_slot = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      pick[i] = candidate[i];
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (candidate[j] && older[j][i]) pick[i] = 1'b0;
      end
      if (pick[i]) pick_slot = SLOT_W'(i);
    end
  end

  assign sel_valid  = |pick;
  assign sel_ruop   = entries[pick_slot];
  assign sel_delay  = delay[pick_slot];
  assign sel_pipe   = target_pipe[pick_slot];
  assign sel_slots  = entry_slots[pick_slot];

  // COMMIT TRACKING
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      committing[i] = committed[i] ||
          committed_now(entries[i].rob_idx, commit_valid, commit_rob_idx);
    end
  end

  assign leaving = squash ? QUEUE_CREDIT_W'($countones(valid & (~committing | pick)))
      : QUEUE_CREDIT_W'(|pick);

  // FLAGS AND AGES
  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
      committed <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) older[i] <= '0;
    end else if (squash) begin
      valid <= valid & committing & ~pick;
      committed <= valid & committing & ~pick;
    end else begin
      valid <= valid & ~pick;
      committed <= committing;
      if (push) begin
        valid[push_slot] <= 1'b1;
        committed[push_slot] <= push_commit;
        older[push_slot] <= '0;
        for (int unsigned j = 0; j < DEPTH; j++) begin
          older[j][push_slot] <= valid[j] && !pick[j];
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push && !squash) begin
      entries[push_slot] <= push_ruop;
      entry_slots[push_slot] <= arith_slots(push_ruop);
    end
  end

  // BUSY REGISTERS
  always_comb begin
    pregs = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (valid[i]) pregs |= ruop_pregs(entries[i]);
    end
  end

endmodule
