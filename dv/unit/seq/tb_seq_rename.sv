// Directed micro-op shapes through the sequencer, rename and reorder buffer.
module tb_seq_rename;

  import kok_pkg::*;
  import kok_exec_pkg::*;

  localparam int unsigned WATCHDOG = 100000;
  localparam logic [6:0] OPC_OPV = 7'b1010111;
  localparam logic [6:0] OPC_LOAD = 7'b0000111;
  localparam logic [6:0] OPC_STORE = 7'b0100111;

  // vtype codes
  localparam logic [7:0] E8M1 = 8'h00;
  localparam logic [7:0] E8M2 = 8'h01;
  localparam logic [7:0] E16M2 = 8'h09;
  localparam logic [7:0] E16M4 = 8'h0a;
  localparam logic [7:0] E16MF2 = 8'h0f;
  localparam logic [7:0] E32M1 = 8'h10;
  localparam logic [7:0] E64M1 = 8'h18;
  localparam logic [7:0] E64M4 = 8'h1a;
  localparam logic [7:0] E64M8 = 8'h1b;

  `include "kok_rename_rob_units.svh"

  assign resp_ready = 1'b1;

  logic                   dispatch_valid;
  logic                   dispatch_ready;
  logic        [    31:0] dispatch_insn;
  logic        [XLEN-1:0] dispatch_rs1;
  logic        [     7:0] dispatch_vtype;
  logic                   dispatch_vill;
  logic        [VL_W-1:0] dispatch_vl;
  logic                   epoch;

  kok_sequencer u_seq (
      .clk            (clk),
      .rst            (rst),
      .dispatch_valid (dispatch_valid),
      .dispatch_ready (dispatch_ready),
      .dispatch_insn  (dispatch_insn),
      .dispatch_rs1   (dispatch_rs1),
      .dispatch_rs2   ('0),
      .dispatch_vtype (dispatch_vtype),
      .dispatch_vill  (dispatch_vill),
      .dispatch_vl    (dispatch_vl),
      .dispatch_vstart('0),
      .dispatch_vxrm  (2'd0),
      .dispatch_epoch (epoch),
      .uop_out        (uop_if),
      .ctrl           (ctrl)
  );

  // RESULTS
  int errors;
  int passed;
  int failed;
  int cycle;
  int traps;
  bit trace;
  int dispatched;  // instructions accepted, each renamed as one or more micro-ops

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 30) $display("cycle %0d: %s", cycle, message);
    end
  endfunction

  task automatic finish_test(string name, int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // ENCODINGS
  function automatic logic [31:0] opv(logic [5:0] funct6, logic vm, logic [4:0] vs2,
                                      logic [4:0] vs1, logic [2:0] funct3, logic [4:0] vd);
    return {funct6, vm, vs2, vs1, funct3, vd, OPC_OPV};
  endfunction

  function automatic logic [31:0] mem(logic store, logic [2:0] nf, logic [1:0] mop, logic [4:0] vs2,
                                      logic [2:0] width, logic [4:0] vd);
    return {nf, 1'b0, mop, 1'b1, vs2, 5'd10, width, vd, store ? OPC_STORE : OPC_LOAD};
  endfunction

  // RENAMED MICRO-OPS
  // Every micro-op renamed, and the position of each instruction's first.
  ruop_t renamed[$];
  int insn_start[$];

  function automatic ruop_t uop_of(int insn, int k);
    return renamed[insn_start[insn]+k];
  endfunction

  function automatic int uops_of(int insn);
    int stop = (insn + 1 < insn_start.size()) ? insn_start[insn+1] : renamed.size();
    return stop - insn_start[insn];
  endfunction

  // ISSUE MODEL
  // Micro-ops wait in issue for two cycles, or until released while held,
  // and leave one per cycle. Every register a waiting micro-op names is busy.
  // Each queue returns its credit in the next cycle, as a queue of unbounded
  // depth would, and a micro-op sent in the squash cycle is dropped.
  ruop_t waiting[$];
  int waiting_until[$];  // -1 while held
  bit hold_xlu;  // hold cross-lane micro-ops after the first of an instruction

  always @(posedge clk) begin
    if (rst) begin
      waiting.delete();
      waiting_until.delete();
      arith_done.valid <= 1'b0;
      xlu_done.valid   <= 1'b0;
      mem_done.valid   <= 1'b0;
      preg.issue_busy  <= '0;
      issue_in.credit  <= '0;
    end else begin
      logic [PHYS_REGS-1:0] busy;
      cycle++;
      arith_done.valid <= 1'b0;
      xlu_done.valid <= 1'b0;
      mem_done.valid <= 1'b0;
      arith_done.done <= '0;
      xlu_done.done <= '0;
      mem_done.done <= '0;

      if (rob_alloc.valid) begin
        if (rob_alloc.ruop.uop.first) insn_start.push_back(renamed.size());
        renamed.push_back(rob_alloc.ruop);
        if (trace) begin
          $display("%0d rename %s idx %0d first %0d last %0d dst v%0d p%0d", cycle,
                   rob_alloc.ruop.uop.op.name(), rob_alloc.ruop.uop.index, rob_alloc.ruop.uop.first,
                   rob_alloc.ruop.uop.last, rob_alloc.ruop.uop.dst, rob_alloc.ruop.pdst);
        end
      end
      issue_in.credit <= '0;
      if (issue_in.valid && !ctrl.squash) begin
        issue_in.credit[unit_queue(issue_in.ruop.uop.unit)] <= QUEUE_CREDIT_W'(1);
        waiting.push_back(issue_in.ruop);
        waiting_until.push_back(
            (hold_xlu && issue_in.ruop.uop.unit == UNIT_XLU
                                 && !issue_in.ruop.uop.first) ? -1 : cycle + 2);
      end
      if (resp_valid && resp_kind == RESP_TRAP) traps++;

      foreach (waiting[i]) begin
        if (waiting_until[i] >= 0 && waiting_until[i] <= cycle) begin
          ruop_t r;
          exec_done_t d;
          mem_done_t m;
          r = waiting[i];
          d = '0;
          m = '0;
          d.rob_idx = r.rob_idx;
          m.rob_idx = r.rob_idx;
          if (r.uop.unit == UNIT_MEM) begin
            // a load reports once for all its micro-ops, a store per micro-op
            m.count = r.uop.store ? 1 : (UOP_IDX_W + 1)'(r.uop.index) + 1'b1;
            mem_done.valid <= r.uop.store || r.uop.last;
            mem_done.done  <= m;
          end else if (r.uop.exec_commit && r.uop.unit == UNIT_XLU) begin
            xlu_done.valid <= 1'b1;
            xlu_done.done  <= d;
          end else if (r.uop.exec_commit) begin
            arith_done.valid <= 1'b1;
            arith_done.done  <= d;
          end
          waiting.delete(i);
          waiting_until.delete(i);
          break;
        end
      end

      busy = '0;
      foreach (waiting[i]) busy |= ruop_pregs(waiting[i]);
      preg.issue_busy <= busy;
    end
  end

  always @(posedge clk) begin
    if (!rst && ctrl.trap_taken) epoch <= !epoch;
  end

  task automatic release_held();
    foreach (waiting_until[i]) if (waiting_until[i] < 0) waiting_until[i] = cycle + 1;
  endtask

  // DISPATCH
  // Inputs change and ready is sampled at the falling edge, away from the
  // register updates.
  task automatic dispatch(logic [31:0] insn, logic [7:0] vtype, int vl, logic vill = 1'b0,
                          logic [XLEN-1:0] rs1 = 64'h1000);
    @(negedge clk);
    dispatch_valid = 1'b1;
    dispatch_insn  = insn;
    dispatch_vtype = vtype;
    dispatch_vill  = vill;
    dispatch_vl    = VL_W'(vl);
    dispatch_rs1   = rs1;
    while (!dispatch_ready) @(negedge clk);
    @(posedge clk);
    #1 dispatch_valid = 1'b0;
    dispatched++;
  endtask

  // Waits until every dispatched instruction has been renamed.
  task automatic settle();
    int limit = 200;
    do begin
      @(posedge clk);
      limit--;
    end while ((!ctrl.seq_idle || uop_if.valid) && limit > 0);
    repeat (2) @(posedge clk);
    check(limit > 0, "sequencer never went idle");
  endtask

  function automatic int vlmax(logic [7:0] vtype);
    int lmul_log = (vtype[2]) ? int'(vtype[2:0]) - 8 : int'(vtype[2:0]);
    int per_reg = VLEN >> (3 + vtype[4:3]);
    return (lmul_log < 0) ? per_reg >> -lmul_log : per_reg << lmul_log;
  endfunction

  // GATHER WITH AN EIGHT-REGISTER INDEX GROUP
  // SEW 8 at LMUL 1 with 64-bit indices gives index EMUL 8, so the one
  // micro-op holds indices in v8 to v15, renamed one instruction each.
  task automatic test_gather_index();
    int start_errors = errors;
    logic [PREG_W-1:0] index_preg[8];
    int writes[8];
    int gather;
    ruop_t r;
    for (int k = 0; k < 8; k++) begin
      writes[k] = dispatched;
      dispatch(opv(6'h00, 1'b1, 5'd0, 5'd0, 3'b000, 5'(8 + k)), E64M1, vlmax(E64M1));
    end
    gather = dispatched;
    dispatch(mem(1'b0, 3'd0, 2'b01, 5'd8, 3'b111, 5'd1), E8M1, vlmax(E8M1));
    settle();
    for (int k = 0; k < 8; k++) index_preg[k] = uop_of(writes[k], 0).pdst;
    check(uops_of(gather) == 1, $sformatf("gather split into %0d micro-ops", uops_of(gather)));
    r = uop_of(gather, 0);
    check(r.uop.op == OP_LOAD && r.uop.mop == MOP_INDEX_UNORD, "gather decoded as another op");
    check(r.uop.group_valid && r.uop.group_base == 5'd8 && r.uop.group_count == 8, $sformatf(
          "gather group v%0d count %0d valid %0d",
          r.uop.group_base,
          r.uop.group_count,
          r.uop.group_valid
          ));
    check(r.uop.src1_valid && r.uop.src1 == 5'd8, "gather src1 is not the first index register");
    check(r.pgroup_valid == 8'hff, $sformatf("gather pgroup_valid %b", r.pgroup_valid));
    for (int k = 0; k < 8; k++) begin
      check(r.pgroup[k] == index_preg[k], $sformatf(
            "gather pgroup[%0d] p%0d, v%0d is in p%0d", k, r.pgroup[k], 8 + k, index_preg[k]));
    end
    repeat (20) @(posedge clk);
    finish_test("group_gather_index_emul8", start_errors);
  endtask

  // SLIDE OVER ITS OWN SOURCE GROUP
  // vslidedown.vx v8, v8 at LMUL 8 after v8 to v15 were written one at a
  // time. Every micro-op reads the group as it stood before the instruction.
  // Micro-op 0 leaves issue at once and the others are held, so the old v8
  // is named only in the groups of held micro-ops once micro-op 0 commits.
  task automatic test_slide_group();
    int start_errors = errors;
    logic [PREG_W-1:0] source[8];
    logic [PHYS_REGS-1:0] own;
    int writes[8];
    int slide;
    int held_cycles;
    for (int k = 0; k < 8; k++) begin
      writes[k] = dispatched;
      dispatch(opv(6'h00, 1'b1, 5'd0, 5'd0, 3'b000, 5'(8 + k)), E64M1, vlmax(E64M1));
    end
    settle();
    for (int k = 0; k < 8; k++) source[k] = uop_of(writes[k], 0).pdst;

    hold_xlu = 1'b1;
    slide = dispatched;
    dispatch(opv(6'h0f, 1'b1, 5'd8, 5'd11, 3'b100, 5'd8), E64M8, vlmax(E64M8));
    settle();
    check(uops_of(slide) == 8, $sformatf("slide split into %0d micro-ops", uops_of(slide)));
    own = '0;
    for (int k = 0; k < uops_of(slide); k++) own[uop_of(slide, k).pdst] = 1'b1;
    for (int k = 0; k < uops_of(slide); k++) begin
      ruop_t r = uop_of(slide, k);
      check(r.uop.group_valid && r.uop.group_base == 5'd8 && r.uop.group_count == 8, $sformatf(
            "slide micro-op %0d group v%0d count %0d", k, r.uop.group_base, r.uop.group_count));
      check(r.pgroup_valid == 8'hff, $sformatf(
            "slide micro-op %0d pgroup_valid %b", k, r.pgroup_valid));
      for (int j = 0; j < 8; j++) begin
        check(r.pgroup[j] == source[j], $sformatf(
              "slide micro-op %0d pgroup[%0d] p%0d, v%0d is in p%0d",
              k,
              j,
              r.pgroup[j],
              8 + j,
              source[j]
              ));
        check(!own[r.pgroup[j]], $sformatf("slide micro-op %0d reads its own p%0d", k, r.pgroup[j]
              ));
      end
    end

    // the old v8 was released by micro-op 0 and is named only in held groups
    held_cycles = 0;
    repeat (30) begin
      @(posedge clk);
      check(!u_rename.free_regs[source[0]], $sformatf(
            "p%0d of the old v8 freed while held micro-ops name it in their group", source[0]));
      if (u_rename.draining[source[0]]) held_cycles++;
    end
    check(held_cycles > 0, "the old v8 was never released while the group held it");
    hold_xlu = 1'b0;
    release_held();
    repeat (40) @(posedge clk);
    for (int j = 0; j < 8; j++) begin
      check(u_rename.free_regs[source[j]], $sformatf(
            "p%0d of the old v%0d never freed", source[j], 8 + j));
    end
    finish_test("group_slide_renamed_source", start_errors);
  endtask

  // COMPARE CHAIN
  // vmseq.vv v2, v16, v24 at LMUL 4: each micro-op merges the previous
  // micro-op's destination, and only the last maps v2.
  task automatic test_compare_chain();
    int start_errors = errors;
    int cmp;
    logic [PREG_W-1:0] old_v2;
    settle();
    old_v2 = u_rename.map_table[2];
    cmp = dispatched;
    dispatch(opv(6'h18, 1'b1, 5'd16, 5'd24, 3'b000, 5'd2), E64M4, vlmax(E64M4));
    settle();
    check(uops_of(cmp) == 4, $sformatf("compare split into %0d micro-ops", uops_of(cmp)));
    for (int k = 0; k < uops_of(cmp); k++) begin
      ruop_t r = uop_of(cmp, k);
      check(r.uop.unit == UNIT_ALU && r.uop.dst == 5'd2, $sformatf(
            "compare micro-op %0d dst v%0d", k, r.uop.dst));
      check(r.uop.src2 == 5'(16 + k) && r.uop.src1 == 5'(24 + k), $sformatf(
            "compare micro-op %0d sources v%0d v%0d", k, r.uop.src2, r.uop.src1));
      check(r.uop.dst_chain == (k < 3), $sformatf(
            "compare micro-op %0d dst_chain %0d", k, r.uop.dst_chain));
      check(r.uop.old_valid, $sformatf("compare micro-op %0d does not read its old destination", k
            ));
      check(r.pold == ((k == 0) ? old_v2 : uop_of(cmp, k - 1).pdst), $sformatf(
            "compare micro-op %0d merges p%0d", k, r.pold));
    end
    check(u_rename.map_table[2] == uop_of(cmp, 3).pdst, "v2 not mapped to the last chain register");

    // vmadc.vvm v3, v16, v24, v0 at LMUL 4: the carry-out chain also reads v0
    old_v2 = u_rename.map_table[3];
    cmp = dispatched;
    dispatch(opv(6'h11, 1'b0, 5'd16, 5'd24, 3'b000, 5'd3), E64M4, vlmax(E64M4));
    settle();
    check(uops_of(cmp) == 4, $sformatf("carry-out split into %0d micro-ops", uops_of(cmp)));
    for (int k = 0; k < uops_of(cmp); k++) begin
      ruop_t r = uop_of(cmp, k);
      check(
          r.uop.op == OP_MADC && r.uop.dst == 5'd3 && r.uop.mask_valid
            && r.uop.dst_chain == (k < 3),
          $sformatf("carry-out micro-op %0d shape", k));
      check(r.pold == ((k == 0) ? old_v2 : uop_of(cmp, k - 1).pdst), $sformatf(
            "carry-out micro-op %0d merges p%0d", k, r.pold));
    end
    check(u_rename.map_table[3] == uop_of(cmp, 3).pdst, "v3 not mapped to the last chain register");
    finish_test("compare_chain_lmul4", start_errors);
  endtask

  // SEGMENT AND WHOLE-REGISTER SHAPES
  function automatic int range_segments(int fields, int eew_bytes, int elems_per_reg,
                                        int index_per_reg);
    int parts = fields * ((eew_bytes > 1) ? 2 : 1);
    int segments = 1;
    while (2 * segments * parts <= STORE_QUEUE / 2) segments *= 2;
    if (segments > elems_per_reg) segments = elems_per_reg;
    if (segments > index_per_reg) segments = index_per_reg;
    return segments;
  endfunction

  task automatic check_store_ranges(int insn, int fields, int regs, int eew_bytes, int vl,
                                    int index_bytes, string name);
    int elems = VLENB / eew_bytes;
    int index_per_reg = (index_bytes > 0) ? VLENB / index_bytes : elems;
    int segments = range_segments(fields, eew_bytes, elems, index_per_reg);
    int per_reg = elems / segments;
    check(uops_of(insn) == regs * per_reg, $sformatf(
          "%s split into %0d micro-ops, expected %0d", name, uops_of(insn), regs * per_reg));
    for (int k = 0; k < uops_of(insn); k++) begin
      ruop_t r = uop_of(insn, k);
      int position = k / per_reg;
      int base = position * elems + (k % per_reg) * segments;
      int stop = (base + segments < vl) ? base + segments : vl;
      int parts = (r.uop.vl > r.uop.elem_base) ? (r.uop.vl - r.uop.elem_base) * fields : 0;
      if (eew_bytes > 1) parts *= 2;
      check(r.uop.store && !r.uop.src3_valid && !r.uop.dst_valid, $sformatf(
            "%s micro-op %0d is not a group store", name, k));
      check(r.uop.elem_base == base && r.uop.vl == stop, $sformatf(
            "%s micro-op %0d covers %0d to %0d, expected %0d to %0d",
            name,
            k,
            r.uop.elem_base,
            r.uop.vl,
            base,
            stop
            ));
      check(parts <= STORE_QUEUE / 2, $sformatf(
            "%s micro-op %0d has %0d element parts", name, k, parts));
      check(
          r.uop.group_valid && r.uop.group_base == 5'(8 + position)
            && r.uop.group_count == (fields - 1) * regs + 1,
          $sformatf(
          "%s micro-op %0d group v%0d count %0d", name, k, r.uop.group_base, r.uop.group_count));
      for (int j = 0; j < (fields - 1) * regs + 1; j++) begin
        check(r.pgroup_valid[j] && r.pgroup[j] == u_rename.map_table[8+position+j], $sformatf(
              "%s micro-op %0d pgroup[%0d] p%0d", name, k, j, r.pgroup[j]));
      end
      if (index_bytes > 0) begin
        check(r.uop.src1_valid && r.uop.src1 == 5'(16 + base / index_per_reg), $sformatf(
              "%s micro-op %0d index register v%0d", name, k, r.uop.src1));
      end
    end
  endtask

  task automatic test_segments();
    int start_errors = errors;
    int load;
    int store;
    int indexed;
    int vl;

    // vlseg3e16.v v8 at LMUL 2: field-major, vd + field x 2 + position
    load = dispatched;
    dispatch(mem(1'b0, 3'd2, 2'b00, 5'd0, 3'b101, 5'd8), E16M2, vlmax(E16M2));
    settle();
    check(uops_of(load) == 6, $sformatf("segment load split into %0d micro-ops", uops_of(load)));
    for (int k = 0; k < uops_of(load); k++) begin
      ruop_t r = uop_of(load, k);
      check(
          r.uop.dst == 5'(8 + k) && r.uop.field == 3'(k / 2)
            && r.uop.elem_base == VL_W'((k % 2) * (VLENB / 2)),
          $sformatf(
          "segment load micro-op %0d dst v%0d field %0d base %0d",
          k,
          r.uop.dst,
          r.uop.field,
          r.uop.elem_base
          ));
    end

    // vsseg3e16.v v8 at LMUL 2, vl short of VLMAX
    vl = vlmax(E16M2) - 3;
    store = dispatched;
    dispatch(mem(1'b1, 3'd2, 2'b00, 5'd0, 3'b101, 5'd8), E16M2, vl);
    settle();
    check_store_ranges(store, 3, 2, 2, vl, 0, "vsseg3e16");

    // vsuxseg2ei64.v v8, v16 at SEW 8, LMUL 1: index EMUL 8
    indexed = dispatched;
    dispatch(mem(1'b1, 3'd1, 2'b01, 5'd16, 3'b111, 5'd8), E8M1, vlmax(E8M1));
    settle();
    check_store_ranges(indexed, 2, 1, 1, vlmax(E8M1), 8, "vsuxseg2ei64");

    // vsseg8e8.v v8 at LMUL 1
    store = dispatched;
    dispatch(mem(1'b1, 3'd7, 2'b00, 5'd0, 3'b000, 5'd8), E8M1, vlmax(E8M1));
    settle();
    check_store_ranges(store, 8, 1, 1, vlmax(E8M1), 0, "vsseg8e8");
    repeat (20) @(posedge clk);
    finish_test("segment_shapes", start_errors);
  endtask

  // Every field count, EEW and LMUL of unit-stride and indexed segment
  // stores whose groups fit v8 to v15, with vl at VLMAX or random.
  task automatic test_store_sweep();
    int start_errors = errors;
    int widths[4] = '{0, 5, 6, 7};
    int shapes = 0;
    for (int nf = 1; nf < 8; nf++) begin
      for (int eew_log = 0; eew_log < 4; eew_log++) begin
        for (int lmul_code = -3; lmul_code <= 3; lmul_code++) begin
          int regs = (lmul_code > 0) ? (1 << lmul_code) : 1;
          logic [7:0] vtype;
          int vl;
          int insn;
          if ((nf + 1) * regs > 8 || (lmul_code < 0 && eew_log > 3 + lmul_code)) continue;
          vtype = {2'b00, 1'b0, 2'(eew_log), 3'(lmul_code)};
          vl = ($urandom_range(1) != 0) ? vlmax(vtype) : $urandom_range(vlmax(vtype));

          // unit-stride at SEW = EEW, so EMUL = LMUL
          insn = dispatched;
          dispatch(mem(1'b1, 3'(nf), 2'b00, 5'd0, 3'(widths[eew_log]), 5'd8), vtype, vl);
          settle();
          check_store_ranges(insn, nf + 1, regs, 1 << eew_log, vl, 0, $sformatf(
                             "vsseg%0de%0d lmul %0d", nf + 1, 8 << eew_log, lmul_code));
          shapes++;

          // indexed at SEW = EEW, every index EEW whose EMUL is legal
          for (int index_log = 0; index_log < 4; index_log++) begin
            int index_emul = index_log - eew_log + lmul_code;
            if (index_emul < -3 || index_emul > 3) continue;
            insn = dispatched;
            dispatch(mem(1'b1, 3'(nf), 2'b11, 5'd16, 3'(widths[index_log]), 5'd8), vtype, vl);
            settle();
            check_store_ranges(
                insn, nf + 1, regs, 1 << eew_log, vl, 1 << index_log, $sformatf(
                "vsoxseg%0dei%0d sew %0d lmul %0d", nf + 1, 8 << index_log, 8 << eew_log, lmul_code
                ));
            shapes++;
          end
        end
      end
    end
    $display("store sweep: %0d shapes", shapes);
    repeat (20) @(posedge clk);
    finish_test("segment_store_sweep", start_errors);
  endtask

  task automatic test_whole_and_mask();
    int start_errors = errors;
    int insn;

    // vl8re64.v, vs8r.v and vmv8r.v with vill set
    insn = dispatched;
    dispatch(mem(1'b0, 3'd7, 2'b00, 5'd8, 3'b111, 5'd8), 8'h00, 0, 1'b1);
    dispatch(mem(1'b1, 3'd7, 2'b00, 5'd8, 3'b000, 5'd16), 8'h00, 0, 1'b1);
    dispatch(opv(6'h27, 1'b1, 5'd16, 5'd7, 3'b011, 5'd24), 8'h00, 0, 1'b1);
    settle();
    for (int i = 0; i < 3; i++) begin
      int n = uops_of(insn + i);
      ruop_t r = uop_of(insn + i, 0);
      check(n == 8 && !r.uop.illegal, $sformatf(
            "whole-register op %0d with vill: %0d micro-ops, illegal %0d", i, n, r.uop.illegal));
    end
    check(uop_of(insn, 0).uop.vl == VL_W'(VLENB), $sformatf(
          "vl8re64 evl %0d", uop_of(insn, 0).uop.vl));
    check(uop_of(insn + 1, 0).uop.vl == VL_W'(8 * VLENB), $sformatf(
          "vs8r evl %0d", uop_of(insn + 1, 0).uop.vl));
    check(uop_of(insn + 1, 7).uop.src3 == 5'd23, "vs8r last micro-op does not store v23");
    check(uop_of(insn + 2, 7).uop.dst == 5'd31 && uop_of(insn + 2, 7).uop.src2 == 5'd23,
          "vmv8r last micro-op does not copy v23 to v31");
    for (int k = 0; k < 8; k++) begin
      ruop_t r = uop_of(insn + 2, k);
      check(r.uop.unit == UNIT_INT && !r.uop.mask_valid && !r.uop.src1_valid && !r.uop.old_valid
            && r.uop.vl == VL_W'(8 * VLENB) && r.uop.sew == SEW_8, $sformatf(
            "vmv8r with vill micro-op %0d: unit %0d, vl %0d, sew %0d", k, r.uop.unit, r.uop.vl,
            r.uop.sew));
    end

    // vmv2r.v at SEW 64 with vl = 5, and vmv4r.v onto itself
    insn = dispatched;
    dispatch(opv(6'h27, 1'b1, 5'd6, 5'd1, 3'b011, 5'd4), E64M4, 5);
    dispatch(opv(6'h27, 1'b1, 5'd8, 5'd3, 3'b011, 5'd8), E64M4, 5);
    settle();
    check(uops_of(insn) == 2 && uops_of(insn + 1) == 4, $sformatf(
          "vmv2r and vmv4r: %0d and %0d micro-ops", uops_of(insn), uops_of(insn + 1)));
    for (int k = 0; k < 2; k++) begin
      ruop_t r = uop_of(insn, k);
      check(r.uop.unit == UNIT_INT && r.uop.sew == SEW_64 && r.uop.vl == VL_W'(VLENB / 4)
            && r.uop.dst == 5'(4 + k) && r.uop.src2 == 5'(6 + k) && !r.uop.illegal, $sformatf(
            "vmv2r micro-op %0d: unit %0d, vl %0d, v%0d from v%0d", k, r.uop.unit, r.uop.vl,
            r.uop.dst, r.uop.src2));
    end
    for (int k = 0; k < 4; k++) begin
      ruop_t r = uop_of(insn + 1, k);
      check(r.uop.unit == UNIT_INT && r.uop.dst == 5'(8 + k) && r.uop.src2 == 5'(8 + k)
            && !r.uop.illegal, $sformatf("vmv4r onto itself micro-op %0d: v%0d from v%0d", k,
            r.uop.dst, r.uop.src2));
    end

    // vlm.v and vsm.v with vl = 17
    insn = dispatched;
    dispatch(mem(1'b0, 3'd0, 2'b00, 5'd11, 3'b000, 5'd4), E8M1, 17);
    dispatch(mem(1'b1, 3'd0, 2'b00, 5'd11, 3'b000, 5'd4), E8M1, 17);
    settle();
    check(uops_of(insn) == 1 && uop_of(insn, 0).uop.umop == UMOP_MASK && uop_of(insn, 0
          ).uop.vl == 3, "vlm.v at vl 17 does not load 3 bytes");
    check(uops_of(insn + 1) == 1 && uop_of(insn + 1, 0).uop.vl == 3,
          "vsm.v at vl 17 does not store 3 bytes");

    // vle64ff.v
    insn = dispatched;
    dispatch(mem(1'b0, 3'd0, 2'b00, 5'd16, 3'b111, 5'd8), E64M4, 5);
    settle();
    check(uops_of(insn) == 4 && uop_of(insn, 0).uop.umop == UMOP_FOF, "vle64ff.v shape");
    repeat (20) @(posedge clk);
    finish_test("whole_mask_fault_first", start_errors);
  endtask

  // PERMUTATION GROUPS
  task automatic test_permute_groups();
    int start_errors = errors;
    int insn;

    // vrgather.vv v16, v8, v24 and vcompress.vm v16, v8, v1 at LMUL 4
    insn = dispatched;
    dispatch(opv(6'h0c, 1'b1, 5'd8, 5'd24, 3'b000, 5'd16), E64M4, vlmax(E64M4));
    dispatch(opv(6'h17, 1'b1, 5'd8, 5'd1, 3'b010, 5'd16), E64M4, vlmax(E64M4));
    // vrgatherei16.vv v16, v8, v24 at SEW 8, LMUL 2: vs1 EMUL 4
    dispatch(opv(6'h0e, 1'b1, 5'd8, 5'd24, 3'b000, 5'd16), E8M2, vlmax(E8M2));
    settle();
    for (int i = 0; i < 3; i++) begin
      int regs = (i < 2) ? 4 : 2;
      check(uops_of(insn + i) == regs, $sformatf(
            "permutation %0d split into %0d", i, uops_of(insn + i)));
      for (int k = 0; k < uops_of(insn + i); k++) begin
        ruop_t r = uop_of(insn + i, k);
        check(r.uop.unit == UNIT_XLU && r.uop.dst == 5'(16 + k), $sformatf(
              "permutation %0d micro-op %0d dst v%0d", i, k, r.uop.dst));
        check(r.uop.group_valid && r.uop.group_base == 5'd8 && r.uop.group_count == regs, $sformatf(
              "permutation %0d micro-op %0d group v%0d count %0d",
              i,
              k,
              r.uop.group_base,
              r.uop.group_count
              ));
        for (int j = 0; j < regs; j++) begin
          check(r.pgroup[j] == u_rename.map_table[8+j], $sformatf(
                "permutation %0d micro-op %0d pgroup[%0d]", i, k, j));
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      ruop_t r = uop_of(insn + 2, k);
      check(r.uop.src1 == 5'(24 + 2 * k) && r.uop.src3_valid && r.uop.src3 == 5'(25 + 2 * k),
            $sformatf("vrgatherei16 micro-op %0d reads v%0d and v%0d", k, r.uop.src1, r.uop.src3));
    end
    repeat (20) @(posedge clk);
    finish_test("permute_groups", start_errors);
  endtask

  // NARROWING PAIRS AND OVERLAP
  // Destination register j is written by micro-ops 2j and 2j+1, the first a
  // chain register that the second merges into and maps.
  task automatic test_narrow_pairs();
    int start_errors = errors;
    int insn;
    int traps_before;
    logic [PREG_W-1:0] old_map[4];

    // vnsrl.wv v8, v16, v24 at SEW 16, LMUL 4
    settle();
    for (int j = 0; j < 4; j++) old_map[j] = u_rename.map_table[8+j];
    insn = dispatched;
    dispatch(opv(6'h2c, 1'b1, 5'd16, 5'd24, 3'b000, 5'd8), E16M4, vlmax(E16M4));
    settle();
    check(uops_of(insn) == 8, $sformatf("vnsrl.wv split into %0d micro-ops", uops_of(insn)));
    for (int k = 0; k < uops_of(insn); k++) begin
      ruop_t r = uop_of(insn, k);
      check(r.uop.op == OP_NSRL && !r.uop.illegal && r.uop.dst == 5'(8 + k / 2)
            && r.uop.src2 == 5'(16 + k) && r.uop.src1 == 5'(24 + k / 2) && !r.uop.src3_valid,
            $sformatf("vnsrl.wv micro-op %0d registers", k));
      check(r.uop.dst_chain == (k % 2 == 0) && r.uop.index == UOP_IDX_W'(k)
            && r.uop.elem_base == VL_W'((k / 2) * (VLEN / 16)) && r.uop.src_eew == SEW_32,
            $sformatf("vnsrl.wv micro-op %0d chain, part or element base", k));
      check(k % 2 == 0 || r.uop.old_valid, $sformatf(
            "vnsrl.wv micro-op %0d does not read the chain register", k));
      check(r.pold == ((k % 2 == 0) ? old_map[k/2] : uop_of(insn, k - 1).pdst), $sformatf(
            "vnsrl.wv micro-op %0d merges p%0d", k, r.pold));
    end
    for (int j = 0; j < 4; j++) begin
      check(u_rename.map_table[8+j] == uop_of(insn, 2 * j + 1).pdst, $sformatf(
            "v%0d not mapped to the second micro-op of its pair", 8 + j));
    end

    // The destination may overlap the lowest part of the source group.
    traps_before = traps;
    insn = dispatched;
    dispatch(opv(6'h2f, 1'b1, 5'd16, 5'd3, 3'b011, 5'd16), E8M1, vlmax(E8M1));
    dispatch(opv(6'h2e, 1'b0, 5'd4, 5'd0, 3'b100, 5'd4), E16MF2, vlmax(E16MF2));
    settle();
    check(!uop_of(insn, 0).uop.illegal && uops_of(insn) == 2 && uop_of(insn, 0).uop.src2 == 5'd16
          && uop_of(insn, 1).uop.src2 == 5'd17 && uop_of(insn, 1).uop.dst == 5'd16,
          "vnclip.wi v16, v16 at LMUL 1 is not two micro-ops over v16 and v17");
    check(!uop_of(insn + 1, 0).uop.illegal && uops_of(insn + 1) == 1
          && !uop_of(insn + 1, 0).uop.dst_chain && uop_of(insn + 1, 0).uop.old_valid,
          "masked vnclipu.wx v4, v4 at LMUL 1/2 is not one micro-op keeping its tail");
    check(traps == traps_before, "a legal narrowing overlap trapped");

    // Every other overlap of the destination with the wide source is reserved.
    insn = dispatched;
    dispatch(opv(6'h2c, 1'b1, 5'd16, 5'd1, 3'b011, 5'd17), E8M1, vlmax(E8M1));
    settle();
    repeat (10) @(posedge clk);
    dispatch(opv(6'h2d, 1'b1, 5'd8, 5'd1, 3'b011, 5'd10), E16M2, vlmax(E16M2));
    settle();
    repeat (10) @(posedge clk);
    dispatch(opv(6'h2c, 1'b1, 5'd16, 5'd1, 3'b011, 5'd20), E16M4, vlmax(E16M4));
    settle();
    repeat (10) @(posedge clk);
    dispatch(opv(6'h2c, 1'b0, 5'd8, 5'd1, 3'b011, 5'd0), E8M1, vlmax(E8M1));
    settle();
    repeat (10) @(posedge clk);
    check(uop_of(insn, 0).uop.illegal, "vnsrl.wi v17, v16 at LMUL 1 is legal");
    check(uop_of(insn + 1, 0).uop.illegal, "vnsra.wi v10, v8 at LMUL 2 is legal");
    check(uop_of(insn + 2, 0).uop.illegal, "vnsrl.wi v20, v16 at LMUL 4 is legal");
    check(uop_of(insn + 3, 0).uop.illegal, "masked vnsrl.wi v0 is legal");
    check(traps == traps_before + 4, $sformatf(
          "%0d traps for four illegal narrowing overlaps", traps - traps_before));
    finish_test("narrow_pairs_overlap", start_errors);
  endtask

  // ARITHMETIC DECODE
  task automatic test_arith_decode();
    int start_errors = errors;
    int insn;
    int traps_before;

    // vsmul.vv, vsadd.vv and vnclip.wv set vxsat, so they commit after executing
    insn = dispatched;
    dispatch(opv(6'h27, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24), E32M1, vlmax(E32M1));
    dispatch(opv(6'h21, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24), E32M1, vlmax(E32M1));
    dispatch(opv(6'h2f, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24), E32M1, vlmax(E32M1));
    settle();
    check(uop_of(insn, 0).uop.op == OP_SMUL && uop_of(insn, 0).uop.exec_commit,
          "vsmul does not wait for execution to commit");
    check(uop_of(insn + 1, 0).uop.op == OP_SADD && uop_of(insn + 1, 0).uop.exec_commit,
          "vsadd does not wait for execution to commit");
    check(uop_of(insn + 2, 0).uop.op == OP_NCLIP && uop_of(insn + 2, 0).uop.exec_commit,
          "vnclip does not wait for execution to commit");
    check(!uop_of(insn + 2, 0).uop.illegal && uop_of(insn + 2, 0).uop.src2 == 5'd8,
          "vnclip.wv shape");

    // vsmul and vmulh at SEW 64 are not in Zve64x
    traps_before = traps;
    insn = dispatched;
    dispatch(opv(6'h27, 1'b1, 5'd8, 5'd16, 3'b000, 5'd24), E64M1, vlmax(E64M1));
    settle();
    repeat (10) @(posedge clk);
    dispatch(opv(6'h27, 1'b1, 5'd8, 5'd16, 3'b010, 5'd24), E64M1, vlmax(E64M1));
    settle();
    repeat (10) @(posedge clk);
    check(uop_of(insn, 0).uop.illegal, "vsmul.vv at SEW 64 is legal");
    check(uop_of(insn + 1, 0).uop.illegal, "vmulh.vv at SEW 64 is legal");
    check(traps == traps_before + 2, $sformatf(
          "%0d traps for two illegal instructions", traps - traps_before));
    finish_test("arith_decode", start_errors);
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    traps = 0;
    dispatched = 0;
    trace = $test$plusargs("trace");
    epoch = 1'b0;
    hold_xlu = 1'b0;
    dispatch_valid = 1'b0;
    dispatch_insn = '0;
    dispatch_rs1 = '0;
    dispatch_vtype = '0;
    dispatch_vill = 1'b0;
    dispatch_vl = '0;
    ctrl.init_done = 1'b0;
    ctrl.vlsu_idle = 1'b1;
    preg.vlsu_busy = '0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);
    ctrl.init_done <= 1'b1;
    @(posedge clk);

    test_gather_index();
    test_slide_group();
    test_compare_chain();
    test_segments();
    test_store_sweep();
    test_whole_and_mask();
    test_permute_groups();
    test_arith_decode();
    test_narrow_pairs();

    repeat (50) @(posedge clk);
    check(!status_busy, "unit still busy at the end");
    if (errors != 0 && failed == 0) failed++;
    $display("RESULT tb_seq_rename passed=%0d failed=%0d", passed, failed);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("RESULT tb_seq_rename passed=%0d failed=%0d watchdog", passed, failed + 1);
    $finish;
  end

endmodule
