// Unit testbench of rename and the reorder buffer connected together.
module kok_rename_rob_tb;

  import kok_pkg::*;
  import kok_exec_pkg::ruop_pregs;
  import kok_exec_pkg::group_pregs;

  localparam int INSN_RECORDS = 1024;
  localparam int UOP_RECORDS = 8192;
  localparam int MAX_REPORTED = 20;
  localparam int WATCHDOG_CYCLES = 20000;

  typedef enum int {
    K_ARITH,
    K_SAT,
    K_CHAIN,
    K_LOAD,
    K_FOF,
    K_STORE,
    K_SCALAR,
    K_ILLEGAL
  } kind_e;

  localparam int KINDS = 8;

  typedef enum int {
    F_NONE,
    F_FAULT,
    F_TRIM
  } fault_e;

  typedef enum int {
    P_FREE,
    P_HELD,
    P_RELEASED
  } pstate_e;

  typedef struct {
    kind_e kind;
    int uops;
    int fault;
    int fault_uop;
    int vd;
    int vs2;
    int vstart;  // -1 for a random one
    bit freeze;  // hold memory reports until the buffer fills
  } script_t;

  typedef struct {
    int uid;
    longint finish;
  } work_t;

  typedef struct {
    int uid;
    longint leave;
  } slot_t;

  typedef struct {
    int preg;
    int uid;
    longint unpin;  // -1 while waiting for the store to commit
  } pin_t;

  typedef struct {
    int uid;
    longint due;
    mem_done_t done;
  } report_t;

  `include "kok_rename_rob_units.svh"

  // TEST SETTINGS
  string test_name;
  int unsigned seed;
  int insn_target;
  int weights[KINDS];
  int fault_percent;
  int issue_delay_max;
  int vlsu_delay_max;
  int resp_ready_percent;
  int queue_hold_max;
  bit queue_freeze;  // hold one queue full for 400 cycles in every 1,000
  bit start_in_hold;  // start instructions before a squash, as queued dispatches do
  bit hold_squashed;
  bit force_start;
  int gap_percent;
  int reorder_percent;
  bit slow_phases;  // alternate fast and slow memory every 2,000 cycles
  int freeze_step;  // script step that holds memory reports until the buffer fills
  bit reports_frozen;
  longint freeze_start;
  int reset_period;
  script_t script[$];
  int script_pos;

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic int rnd(int range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (range <= 1) ? 0 : int'(rng_state % 64'(range));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic longint unsigned rnd64();
    return {32'(rnd(32'h7fff_ffff)), 32'(rnd(32'h7fff_ffff))};
  endfunction

  // ERRORS
  int errors;
  int trace;
  longint cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // INSTRUCTION RECORDS
  kind_e insn_kind[INSN_RECORDS];
  int insn_uops[INSN_RECORDS];
  int insn_first_uid[INSN_RECORDS];
  int insn_fault[INSN_RECORDS];
  int insn_fault_uop[INSN_RECORDS];
  cause_e insn_cause[INSN_RECORDS];
  int insn_vstart[INSN_RECORDS];
  logic [63:0] insn_tval[INSN_RECORDS];
  logic insn_vxsat[INSN_RECORDS];
  logic [63:0] insn_scalar[INSN_RECORDS];
  int insn_at_vlsu[INSN_RECORDS];
  int insn_commits[INSN_RECORDS];
  bit insn_squashed[INSN_RECORDS];

  // MICRO-OP RECORDS
  uop_t uop_rec[UOP_RECORDS];
  int uop_insn[UOP_RECORDS];
  int uop_tag[UOP_RECORDS];
  int uop_src1_tag[UOP_RECORDS];
  int uop_src2_tag[UOP_RECORDS];
  int uop_src3_tag[UOP_RECORDS];
  int uop_old_tag[UOP_RECORDS];
  int uop_old_uid[UOP_RECORDS];  // previous chain micro-op, or -1
  int uop_mask_tag[UOP_RECORDS];
  int uop_group_tag[UOP_RECORDS][MAX_UOPS];
  ruop_t uop_ruop[UOP_RECORDS];
  bit uop_renamed[UOP_RECORDS];
  bit uop_squashed[UOP_RECORDS];
  longint uop_done_cycle[UOP_RECORDS];

  int rob_uid[ROB_ENTRIES];
  int live_uids[$];  // renamed and not committed, in order
  int expected_resp[$];  // instructions owing a response, in order

  // ARCHITECTURAL MODEL
  int spec_tag[ARCH_REGS];
  int committed_tag[ARCH_REGS];
  int tag_preg[int];
  int prf_tag[PHYS_REGS];
  pstate_e pstate[PHYS_REGS];
  int next_tag;

  // EXECUTION MODEL
  work_t issue_work[$];
  work_t vlsu_work[$];
  pin_t pins[$];
  report_t reports[$];
  int arith_queue[$];
  int xlu_queue[$];
  longint xlu_last_finish;
  longint mem_last_finish;
  int issue_count[PHYS_REGS];
  int vlsu_count[PHYS_REGS];
  logic [PHYS_REGS-1:0] busy_seen;
  logic [PHYS_REGS-1:0] free_seen;
  logic [PHYS_REGS-1:0] issue_busy_late;  // the issue unit registers its busy OR
  logic [PHYS_REGS-1:0] held_now;  // named by a micro-op in issue or the load-store unit
  logic [PHYS_REGS-1:0] held_before;

  // ISSUE QUEUE MODEL
  // An entry leaves its queue at a random time, or when a squash drops it,
  // and its credit is returned in the next cycle.
  slot_t queue_slots[QUEUES][$];
  int renamed_pending[$];  // accepted by rename, not yet at the reorder buffer

  // SEQUENCER MODEL
  int next_insn;
  int next_uid;
  int current_insn;
  int current_uop;
  bit wait_trap;
  int wait_response;
  int insns_done;
  longint last_progress;

  // COVERAGE
  int cover_traps;
  int cover_illegal;
  int cover_trims;
  int cover_squashes;
  int cover_empty_mid;
  int cover_one_free;
  int cover_scalar;
  int cover_vxsat;
  int cover_backpressure;
  int cover_resets;
  int cover_rob_full;
  int cover_ckpt_full;
  int cover_dual_commit;
  int cover_reclaim;
  int cover_starved_restore;
  bit hold_seen;
  bit starved_at_hold;  // free list at most one register when the trap began
  int cover_younger_squashed;
  int cover_group_release;
  int cover_load_traps;
  int cover_fof_traps;
  int cover_queue_full[QUEUES];
  int cover_squash_queue_return;
  int cover_squash_rob_return;
  int cover_squash_in_flight;
  int cover_reset_in_use;
  int cover_squash_mem_first;
  int cover_squash_leave_and_drop;
  int cover_first_cycle_accept;

  // MODEL RESET
  function automatic void model_reset();
    for (int a = 0; a < ARCH_REGS; a++) begin
      spec_tag[a] = a;
      committed_tag[a] = a;
      tag_preg[a] = a;
    end
    for (int p = 0; p < PHYS_REGS; p++) begin
      prf_tag[p] = (p < ARCH_REGS) ? p : -1;
      pstate[p] = (p < ARCH_REGS) ? P_HELD : P_FREE;
      issue_count[p] = 0;
      vlsu_count[p] = 0;
    end
    next_tag = ARCH_REGS;
    live_uids.delete();
    expected_resp.delete();
    issue_work.delete();
    vlsu_work.delete();
    pins.delete();
    reports.delete();
    arith_queue.delete();
    xlu_queue.delete();
    for (int q = 0; q < QUEUES; q++) queue_slots[q].delete();
    renamed_pending.delete();
    issue_busy_late = '0;
    held_now = '0;
    held_before = '0;
    xlu_last_finish = 0;
    mem_last_finish = 0;
    current_insn = -1;
    wait_trap = 1'b0;
    wait_response = -1;
    reports_frozen = 1'b0;
    hold_seen = 1'b0;
    starved_at_hold = 1'b0;
    busy_seen = '0;
    free_seen = '0;
    for (int p = ARCH_REGS; p < PHYS_REGS; p++) free_seen[p] = 1'b1;
  endfunction

  // INSTRUCTION GENERATION
  function automatic kind_e pick_kind();
    int total = 0;
    int pick;
    for (int k = 0; k < KINDS; k++) total += weights[k];
    pick = rnd(total);
    for (int k = 0; k < KINDS; k++) begin
      if (pick < weights[k]) return kind_e'(k);
      pick -= weights[k];
    end
    return K_ARITH;
  endfunction

  function automatic int pick_group();
    int sizes[4] = '{1, 2, 4, 8};
    return sizes[rnd(4)];
  endfunction

  function automatic int aligned(int group);
    return group * rnd(ARCH_REGS / group);
  endfunction

  function automatic void generate_insn(script_t spec);
    int id = next_insn % INSN_RECORDS;
    int n = spec.uops;
    int vd = (spec.vd >= 0) ? spec.vd : aligned(n);
    int vs1 = aligned(n);
    int vs2 = (spec.vs2 >= 0) ? spec.vs2 : aligned(n);
    int start_tag[ARCH_REGS];
    unit_e unit;

    if (spec.kind == K_CHAIN && spec.vd < 0) vd = rnd(ARCH_REGS);
    if (spec.kind == K_CHAIN) vs1 = rnd(ARCH_REGS);
    start_tag = spec_tag;

    unique case (spec.kind)
      K_ARITH: unit = unit_e'(rnd(5));
      K_SAT: unit = UNIT_FXP;
      K_CHAIN: unit = chance(50) ? UNIT_XLU : UNIT_INT;
      K_LOAD, K_FOF, K_STORE: unit = UNIT_MEM;
      K_SCALAR: unit = UNIT_XLU;
      default: unit = UNIT_NONE;
    endcase

    insn_kind[id] = spec.kind;
    insn_uops[id] = n;
    insn_first_uid[id] = next_uid;
    insn_fault[id] = spec.fault;
    insn_fault_uop[id] = spec.fault_uop;
    insn_vxsat[id] = 1'b0;
    insn_scalar[id] = '0;
    insn_at_vlsu[id] = 0;
    insn_commits[id] = 0;
    insn_squashed[id] = 1'b0;
    insn_cause[id] = CAUSE_ILLEGAL_INSN;
    insn_vstart[id] = 0;
    insn_tval[id] = rnd64();
    if (spec.kind == K_STORE) begin
      insn_cause[id] = chance(50) ? CAUSE_STORE_PAGE_FAULT : CAUSE_STORE_ACCESS;
    end else begin
      insn_cause[id] = chance(50) ? CAUSE_LOAD_PAGE_FAULT : CAUSE_LOAD_ACCESS;
    end
    if (spec.fault == F_TRIM) insn_vstart[id] = 1 + rnd(100);
    else if (spec.fault == F_FAULT && spec.kind != K_FOF) insn_vstart[id] = rnd(200);
    if (spec.vstart >= 0) insn_vstart[id] = spec.vstart;
    if (spec.kind == K_ILLEGAL) begin
      insn_cause[id]  = CAUSE_ILLEGAL_INSN;
      insn_vstart[id] = rnd(64);
      insn_tval[id]   = 64'(rnd(32'h7fff_ffff));
    end

    for (int k = 0; k < n; k++) begin
      int   uid;
      uop_t u;
      uid = next_uid % UOP_RECORDS;
      u   = '0;
      next_uid++;
      u.op = OP_ADD;
      u.unit = unit;
      u.first = (k == 0);
      u.last = (k == n - 1);
      u.index = UOP_IDX_W'(k);
      u.sew = sew_e'(rnd(4));
      u.lmul = lmul_e'($clog2(n));
      u.vl = VL_W'(rnd(VLEN));
      u.vxrm = vxrm_e'(rnd(4));
      u.resp_kind = RESP_DONE;
      u.mask_valid = chance(30);
      u.old_valid = chance(50);
      unique case (spec.kind)
        K_ARITH, K_SAT: begin
          u.dst_valid = 1'b1;
          u.dst = AREG_W'(vd + k);
          u.src1_valid = chance(60);
          u.src1 = AREG_W'(vs1 + k);
          u.src2_valid = 1'b1;
          u.src2 = AREG_W'(vs2 + k);
          u.exec_commit = (spec.kind == K_SAT);
          u.op = (spec.kind == K_SAT) ? OP_SADD : OP_ADD;
        end
        K_CHAIN: begin
          u.dst_valid = 1'b1;
          u.dst_chain = (k < n - 1);
          u.dst = AREG_W'(vd);
          u.src1_valid = 1'b1;
          u.src1 = AREG_W'(vs1);
          u.src2_valid = 1'b1;
          u.src2 = AREG_W'(vs2 + k);
          u.old_valid = 1'b1;
          u.op = OP_REDSUM;
        end
        K_LOAD, K_FOF: begin
          u.dst_valid = 1'b1;
          u.dst = AREG_W'(vd + k);
          u.src1_valid = chance(40);
          u.src1 = AREG_W'(vs2 + k);
          u.op = OP_LOAD;
          u.umop = (spec.kind == K_FOF) ? UMOP_FOF : UMOP_NORMAL;
          u.group_valid = chance(40);
        end
        K_STORE: begin
          u.src3_valid = 1'b1;
          u.group_valid = chance(40);
          u.src3 = AREG_W'(vd + k);
          u.src1_valid = chance(40);
          u.src1 = AREG_W'(vs2 + k);
          u.store = 1'b1;
          u.old_valid = 1'b0;
          u.op = OP_STORE;
        end
        K_SCALAR: begin
          u.src2_valid = 1'b1;
          u.src2 = AREG_W'(vs2);
          u.exec_commit = 1'b1;
          u.resp_kind = RESP_SCALAR;
          u.old_valid = 1'b0;
          u.mask_valid = 1'b0;
          u.op = OP_MV_X_S;
        end
        default: begin
          u.illegal = 1'b1;
          u.op = OP_ILLEGAL;
          u.old_valid = 1'b0;
          u.mask_valid = 1'b0;
          u.scalar = insn_tval[id];
          u.vstart = VL_W'(insn_vstart[id]);
          u.resp_kind = RESP_TRAP;
        end
      endcase
      // A source group of 1 to 8 registers from an aligned base, as an index
      // group or the field registers of a segment store.
      if (u.group_valid) begin
        int count = 1 + rnd(MAX_UOPS);
        u.group_count = (UOP_IDX_W + 1)'(count);
        u.group_base  = AREG_W'(rnd(ARCH_REGS - count + 1));
      end
      for (int g = 0; g < MAX_UOPS; g++)
      uop_group_tag[uid][g] = start_tag[(u.group_base+g)%ARCH_REGS];
      uop_rec[uid] = u;
      uop_insn[uid] = id;
      uop_renamed[uid] = 1'b0;
      uop_squashed[uid] = 1'b0;
      uop_done_cycle[uid] = -1;
      uop_src1_tag[uid] = start_tag[u.src1];
      uop_src2_tag[uid] = start_tag[u.src2];
      uop_src3_tag[uid] = start_tag[u.src3];
      uop_mask_tag[uid] = start_tag[0];
      uop_old_uid[uid] = -1;
      uop_old_tag[uid] = start_tag[u.dst];
      if (spec.kind == K_CHAIN && k > 0) begin
        uop_old_uid[uid] = (uid + UOP_RECORDS - 1) % UOP_RECORDS;
        uop_old_tag[uid] = uop_tag[uop_old_uid[uid]];
      end
      uop_tag[uid] = -1;
      if (u.dst_valid) begin
        uop_tag[uid] = next_tag++;
        if (!u.dst_chain) spec_tag[u.dst] = uop_tag[uid];
      end
    end

    next_insn++;
  endfunction

  function automatic script_t random_spec();
    script_t spec;
    spec.kind = pick_kind();
    spec.uops = pick_group();
    spec.fault = F_NONE;
    spec.fault_uop = 0;
    spec.vd = -1;
    spec.vs2 = -1;
    spec.vstart = -1;
    spec.freeze = 1'b0;
    if (spec.kind == K_CHAIN && spec.uops == 1) spec.uops = 2;
    if (spec.kind == K_SCALAR || spec.kind == K_ILLEGAL) spec.uops = 1;
    if (spec.kind == K_LOAD || spec.kind == K_STORE) begin
      if (chance(fault_percent)) spec.fault = F_FAULT;
      spec.fault_uop = rnd(spec.uops);
    end
    if (spec.kind == K_FOF) spec.fault = rnd(3);
    return spec;
  endfunction

  // PORT CHECKS AT RENAME
  function automatic void check_rename(int uid, ruop_t r);
    uop_t u = uop_rec[uid];
    if (r.uop != u) fail($sformatf("uop %0d changed through rename", uid));
    if (u.src1_valid && r.psrc1 != PREG_W'(tag_preg[uop_src1_tag[uid]]))
      fail($sformatf("uop %0d src1 v%0d mapped to p%0d", uid, u.src1, r.psrc1));
    if (u.src2_valid && r.psrc2 != PREG_W'(tag_preg[uop_src2_tag[uid]]))
      fail($sformatf("uop %0d src2 v%0d mapped to p%0d", uid, u.src2, r.psrc2));
    if (u.src3_valid && r.psrc3 != PREG_W'(tag_preg[uop_src3_tag[uid]]))
      fail($sformatf("uop %0d src3 v%0d mapped to p%0d", uid, u.src3, r.psrc3));
    if (u.mask_valid && r.pmask != PREG_W'(tag_preg[uop_mask_tag[uid]]))
      fail($sformatf("uop %0d mask mapped to p%0d", uid, r.pmask));
    for (int g = 0; g < MAX_UOPS; g++) begin
      bit named = u.group_valid && g < int'(u.group_count);
      if (r.pgroup_valid[g] != named)
        fail($sformatf("uop %0d pgroup_valid %b", uid, r.pgroup_valid));
      if (named && r.pgroup[g] != PREG_W'(tag_preg[uop_group_tag[uid][g]]))
        fail($sformatf("uop %0d group v%0d mapped to p%0d", uid, u.group_base + g, r.pgroup[g]));
    end
    if (u.dst_valid) begin
      if (r.pold != PREG_W'(tag_preg[uop_old_tag[uid]]))
        fail($sformatf("uop %0d old destination p%0d", uid, r.pold));
      if (!r.release_valid || r.prelease != r.pold)
        fail($sformatf("uop %0d releases p%0d", uid, r.prelease));
      if (pstate[r.pdst] != P_FREE)
        fail($sformatf("uop %0d allocated p%0d that is not free", uid, r.pdst));
      if (issue_count[r.pdst] != 0 || vlsu_count[r.pdst] != 0)
        fail($sformatf("uop %0d allocated busy p%0d", uid, r.pdst));
      pstate[r.pdst] = P_HELD;
      if (trace)
        $display(
            "%0d alloc p%0d uop %0d insn %0d kind %0d tag %0d",
            cycle,
            r.pdst,
            uid,
            uop_insn[uid],
            insn_kind[uop_insn[uid]],
            uop_tag[uid]
        );
      prf_tag[r.pdst] = uop_tag[uid];
      tag_preg[uop_tag[uid]] = r.pdst;
    end else if (r.release_valid) begin
      fail($sformatf("uop %0d without destination releases p%0d", uid, r.prelease));
    end
  endfunction

  // REGISTERS A MICRO-OP HOLDS
  function automatic void hold_regs(int uid, bit vlsu_side, int delta);
    uop_t  u = uop_rec[uid];
    ruop_t r = uop_ruop[uid];
    if (u.src1_valid) adjust(r.psrc1, vlsu_side, delta);
    if (u.src2_valid) adjust(r.psrc2, vlsu_side, delta);
    if (u.src3_valid && !(vlsu_side && u.store)) adjust(r.psrc3, vlsu_side, delta);
    if (u.mask_valid) adjust(r.pmask, vlsu_side, delta);
    if (u.old_valid && u.dst_valid) adjust(r.pold, vlsu_side, delta);
    if (u.dst_valid) adjust(r.pdst, vlsu_side, delta);
    for (int g = 0; g < MAX_UOPS; g++) if (r.pgroup_valid[g]) adjust(r.pgroup[g], vlsu_side, delta);
  endfunction

  function automatic void adjust(logic [PREG_W-1:0] p, bit vlsu_side, int delta);
    if (vlsu_side) vlsu_count[p] += delta;
    else issue_count[p] += delta;
    if (issue_count[p] < 0 || vlsu_count[p] < 0)
      fail($sformatf("busy count of p%0d below zero", p));
  endfunction

  // Operands are checked when read, so a register reused too early shows
  // up as a wrong tag.
  function automatic void check_operands(int uid, bit vlsu_side);
    uop_t  u = uop_rec[uid];
    ruop_t r = uop_ruop[uid];
    if (u.src1_valid && prf_tag[r.psrc1] != uop_src1_tag[uid])
      fail($sformatf(
           "uop %0d src1 read p%0d holding tag %0d, expected %0d",
           uid,
           r.psrc1,
           prf_tag[r.psrc1],
           uop_src1_tag[uid]
           ));
    if (u.src2_valid && prf_tag[r.psrc2] != uop_src2_tag[uid])
      fail($sformatf(
           "uop %0d src2 read p%0d holding tag %0d, expected %0d",
           uid,
           r.psrc2,
           prf_tag[r.psrc2],
           uop_src2_tag[uid]
           ));
    if (u.src3_valid && !(vlsu_side && u.store) && prf_tag[r.psrc3] != uop_src3_tag[uid])
      fail($sformatf(
           "uop %0d src3 read p%0d holding tag %0d, expected %0d",
           uid,
           r.psrc3,
           prf_tag[r.psrc3],
           uop_src3_tag[uid]
           ));
    if (u.old_valid && u.dst_valid && prf_tag[r.pold] != uop_old_tag[uid])
      fail($sformatf(
           "uop %0d read old p%0d holding tag %0d, expected %0d",
           uid,
           r.pold,
           prf_tag[r.pold],
           uop_old_tag[uid]
           ));
    if (u.mask_valid && prf_tag[r.pmask] != uop_mask_tag[uid])
      fail($sformatf("uop %0d read mask p%0d", uid, r.pmask));
    for (int g = 0; g < MAX_UOPS; g++) begin
      if (r.pgroup_valid[g] && prf_tag[r.pgroup[g]] != uop_group_tag[uid][g])
        fail($sformatf(
             "uop %0d group read p%0d holding tag %0d, expected %0d",
             uid,
             r.pgroup[g],
             prf_tag[r.pgroup[g]],
             uop_group_tag[uid][g]
             ));
    end
    if (u.dst_valid && prf_tag[r.pdst] != uop_tag[uid])
      fail($sformatf("uop %0d destination p%0d reallocated", uid, r.pdst));
  endfunction

  // ISSUE SIDE
  function automatic void issue_accept(int uid);
    work_t w;
    uop_t  u = uop_rec[uid];
    w.uid = uid;
    w.finish = cycle + 1 + rnd(issue_delay_max);
    if (u.unit == UNIT_XLU) begin
      if (w.finish <= xlu_last_finish) w.finish = xlu_last_finish + 1;
      xlu_last_finish = w.finish;
    end
    if (u.unit == UNIT_MEM) begin
      if (w.finish <= mem_last_finish) w.finish = mem_last_finish + 1;
      mem_last_finish = w.finish;
    end
    hold_regs(uid, 1'b0, 1);
    issue_work.push_back(w);
    queue_push(uid);
  endfunction

  function automatic bit queue_frozen(int q);
    return queue_freeze && (cycle % 1000) < 400 && int'((cycle / 1000) % QUEUES) == q;
  endfunction

  function automatic void queue_push(int uid);
    slot_t slot;
    int q = int'(unit_queue(uop_rec[uid].unit));
    if (queue_slots[q].size() >= int'(queue_depth(queue_e'(q))))
      fail($sformatf("uop %0d sent to queue %0d, which is full", uid, q));
    slot.uid = uid;
    slot.leave = cycle + 1 + rnd(queue_hold_max + 1);
    queue_slots[q].push_back(slot);
  endfunction

  // Entries leave at their time unless the queue is frozen, and squashed
  // entries leave at once. The count is returned in the next cycle.
  function automatic void drive_queue_credits();
    for (int q = 0; q < QUEUES; q++) begin
      slot_t kept[$];
      int left = 0;
      int dropped = 0;
      foreach (queue_slots[q][i]) begin
        if (uop_squashed[queue_slots[q][i].uid]) dropped++;
        else if (queue_slots[q][i].leave <= cycle && !queue_frozen(q)) left++;
        else kept.push_back(queue_slots[q][i]);
      end
      if (left != 0 && dropped != 0) cover_squash_leave_and_drop++;
      left += dropped;
      queue_slots[q] = kept;
      issue_in.credit[q] <= QUEUE_CREDIT_W'(left);
    end
  endfunction

  // Every credit is with rename, in a queue, in the output register or
  // on its way back.
  function automatic void check_credits();
    int in_flight;
    int expected;
    for (int q = 0; q < QUEUES; q++) begin
      in_flight = (rob_alloc.valid && issue_in.valid
                   && unit_queue(issue_in.ruop.uop.unit) == queue_e'(q)) ? 1 : 0;
      expected = int'(queue_depth(queue_e'(q))) - queue_slots[q].size() - int'(issue_in.credit[q])
          - in_flight;
      if (int'(u_rename.queue_credit[q]) != expected)
        fail($sformatf("queue %0d credit %0d, expected %0d", q, u_rename.queue_credit[q], expected));
      if (u_rename.queue_credit[q] == '0 && uop_if.valid
          && uop_if.uop.unit != UNIT_NONE && unit_queue(uop_if.uop.unit) == queue_e'(q)) begin
        cover_queue_full[q]++;
        if (uop_if.ready) fail($sformatf("rename ready with no credit for queue %0d", q));
      end
    end
    expected = ROB_ENTRIES - int'(u_rob.count) - int'(rob_alloc.credit) - (rob_alloc.valid ? 1 : 0);
    if (int'(u_rename.rob_credit) != expected)
      fail($sformatf("reorder buffer credit %0d, expected %0d", u_rename.rob_credit, expected));
    if (ctrl.squash) begin
      if (issue_in.credit != '0) cover_squash_queue_return++;
      if (rob_alloc.credit != '0) cover_squash_rob_return++;
      if (rob_alloc.valid) cover_squash_in_flight++;
      if (rob_alloc.valid && rob_alloc.ruop.uop.first && rob_alloc.ruop.uop.unit == UNIT_MEM
          && rob_alloc.ruop.uop.dst_valid)
        cover_squash_mem_first++;
    end
  endfunction

  function automatic void vlsu_accept(int uid);
    work_t w;
    uop_t u = uop_rec[uid];
    int id = uop_insn[uid];
    report_t rep;
    w.uid = uid;
    w.finish = cycle + 1 + rnd(vlsu_delay_max);
    hold_regs(uid, 1'b1, 1);
    vlsu_work.push_back(w);
    if (u.store && u.src3_valid) begin
      pin_t pin;
      pin.preg  = uop_ruop[uid].psrc3;
      pin.uid   = uid;
      pin.unpin = -1;
      vlsu_count[pin.preg]++;
      pins.push_back(pin);
    end
    insn_at_vlsu[id]++;
    rep.uid = uid;
    rep.due = cycle + 1 + rnd(vlsu_delay_max);
    rep.done = '0;
    rep.done.cause = insn_cause[id];
    rep.done.vstart = VL_W'(insn_vstart[id]);
    rep.done.tval = insn_tval[id];
    if (u.store) begin
      rep.done.rob_idx = uop_ruop[uid].rob_idx;
      rep.done.count   = 1;
      rep.done.fault   = (insn_fault[id] == F_FAULT) && (int'(u.index) == insn_fault_uop[id]);
      reports.push_back(rep);
    end else if (u.last) begin
      rep.done.rob_idx = uop_ruop[uid].rob_idx;
      rep.done.count = (UOP_IDX_W + 1)'(insn_uops[id]);
      rep.done.fault = (insn_fault[id] == F_FAULT);
      rep.done.trim = (insn_fault[id] == F_TRIM);
      if (insn_at_vlsu[id] != insn_uops[id]) fail("load report before every micro-op");
      reports.push_back(rep);
    end
  endfunction

  function automatic void advance_execution();
    work_t remaining[$];
    pin_t  pins_left[$];

    foreach (issue_work[i]) begin
      int uid;
      uid = issue_work[i].uid;
      if (issue_work[i].finish > cycle) begin
        remaining.push_back(issue_work[i]);
        continue;
      end
      check_operands(uid, 1'b0);
      hold_regs(uid, 1'b0, -1);
      if (uop_squashed[uid]) continue;
      if (uop_rec[uid].unit == UNIT_MEM) vlsu_accept(uid);
      else if (uop_rec[uid].unit == UNIT_XLU && uop_rec[uid].exec_commit) xlu_queue.push_back(uid);
      else if (uop_rec[uid].exec_commit) arith_queue.push_back(uid);
    end
    issue_work = remaining;

    remaining.delete();
    foreach (vlsu_work[i]) begin
      if (vlsu_work[i].finish > cycle) begin
        remaining.push_back(vlsu_work[i]);
        continue;
      end
      check_operands(vlsu_work[i].uid, 1'b1);
      hold_regs(vlsu_work[i].uid, 1'b1, -1);
    end
    vlsu_work = remaining;

    foreach (pins[i]) begin
      if (pins[i].unpin >= 0 && pins[i].unpin <= cycle) begin
        // Store data is read while it drains, so it is checked at the unpin.
        if (prf_tag[pins[i].preg] != uop_src3_tag[pins[i].uid])
          fail($sformatf(
               "store uop %0d drained p%0d holding tag %0d",
               pins[i].uid,
               pins[i].preg,
               prf_tag[pins[i].preg]
               ));
        vlsu_count[pins[i].preg]--;
      end else begin
        pins_left.push_back(pins[i]);
      end
    end
    pins = pins_left;
  endfunction

  // COMMIT
  function automatic void observe_commit(int slot);
    int idx = int'(ctrl.commit_rob_idx[slot]);
    int uid = rob_uid[idx];
    int id = uop_insn[uid];
    uop_t u = uop_rec[uid];
    ruop_t r = uop_ruop[uid];
    int last_uid = (insn_first_uid[id] + insn_uops[id] - 1) % UOP_RECORDS;

    if (live_uids.size() == 0 || live_uids[0] != uid) begin
      fail($sformatf("commit of rob %0d out of order", idx));
      return;
    end
    void'(live_uids.pop_front());
    insn_commits[id]++;
    if (!uop_renamed[last_uid]) fail($sformatf("uop %0d committed before its last micro-op", uid));
    if ((u.exec_commit || u.unit == UNIT_MEM)
        && (uop_done_cycle[uid] < 0 || uop_done_cycle[uid] >= cycle))
      fail($sformatf("uop %0d committed before completion", uid));
    if (commit.slot[slot].release_valid != r.release_valid
        || (r.release_valid && commit.slot[slot].prelease != r.prelease))
      fail($sformatf("uop %0d commit slot release mismatch", uid));
    if (r.release_valid) begin
      if (r.prelease != PREG_W'(tag_preg[uop_old_tag[uid]]))
        fail($sformatf("uop %0d releases the wrong register", uid));
      if (pstate[r.prelease] != P_HELD)
        fail($sformatf("uop %0d releases p%0d twice", uid, r.prelease));
      pstate[r.prelease] = P_RELEASED;
      if (trace) $display("%0d release p%0d by uop %0d", cycle, r.prelease, uid);
    end
    if (u.dst_valid && !u.dst_chain) committed_tag[u.dst] = uop_tag[uid];
    foreach (pins[i]) begin
      if (pins[i].uid == uid && pins[i].unpin < 0) pins[i].unpin = cycle + 1 + rnd(vlsu_delay_max);
    end
    if (u.last) expected_resp.push_back(id);
    last_progress = cycle;
  endfunction

  // SQUASH
  function automatic void observe_squash();
    int faulting;
    report_t kept[$];
    int arith_kept[$];
    int xlu_kept[$];
    cover_squashes++;
    hold_squashed = 1'b1;
    if (live_uids.size() > 0 || current_insn >= 0) cover_younger_squashed++;
    if (starved_at_hold && (current_insn >= 0 || u_rename.defer_valid != '0))
      cover_starved_restore++;
    if (expected_resp.size() == 0) begin
      fail("squash without a committed faulting instruction");
      faulting = -1;
    end else begin
      faulting = expected_resp[$];
      if (insn_fault[faulting] != F_FAULT || !(insn_kind[faulting] inside {K_LOAD, K_FOF, K_STORE}))
        fail($sformatf("squash after instruction %0d that has no fault", faulting));
    end
    foreach (live_uids[i]) begin
      int uid;
      uid = live_uids[i];
      uop_squashed[uid] = 1'b1;
      insn_squashed[uop_insn[uid]] = 1'b1;
      if (uop_rec[uid].dst_valid) begin
        if (pstate[uop_ruop[uid].pdst] != P_HELD) fail("squashed register not held");
        pstate[uop_ruop[uid].pdst] = P_RELEASED;
        if (trace) $display("%0d squash p%0d of uop %0d", cycle, uop_ruop[uid].pdst, uid);
      end
    end
    live_uids.delete();
    if (current_insn >= 0) begin
      insn_squashed[current_insn] = 1'b1;
      for (int k = current_uop; k < insn_uops[current_insn]; k++) begin
        uop_squashed[(insn_first_uid[current_insn]+k)%UOP_RECORDS] = 1'b1;
      end
      current_insn = -1;
    end
    foreach (reports[i]) if (!uop_squashed[reports[i].uid]) kept.push_back(reports[i]);
    reports = kept;
    foreach (arith_queue[i])
    if (!uop_squashed[arith_queue[i]]) arith_kept.push_back(arith_queue[i]);
    arith_queue = arith_kept;
    foreach (xlu_queue[i]) if (!uop_squashed[xlu_queue[i]]) xlu_kept.push_back(xlu_queue[i]);
    xlu_queue = xlu_kept;
    foreach (pins[i]) begin
      if (uop_squashed[pins[i].uid]) pins[i].unpin = cycle + 1 + rnd(vlsu_delay_max);
    end
    spec_tag = committed_tag;
    if (wait_response >= 0 && insn_squashed[wait_response]) wait_response = -1;
  endfunction

  // RESPONSES
  function automatic void check_map_exact();
    for (int a = 0; a < ARCH_REGS; a++) begin
      if (u_rename.map_table[a] != PREG_W'(tag_preg[committed_tag[a]]))
        fail($sformatf(
             "map of v%0d is p%0d, expected p%0d",
             a,
             u_rename.map_table[a],
             tag_preg[committed_tag[a]]
             ));
    end
  endfunction

  function automatic void check_architectural();
    for (int a = 0; a < ARCH_REGS; a++) begin
      int p;
      p = tag_preg[committed_tag[a]];
      if (prf_tag[p] != committed_tag[a] || pstate[p] != P_HELD)
        fail($sformatf("architectural v%0d lost its register p%0d", a, p));
    end
  endfunction

  function automatic void observe_response();
    int id;
    resp_kind_e kind = RESP_DONE;
    logic [63:0] data = '0;
    if (expected_resp.size() == 0) begin
      fail("response without a committed instruction");
      return;
    end
    id = expected_resp.pop_front();
    unique case (insn_kind[id])
      K_SCALAR: begin
        kind = RESP_SCALAR;
        data = insn_scalar[id];
      end
      K_ILLEGAL: kind = RESP_TRAP;
      K_LOAD, K_STORE: kind = (insn_fault[id] == F_FAULT) ? RESP_TRAP : RESP_DONE;
      K_FOF: begin
        kind = RESP_DONE;
        if (insn_fault[id] == F_FAULT) kind = RESP_TRAP;
        if (insn_fault[id] == F_TRIM) kind = RESP_VL;
        data = 64'(insn_vstart[id]);
      end
      default: kind = RESP_DONE;
    endcase
    if (resp_kind != kind) begin
      fail($sformatf("instruction %0d responded %0d, expected %0d", id, resp_kind, kind));
    end else if ((kind == RESP_SCALAR || kind == RESP_VL) && resp_data != data) begin
      fail($sformatf("instruction %0d response data %h, expected %h", id, resp_data, data));
    end else if (kind == RESP_TRAP && (resp_cause != insn_cause[id]
                 || resp_vstart != VL_W'(insn_vstart[id]) || resp_tval != insn_tval[id])) begin
      fail($sformatf("instruction %0d trap cause %0d vstart %0d", id, resp_cause, resp_vstart));
    end
    if (kind != RESP_TRAP && (resp_cause != '0 || resp_vstart != '0 || resp_tval != '0)) begin
      fail($sformatf("instruction %0d response carries trap fields", id));
    end
    if ((kind == RESP_DONE || kind == RESP_TRAP) && resp_data != '0) begin
      fail($sformatf("instruction %0d response data %h where none is due", id, resp_data));
    end
    if (resp_vxsat != insn_vxsat[id]) fail($sformatf("instruction %0d vxsat wrong", id));
    if (ctrl.trap_taken != (kind == RESP_TRAP)) fail("trap_taken does not match the response");
    if (insn_commits[id] != insn_uops[id])
      fail($sformatf(
           "instruction %0d responded after %0d of its %0d micro-ops committed",
           id,
           insn_commits[id],
           insn_uops[id]
           ));
    if (kind == RESP_TRAP) begin
      if (insn_kind[id] == K_ILLEGAL) cover_illegal++;
      if (insn_kind[id] == K_LOAD) cover_load_traps++;
      if (insn_kind[id] == K_FOF) cover_fof_traps++;
      else cover_traps++;
      wait_trap = 1'b0;
      check_map_exact();
    end
    if (kind == RESP_VL) cover_trims++;
    if (kind == RESP_SCALAR) cover_scalar++;
    if (resp_vxsat) cover_vxsat++;
    if (wait_response == id) wait_response = -1;
    if (live_uids.size() == 0 || uop_rec[live_uids[0]].first) check_architectural();
    insns_done++;
    last_progress = cycle;
  endfunction

  // FREE LIST OBSERVATION
  function automatic void observe_free();
    logic [PHYS_REGS-1:0] free_now = u_rename.free_regs;
    for (int p = 0; p < PHYS_REGS; p++) begin
      if (free_now[p] && !free_seen[p]) begin
        if (pstate[p] != P_RELEASED) fail($sformatf("p%0d freed but never released", p));
        if (busy_seen[p]) fail($sformatf("p%0d freed while busy", p));
        if (held_before[p]) fail($sformatf("p%0d freed while a micro-op named it", p));
        pstate[p] = P_FREE;
        if (trace) $display("%0d free p%0d", cycle, p);
      end
      if (free_now[p] != (pstate[p] == P_FREE))
        fail($sformatf("p%0d free bit %0d disagrees with the model", p, free_now[p]));
    end
    free_seen = free_now;
    busy_seen = preg.issue_busy | preg.vlsu_busy;
  endfunction

  // Holders in the cycle that ends now, for the free check one cycle on.
  function automatic void record_holders();
    held_before = held_now;
    held_now = '0;
    for (int p = 0; p < PHYS_REGS; p++) held_now[p] = issue_count[p] != 0 || vlsu_count[p] != 0;
  endfunction

  // SEQUENCER
  function automatic void drive_sequencer();
    if (!ctrl.trap_hold) hold_squashed = 1'b0;
    if (current_insn < 0 && !wait_trap && wait_response < 0
        && (!ctrl.trap_hold || (start_in_hold && !hold_squashed && chance(50)))
        && next_insn < insn_target && (force_start || !chance(
            gap_percent
        ))) begin
      script_t spec;
      if (script_pos < script.size()) begin
        spec = script[script_pos];
        if (script_pos == freeze_step || spec.freeze) begin
          reports_frozen = 1'b1;
          freeze_start   = cycle;
        end
        script_pos++;
      end else begin
        spec = random_spec();
      end
      current_insn = next_insn % INSN_RECORDS;
      current_uop  = 0;
      generate_insn(spec);
      if (spec.kind == K_ILLEGAL) wait_trap = 1'b1;
      if (spec.kind == K_FOF) wait_response = current_insn;
    end
    if (current_insn >= 0) begin
      uop_if.valid <= 1'b1;
      uop_if.uop   <= uop_rec[(insn_first_uid[current_insn]+current_uop)%UOP_RECORDS];
    end else begin
      uop_if.valid <= 1'b0;
      uop_if.uop   <= '0;
    end
  endfunction

  // COMPLETION PORTS
  function automatic void drive_completions();
    int pick;
    arith_done.valid <= 1'b0;
    arith_done.done <= '0;
    xlu_done.valid <= 1'b0;
    xlu_done.done <= '0;
    mem_done.valid <= 1'b0;
    mem_done.done <= '0;
    if (arith_queue.size() > 0 && chance(70)) begin
      int uid;
      exec_done_t d;
      uid = arith_queue.pop_front();
      d = '0;
      d.rob_idx = uop_ruop[uid].rob_idx;
      d.vxsat = chance(30);
      insn_vxsat[uop_insn[uid]] |= d.vxsat;
      uop_done_cycle[uid] = cycle + 1;
      arith_done.valid <= 1'b1;
      arith_done.done  <= d;
    end
    if (xlu_queue.size() > 0 && chance(70)) begin
      int uid;
      exec_done_t d;
      uid = xlu_queue.pop_front();
      d = '0;
      d.rob_idx = uop_ruop[uid].rob_idx;
      d.scalar = rnd64();
      insn_scalar[uop_insn[uid]] = d.scalar;
      uop_done_cycle[uid] = cycle + 1;
      xlu_done.valid <= 1'b1;
      xlu_done.done  <= d;
    end
    // Load and store reports come from different load-store paths, so a
    // younger report can overtake an older one.
    pick = -1;
    if (reports.size() > 0 && reports[0].due <= cycle) pick = 0;
    if (reports_frozen) pick = -1;
    else if (chance(reorder_percent)) begin
      int candidate;
      candidate = rnd(reports.size());
      if (reports.size() > 0 && reports[candidate].due <= cycle) pick = candidate;
    end
    if (pick >= 0) begin
      report_t rep;
      int id;
      rep = reports[pick];
      reports.delete(pick);
      id = uop_insn[rep.uid];
      if (uop_rec[rep.uid].store) begin
        uop_done_cycle[rep.uid] = cycle + 1;
      end else begin
        for (int k = 0; k < insn_uops[id]; k++) begin
          uop_done_cycle[(insn_first_uid[id]+k)%UOP_RECORDS] = cycle + 1;
        end
      end
      mem_done.valid <= 1'b1;
      mem_done.done  <= rep.done;
    end
  endfunction

  function automatic void drive_busy();
    logic [PHYS_REGS-1:0] issue_busy = '0;
    logic [PHYS_REGS-1:0] vlsu_busy = '0;
    for (int p = 0; p < PHYS_REGS; p++) begin
      issue_busy[p] = issue_count[p] != 0;
      vlsu_busy[p]  = vlsu_count[p] != 0;
    end
    issue_busy_late <= issue_busy;
    preg.issue_busy <= issue_busy_late;
    preg.vlsu_busy  <= vlsu_busy;
  endfunction

  // COVERAGE OF A STARVED FREE LIST
  function automatic void observe_coverage();
    logic [PHYS_REGS-1:0] free_now = u_rename.free_regs;
    if (uop_if.valid && uop_if.uop.dst_valid && uop_if.uop.lmul == LMUL_8
        && uop_if.uop.index != 0) begin
      if (free_now == '0) cover_empty_mid++;
      if ($countones(free_now) == 1 && uop_if.ready && uop_if.uop.index != 3'd7)
        cover_one_free++;
    end
    if (resp_valid && !resp_ready) cover_backpressure++;
    if (u_rob.count == ROB_ENTRIES) cover_rob_full++;
    if (&u_rename.ckpt_busy) cover_ckpt_full++;
    if (&ctrl.commit_valid) cover_dual_commit++;
    if (commit.restore && u_rename.reclaim_set != '0) cover_reclaim++;
    if (group_only_held() != '0) cover_group_release++;
  endfunction

  // Released registers that only the source group of a waiting micro-op holds.
  function automatic logic [PHYS_REGS-1:0] group_only_held();
    logic [PHYS_REGS-1:0] in_group = '0;
    logic [PHYS_REGS-1:0] named = '0;
    foreach (issue_work[i]) begin
      ruop_t r = uop_ruop[issue_work[i].uid];
      in_group |= group_pregs(r);
      r.pgroup_valid = '0;
      named |= ruop_pregs(r);
    end
    return in_group & ~named & u_rename.draining;
  endfunction

  // MAIN LOOP
  bit running;
  logic init_before;

  always @(posedge clk) init_before <= ctrl.init_done;
  longint next_reset;

  always @(posedge clk) begin
    if (running && !rst) begin
      cycle++;
      check_credits();
      observe_coverage();
      if (ctrl.trap_hold && !hold_seen) begin
        starved_at_hold = $countones(u_rename.free_regs) <= 1 &&
            (current_insn >= 0 || u_rename.defer_valid != '0);
      end
      hold_seen = ctrl.trap_hold;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (ctrl.commit_valid[k]) observe_commit(k);
      end
      if (rob_alloc.valid) begin
        int uid;
        if (renamed_pending.size() == 0) begin
          fail("rename sent a micro-op that was not offered");
        end else begin
          uid = renamed_pending.pop_front();
          uop_ruop[uid] = rob_alloc.ruop;
          uop_renamed[uid] = 1'b1;
          rob_uid[rob_alloc.rob_idx] = uid;
          check_rename(uid, rob_alloc.ruop);
          live_uids.push_back(uid);
          if (issue_in.valid != (uop_rec[uid].unit != UNIT_NONE)) fail("issue valid mismatch");
          // A micro-op sent in the squash cycle is dropped by both units.
          if (issue_in.valid && !ctrl.squash) issue_accept(uid);
        end
      end
      if (ctrl.squash) observe_squash();
      if (ctrl.init_done && !init_before && uop_if.valid && uop_if.ready)
        cover_first_cycle_accept++;
      if (uop_if.valid && uop_if.ready) begin
        if (current_insn < 0) begin
          fail("rename accepted a micro-op that was not offered");
        end else begin
          renamed_pending.push_back((insn_first_uid[current_insn] + current_uop) % UOP_RECORDS);
          current_uop++;
          if (current_uop == insn_uops[current_insn]) current_insn = -1;
        end
      end
      observe_free();
      if (resp_valid && resp_ready) observe_response();
      else if (ctrl.trap_taken) fail("trap_taken without a trap response");
      if (live_uids.size() != 0 && !status_busy) fail("status_busy low with micro-ops in flight");
      if (reports_frozen && (u_rob.count == ROB_ENTRIES || cycle - freeze_start > 2000))
        reports_frozen = 1'b0;
      if (slow_phases) vlsu_delay_max = ((cycle / 2000) % 2 == 1) ? 90 : 20;
      advance_execution();
      drive_queue_credits();
      record_holders();
      drive_sequencer();
      drive_completions();
      drive_busy();
      resp_ready <= chance(resp_ready_percent);
      ctrl.seq_idle  <= (current_insn < 0);
      ctrl.vlsu_idle <= (vlsu_work.size() == 0 && pins.size() == 0 && reports.size() == 0);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail("watchdog: no commit or response");
        running = 1'b0;
      end
    end
  end

  // TEST SETUP
  function automatic void add_step(kind_e kind, int uops, int fault, int fault_uop, int vd, int vs2,
                                   int vstart = -1, bit freeze = 1'b0);
    script_t spec;
    spec.kind = kind;
    spec.uops = uops;
    spec.fault = fault;
    spec.fault_uop = fault_uop;
    spec.vd = vd;
    spec.vs2 = vs2;
    spec.vstart = vstart;
    spec.freeze = freeze;
    script.push_back(spec);
  endfunction

  function automatic void configure();
    weights = '{30, 8, 10, 15, 3, 15, 6, 2};
    insn_target = 4000;
    fault_percent = 8;
    issue_delay_max = 12;
    vlsu_delay_max = 20;
    resp_ready_percent = 70;
    queue_hold_max = 6;
    queue_freeze = 1'b0;
    start_in_hold = 1'b0;
    gap_percent = 20;
    reorder_percent = 30;
    slow_phases = 1'b0;
    freeze_step = -1;
    reset_period = 0;
    script.delete();
    script_pos = 0;
    unique case (test_name)
      "directed": begin
        freeze_step = 0;
        for (int r = 0; r < 6; r++) add_step(K_STORE, 8, F_NONE, 0, 8 * (r % 4), -1);
        for (int r = 0; r < 6; r++) begin
          add_step(K_ARITH, 1, F_NONE, 0, 1, -1);
          add_step(K_ARITH, 8, F_NONE, 0, 8, 16);
          add_step(K_CHAIN, 8, F_NONE, 0, 16, 16);
          add_step(K_ARITH, 4, F_NONE, 0, 0, 0);
          add_step(K_LOAD, 2, F_NONE, 0, 2, -1);
          add_step(K_STORE, 4, F_NONE, 0, 8, -1);
          add_step(K_SCALAR, 1, F_NONE, 0, -1, -1);
          add_step(K_SAT, 2, F_NONE, 0, 4, 4);
          add_step(K_FOF, 4, F_TRIM, 0, 12, -1);
          add_step(K_ARITH, 1, F_NONE, 0, 12, 12);
          add_step(K_LOAD, 8, F_FAULT, 0, 24, -1);
          add_step(K_ARITH, 8, F_NONE, 0, 24, 8);
          add_step(K_STORE, 2, F_NONE, 0, 24, -1);
          add_step(K_STORE, 4, F_FAULT, 2, 4, -1);
          add_step(K_ARITH, 2, F_NONE, 0, 4, -1);
          add_step(K_FOF, 2, F_FAULT, 0, 6, -1);
          add_step(K_ILLEGAL, 1, F_NONE, 0, -1, -1);
          add_step(K_ARITH, 2, F_NONE, 0, 2, 2);
          add_step(K_LOAD, 1, F_NONE, 0, 0, -1);
        end
        insn_target = script.size();
      end
      "free_empty": begin
        weights = '{40, 0, 20, 10, 0, 0, 0, 0};
        for (int r = 0; r < 40; r++)
        add_step(K_ARITH, 8, F_NONE, 0, 8 * (r % 4), 8 * ((r + 1) % 4));
        insn_target = 600;
        issue_delay_max = 120;
        vlsu_delay_max = 60;
        fault_percent = 0;
        gap_percent = 0;
      end
      "faults": begin
        weights = '{20, 5, 5, 30, 8, 30, 2, 2};
        fault_percent = 35;
      end
      "random": begin
        slow_phases = 1'b1;
      end
      "restore_starved": begin
        // A fault is taken while a younger LMUL=8 instruction waits in
        // mid-rename with the free list empty.
        weights = '{40, 0, 10, 20, 0, 10, 0, 0};
        for (int r = 0; r < 6; r++) begin
          add_step(K_LOAD, 8, F_FAULT, 3, 8 * (r % 4), -1, 37, 1'b1);
          add_step(K_ARITH, 4, F_NONE, 0, 4 * (r % 8), -1);
          add_step(K_ARITH, 8, F_NONE, 0, 8 * ((r + 1) % 4), -1);
          add_step(K_ARITH, 8, F_NONE, 0, 8 * ((r + 2) % 4), -1);
          add_step(K_ARITH, 8, F_NONE, 0, 8 * ((r + 3) % 4), -1);
        end
        insn_target   = script.size() + 200;
        fault_percent = 20;
      end
      "segment_fof": begin
        // A two-field segment load faulting at field 1 of segment 5, and
        // fault-only-first loads trimmed at element 5 and faulting at
        // element 0. Dispatch waits for each fault-only-first response, and
        // a trim squashed by the previous segment fault leaves the next
        // load to run after the trap.
        for (int r = 0; r < 10; r++) begin
          add_step(K_FOF, 4, F_TRIM, 0, 16, -1, 5);
          add_step(K_FOF, 4, F_FAULT, 0, 12, -1, 0);
          add_step(K_ARITH, 2, F_NONE, 0, 2, 4);
          add_step(K_LOAD, 2, F_FAULT, 1, 8, -1, 5);
          add_step(K_ARITH, 4, F_NONE, 0, 8, 12);
          add_step(K_CHAIN, 4, F_NONE, 0, 9, 16);
          add_step(K_ARITH, 2, F_NONE, 0, 12, 2);
        end
        insn_target = script.size();
      end
      "reset": begin
        reset_period = 3000;
        insn_target  = 3000;
      end
      "full_queue": begin
        // Memory reports are held until the buffer fills, queue entries
        // stay long, and one queue at a time holds its entries for 400
        // cycles, so the buffer and each queue run out of credits.
        weights = '{30, 10, 10, 20, 0, 20, 10, 0};
        insn_target = 2500;
        queue_hold_max = 30;
        queue_freeze = 1'b1;
        gap_percent = 0;
        freeze_step = 0;
        for (int r = 0; r < 6; r++) add_step(K_STORE, 8, F_NONE, 0, 8 * (r % 4), -1);
      end
      "squash_credit": begin
        // Short queue stays and no gaps, and instructions start while a
        // fault drains, so squashes meet credit returns and the first
        // micro-op of a load in rename's output register.
        weights = '{10, 5, 5, 50, 0, 25, 5, 0};
        fault_percent = 40;
        insn_target = 3000;
        queue_hold_max = 20;
        gap_percent = 0;
        start_in_hold = 1'b1;
      end
      default: begin
        $display("unknown test %s", test_name);
        $finish;
      end
    endcase
  endfunction

  // RESET
  // A micro-op is offered during reset and before init_done, and must not be
  // taken by either unit.
  task automatic apply_reset(int cycles);
    uop_t probe;
    probe = '0;
    probe.first = 1'b1;
    probe.last = 1'b1;
    probe.dst_valid = 1'b1;
    probe.unit = UNIT_INT;
    running = 1'b0;
    rst <= 1'b1;
    uop_if.valid <= 1'b1;
    uop_if.uop <= probe;
    arith_done.valid <= 1'b0;
    xlu_done.valid <= 1'b0;
    mem_done.valid <= 1'b0;
    ctrl.init_done <= 1'b0;
    preg.issue_busy <= '0;
    preg.vlsu_busy <= '0;
    resp_ready <= 1'b1;
    issue_in.credit <= '0;
    if (u_rename.rob_credit != ROB_CREDIT_W'(ROB_ENTRIES)) cover_reset_in_use++;
    @(posedge clk);
    if (rob_alloc.valid || resp_valid) fail("port active in the first reset cycle");
    repeat (cycles) begin
      @(posedge clk);
      if (rob_alloc.valid || issue_in.valid || uop_if.ready) fail("micro-op taken during reset");
      if (resp_valid || ctrl.commit_valid != '0) fail("output active during reset");
    end
    rst <= 1'b0;
    model_reset();
    repeat (2) begin
      @(posedge clk);
      if (rob_alloc.valid || uop_if.ready) fail("micro-op taken before init_done");
      check_full_credits("after reset");
    end
    // The first instruction is offered in the first cycle after init_done.
    force_start = 1'b1;
    drive_sequencer();
    force_start = 1'b0;
    ctrl.init_done <= 1'b1;
    running = 1'b1;
  endtask

  // END OF TEST
  function automatic void check_full_credits(string when);
    if (u_rename.rob_credit != ROB_CREDIT_W'(ROB_ENTRIES))
      fail($sformatf("%s: reorder buffer credit %0d", when, u_rename.rob_credit));
    for (int q = 0; q < QUEUES; q++) begin
      if (int'(u_rename.queue_credit[q]) != int'(queue_depth(queue_e'(q))))
        fail($sformatf("%s: queue %0d credit %0d", when, q, u_rename.queue_credit[q]));
    end
  endfunction

  function automatic void final_checks();
    int free_count = $countones(u_rename.free_regs);
    if (free_count != PHYS_REGS - ARCH_REGS)
      fail($sformatf(
           "%0d registers free after draining, expected %0d", free_count, PHYS_REGS - ARCH_REGS));
    for (int p = 0; p < PHYS_REGS; p++) begin
      if (pstate[p] == P_RELEASED) fail($sformatf("p%0d still waiting to be freed", p));
    end
    check_map_exact();
    check_architectural();
    if (status_busy) fail("status_busy high when idle");
    if (u_rob.count != 0) fail("reorder buffer not empty");
    check_full_credits("at the end");
    if (u_rename.ckpt_busy != '0) fail("checkpoints still reserved at the end");
  endfunction

  function automatic bit drained();
    return next_insn >= insn_target && current_insn < 0 && live_uids.size() == 0
        && expected_resp.size() == 0 && issue_work.size() == 0 && vlsu_work.size() == 0
        && pins.size() == 0 && reports.size() == 0 && u_rename.draining == '0
        && queue_slots[0].size() == 0 && queue_slots[1].size() == 0
        && queue_slots[2].size() == 0 && queue_slots[3].size() == 0 && issue_in.credit == '0
        && rob_alloc.credit == '0 && !rob_alloc.valid
        && preg.issue_busy == '0 && preg.vlsu_busy == '0 && !resp_valid && !ctrl.trap_hold;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace)) trace = 1'b0;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) << 20) ^ 64'(seed);
    configure();
    errors = 0;
    cycle = 0;
    next_insn = 0;
    next_uid = 0;
    insns_done = 0;
    last_progress = 0;
    running = 1'b0;
    next_reset = reset_period;
    resp_ready = 1'b0;
    issue_in.credit = '0;
    ctrl.seq_idle = 1'b1;
    ctrl.vlsu_idle = 1'b1;
    uop_if.valid = 1'b0;
    uop_if.uop = '0;
    apply_reset(4);

    forever begin
      @(posedge clk);
      if (!running) break;
      if (reset_period > 0 && cycle >= next_reset) begin
        // The model restarts with the design, and instructions in flight are dropped.
        int remaining;
        remaining = insn_target - next_insn;
        cover_resets++;
        next_reset  = cycle + reset_period;
        next_insn   = ((next_insn / INSN_RECORDS) + 1) * INSN_RECORDS;
        insn_target = next_insn + remaining;
        apply_reset(3);
        last_progress = cycle;
      end
      if (drained()) break;
    end
    repeat (3) @(posedge clk);

    final_checks();
    $display("%s seed %0d: %0d instructions, %0d cycles, %0d traps, %0d illegal, %0d trims,",
             test_name, seed, insns_done, cycle, cover_traps, cover_illegal, cover_trims);
    $display("%s seed %0d: %0d squashes, %0d resets", test_name, seed, cover_squashes,
             cover_resets);
    $display("%s seed %0d: %0d scalar, %0d vxsat, %0d backpressure, %0d empty, %0d one free",
             test_name, seed, cover_scalar, cover_vxsat, cover_backpressure, cover_empty_mid,
             cover_one_free);
    if (test_name == "directed" && (cover_traps == 0 || cover_illegal == 0 || cover_trims == 0
                                    || cover_squashes == 0 || cover_scalar == 0))
      fail("directed test missed a trap, trim, squash or scalar case");
    if (test_name == "free_empty" && (cover_empty_mid == 0 || cover_one_free == 0))
      fail("free list never ran dry inside an LMUL=8 instruction");
    if (test_name == "reset" && (cover_resets == 0 || cover_reset_in_use == 0
                                 || cover_first_cycle_accept <= cover_resets))
      fail("no reset under traffic with credits in use and an access right after");
    $display("%s seed %0d: queue full %0d %0d %0d %0d, squash with returns %0d %0d, in flight %0d",
             test_name, seed, cover_queue_full[0], cover_queue_full[1], cover_queue_full[2],
             cover_queue_full[3], cover_squash_queue_return, cover_squash_rob_return,
             cover_squash_in_flight);
    if (test_name == "full_queue" && (cover_queue_full[0] == 0 || cover_queue_full[1] == 0
                                      || cover_queue_full[2] == 0 || cover_queue_full[3] == 0
                                      || cover_rob_full == 0))
      fail("a queue or the reorder buffer never ran out of credits");
    $display("%s seed %0d: %0d squashed loads in flight, %0d squashes with leaves, %0d first-cycle",
             test_name, seed, cover_squash_mem_first, cover_squash_leave_and_drop,
             cover_first_cycle_accept);
    if (test_name == "squash_credit" && (cover_squash_queue_return == 0
                                         || cover_squash_rob_return == 0
                                         || cover_squash_in_flight == 0
                                         || cover_squash_mem_first == 0
                                         || cover_squash_leave_and_drop == 0))
      fail("no squash met a queue return, a buffer return and a load in flight");
    $display("%s seed %0d: %0d full, %0d checkpoints full, %0d dual commits, %0d reclaims",
             test_name, seed, cover_rob_full, cover_ckpt_full, cover_dual_commit, cover_reclaim);
    if (test_name == "directed" && cover_rob_full == 0)
      fail("directed test never filled the buffer");
    if (test_name == "random" && (cover_dual_commit == 0 || cover_reclaim == 0))
      fail("random test missed a dual commit or a reclaim");
    if (test_name == "faults" && (cover_ckpt_full == 0 || cover_reclaim == 0))
      fail("fault test missed full checkpoints or a reclaim");
    $display("%s seed %0d: %0d starved restores, %0d younger squashed, %0d group-only holds",
             test_name, seed, cover_starved_restore, cover_younger_squashed, cover_group_release);
    if (test_name == "restore_starved" && cover_starved_restore == 0)
      fail("no fault was taken with the free list empty in mid-instruction");
    if (test_name == "segment_fof" && (cover_load_traps < 5 || cover_fof_traps == 0
                                       || cover_trims == 0 || cover_younger_squashed == 0))
      fail("segment and fault-only-first cases not all reached");
    if (test_name == "random" && cover_group_release == 0)
      fail("no released register was held by a source group alone");
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
