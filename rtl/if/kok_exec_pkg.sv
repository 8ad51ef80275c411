// Bank schedule and command formats of the execution cluster.
package kok_exec_pkg;

  import kok_pkg::*;

  // PIPES AND BANKS
  localparam int unsigned INT_PIPES = 2;
  localparam int unsigned PIPE_ALU = 0;
  localparam int unsigned PIPE_FXP = 1;
  localparam int unsigned PIPE_MAC = 2;
  localparam int unsigned SPREAD_PIPES = 3;  // the integer pipes and the multiply pipe
  localparam int unsigned SAT_PIPES = 3;  // pipes that report saturation
  localparam int unsigned READ_PORTS = 2;  // per bank
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned LANE_BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned SLICE_BITS = LANE_REG_BYTES * 8;  // both beats of one lane
  localparam int unsigned FRAG_W = VLENB;  // mask bits of one micro-op at most
  localparam int unsigned FRAG_GRAIN = VLENB / 8;  // elements of one register at SEW 64

  // SCHEDULE
  // Offsets count cycles from the select cycle of an unmasked micro-op. A
  // selected micro-op spends one cycle in the distribution register, so no
  // pick ever reserves offset 1, which is left to the load-store port. A
  // masked micro-op reads v0 first and runs every later access one cycle
  // later than an unmasked one.
  localparam int unsigned SLOT_OFFSETS = 11;
  localparam int unsigned OFF_PORT = 1;
  localparam int unsigned OFF_MASK_READ = 2;
  localparam int unsigned OFF_SRC_READ = 2;
  localparam int unsigned OFF_OLD_READ = 3;
  localparam int unsigned OFF_WRITE = 4;
  localparam int unsigned OFF_ADDEND_READ = 3;
  localparam int unsigned OFF_PACK_READ = 5;  // old vd of a mask result
  localparam int unsigned OFF_PACK_WRITE = 6;
  localparam int unsigned OFF_MAC_WRITE = 6;
  localparam int unsigned OFF_NET_READ = 2;
  localparam int unsigned OFF_SPREAD_READ = 2;  // both beats of a narrow source
  localparam int unsigned MASK_DELAY = 1;
  localparam int unsigned LATE_DELAY = 2;  // masked, with two spread sources
  // The divider posts each result write beyond the reach of every pick.
  localparam int unsigned OFF_POST = SLOT_OFFSETS - 1;

  // Stages of the flight record, counted from the first source read (R0).
  localparam int unsigned FLIGHT_STAGES = 6;
  localparam int unsigned FLIGHT_WAKE = 1;  // consumers may select from R0+2
  localparam int unsigned FLIGHT_LAST_WRITE = 3;
  localparam int unsigned FLIGHT_REPORT = 4;  // saturation flags of both beats seen
  localparam int unsigned PACK_WAKE = 3;  // mask results, written in R0+4 and R0+5
  localparam int unsigned PACK_LAST_WRITE = 5;
  localparam int unsigned MAC_STAGES = 7;
  localparam int unsigned MAC_WAKE = 3;  // consumers may select from R0+4
  localparam int unsigned MAC_LAST_WRITE = 5;
  localparam int unsigned MAC_REPORT = 6;

  // Divider cycles from start to done for one beat, by SEW.
  localparam int unsigned DIV_CYCLES[4] = '{81, 73, 69, 67};
  localparam int unsigned DIV_COUNT_W = 9;

  typedef logic [1:0] port_count_t;

  typedef struct packed {
    port_count_t [SLOT_OFFSETS-1:0][BANKS-1:0] reads;
    logic [SLOT_OFFSETS-1:0][BANKS-1:0]        writes;
  } bank_slots_t;

  // COMMANDS
  // Source read command of an integer pipe, one beat per cycle.
  typedef struct packed {
    logic              valid;
    logic              beat;
    op_e               op;
    sew_e              sew;       // element width, sets the active bytes and v0 bits
    sew_e              data_sew;  // datapath width, the source SEW of a widening op
    vxrm_e             vxrm;
    logic [VL_W-1:0]   vl;
    logic [VL_W-1:0]   vstart;
    logic [VL_W-1:0]   elem_base;
    logic              use_scalar;
    logic [XLEN-1:0]   scalar;
    logic              src1_valid;
    logic              src2_valid;
    logic              old_valid;
    logic              mask_valid;
    logic              part;       // half of the destination a narrowing micro-op writes
    logic [PREG_W-1:0] psrc1;
    logic [PREG_W-1:0] psrc2;
    logic [PREG_W-1:0] pold;
    logic [PREG_W-1:0] pdst;
  } pipe_cmd_t;

  // v0 read for a masked micro-op, one cycle ahead of its first source read.
  typedef struct packed {
    logic              valid;
    logic [PREG_W-1:0] preg;
    logic [VL_W-1:0]   elem_base;
  } mask_cmd_t;

  // Operand network read of the cross-lane unit.
  typedef struct packed {
    logic                 valid;
    op_e                  op;
    sew_e                 sew;
    logic [PREG_W-1:0]    preg;
    logic                 beat;
    logic [ROB_IDX_W-1:0] rob_idx;
  } net_cmd_t;

  // Narrow source reads for the spread stage, one cycle ahead of the first
  // read of the wide operands. A read of operand a marked early comes one
  // cycle sooner still and is held a cycle longer.
  typedef struct packed {
    logic              valid;
    logic [1:0]        pipe;
    logic              a_valid;
    logic              a_early;
    logic [PREG_W-1:0] preg_a;
    logic              b_valid;
    logic [PREG_W-1:0] preg_b;
    logic [1:0]        factor_log;  // element slots per source element, log2
    logic [2:0]        part;        // part of the source register
    sew_e              sew;         // width of the element slots
  } spread_cmd_t;

  // BANK MAPPING
  function automatic logic [BANK_W-1:0] bank_of(logic [PREG_W-1:0] preg, logic beat);
    return {preg[0], beat};
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [PREG_W-1:0] preg);
    return ROW_W'(preg >> 1);
  endfunction

  // SLOT ARITHMETIC
  function automatic bank_slots_t add_read(bank_slots_t slots, int unsigned offset,
                                           logic [PREG_W-1:0] preg, logic beat);
    bank_slots_t result = slots;
    result.reads[offset][bank_of(preg, beat)] += 2'd1;
    return result;
  endfunction

  function automatic bank_slots_t add_write(bank_slots_t slots, int unsigned offset,
                                            logic [PREG_W-1:0] preg, logic beat);
    bank_slots_t result = slots;
    result.writes[offset][bank_of(preg, beat)] = 1'b1;
    return result;
  endfunction

  function automatic bank_slots_t slots_add(bank_slots_t a, bank_slots_t b);
    bank_slots_t result;
    for (int unsigned o = 0; o < SLOT_OFFSETS; o++) begin
      for (int unsigned k = 0; k < BANKS; k++) begin
        result.reads[o][k]  = a.reads[o][k] + b.reads[o][k];
        result.writes[o][k] = a.writes[o][k] | b.writes[o][k];
      end
    end
    return result;
  endfunction

  function automatic logic slots_fit(bank_slots_t used, bank_slots_t want);
    logic fit = 1'b1;
    for (int unsigned o = 0; o < SLOT_OFFSETS; o++) begin
      for (int unsigned k = 0; k < BANKS; k++) begin
        if (3'(used.reads[o][k]) + 3'(want.reads[o][k]) > 3'(READ_PORTS)) fit = 1'b0;
        if (used.writes[o][k] && want.writes[o][k]) fit = 1'b0;
      end
    end
    return fit;
  endfunction

  // One cycle later, offset o becomes offset o-1.
  function automatic bank_slots_t slots_advance(bank_slots_t slots);
    bank_slots_t result = '0;
    for (int unsigned o = 1; o < SLOT_OFFSETS; o++) begin
      result.reads[o-1]  = slots.reads[o];
      result.writes[o-1] = slots.writes[o];
    end
    return result;
  endfunction

  // Compares and carry-outs write a mask result through the operand network.
  function automatic logic mask_result_op(op_e op);
    return op inside {OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT,
        OP_MADC, OP_MSBC};
  endfunction

  // Narrowing ops pack their results across lanes and write them like a
  // mask result, two cycles after W.
  function automatic logic narrowing_op(op_e op);
    return op inside {OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP};
  endfunction

  function automatic logic late_write_op(op_e op);
    return mask_result_op(op) || narrowing_op(op);
  endfunction

  // SPREAD OPERANDS
  // Widening ops run the datapath at the source SEW on 2*SEW element slots.
  function automatic logic widening_op(op_e op);
    return op inside {OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W,
        OP_WSUB_W, OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS};
  endfunction

  // Element slots per narrow source element, log2.
  function automatic logic [1:0] spread_log(op_e op);
    unique case (op)
      OP_ZEXT2, OP_SEXT2: return 2'd1;
      OP_ZEXT4, OP_SEXT4: return 2'd2;
      OP_ZEXT8, OP_SEXT8: return 2'd3;
      default:            return (widening_op(op) || narrowing_op(op)) ? 2'd1 : 2'd0;
    endcase
  endfunction

  // Operand a is vs1 spread, and operand b is vs2 spread. The shift amounts
  // of a narrowing .wv op are spread to the 2*SEW slots of its wide vs2.
  function automatic logic spread_a_op(op_e op, logic use_scalar);
    return (widening_op(op) || narrowing_op(op)) && !use_scalar;
  endfunction

  function automatic logic spread_b_op(op_e op);
    return spread_log(op) != 2'd0 && !narrowing_op(op) && !(op inside {OP_WADDU_W, OP_WADD_W,
        OP_WSUBU_W, OP_WSUB_W});
  endfunction

  function automatic logic spreads_a(uop_t uop);
    return spread_a_op(uop.op, uop.use_scalar) && uop.src1_valid;
  endfunction

  function automatic logic spreads_b(uop_t uop);
    return spread_b_op(uop.op);
  endfunction

  // Width of the element slots that spread sources are placed in.
  function automatic sew_e spread_sew(uop_t uop);
    return narrowing_op(uop.op) ? uop.src_eew : uop.dst_eew;
  endfunction

  function automatic logic spread_uop(uop_t uop);
    return spreads_a(uop) || spreads_b(uop);
  endfunction

  // Cycles by which a micro-op starts its pipe late. A masked or spread
  // micro-op reads v0 or its narrow sources first. A masked one with two
  // spread sources reads vs1 first and then v0 and vs2, because the three
  // registers can share a bank parity and a bank has two read ports.
  function automatic logic [1:0] start_delay(uop_t uop);
    if (uop.mask_valid && spreads_a(uop) && spreads_b(uop)) return 2'(LATE_DELAY);
    return (uop.mask_valid || spread_uop(uop)) ? 2'(MASK_DELAY) : 2'd0;
  endfunction

  // Bank accesses of an integer pipe micro-op, relative to its select cycle.
  function automatic bank_slots_t arith_slots(ruop_t ruop);
    bank_slots_t result = '0;
    int unsigned shift = int'(start_delay(ruop.uop));
    int unsigned late = (shift == LATE_DELAY) ? 1 : 0;
    logic pack = late_write_op(ruop.uop.op);
    logic spread_a = spreads_a(ruop.uop);
    logic spread_b = spreads_b(ruop.uop);
    if (ruop.uop.mask_valid) begin
      result = add_read(result, OFF_MASK_READ + late, ruop.pmask, 1'b0);
      result = add_read(result, OFF_MASK_READ + late, ruop.pmask, 1'b1);
    end
    if (spread_a) begin
      result = add_read(result, OFF_SPREAD_READ, ruop.psrc1, 1'b0);
      result = add_read(result, OFF_SPREAD_READ, ruop.psrc1, 1'b1);
    end
    if (spread_b) begin
      result = add_read(result, OFF_SPREAD_READ + late, ruop.psrc2, 1'b0);
      result = add_read(result, OFF_SPREAD_READ + late, ruop.psrc2, 1'b1);
    end
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (ruop.uop.src1_valid && !ruop.uop.use_scalar && !spread_a) begin
        result = add_read(result, OFF_SRC_READ + shift + b, ruop.psrc1, b[0]);
      end
      if (ruop.uop.src2_valid && !spread_b) begin
        result = add_read(result, OFF_SRC_READ + shift + b, ruop.psrc2, b[0]);
      end
      if (ruop.uop.old_valid) begin
        result =
            add_read(result, (pack ? OFF_PACK_READ : OFF_OLD_READ) + shift + b, ruop.pold, b[0]);
      end
      if (ruop.uop.dst_valid) begin
        result =
            add_write(result, (pack ? OFF_PACK_WRITE : OFF_WRITE) + shift + b, ruop.pdst, b[0]);
      end
    end
    return result;
  endfunction

  // vmadd and vnmsub multiply old vd and add vs2, the others add old vd.
  function automatic logic multiplies_old(op_e op);
    return op inside {OP_MADD, OP_NMSUB};
  endfunction

  // Bank accesses of a multiply-accumulate micro-op. The addend, or old vd
  // for the merge, is read one cycle after the multiplicands.
  function automatic bank_slots_t mac_slots(ruop_t ruop);
    bank_slots_t result = '0;
    int unsigned shift = int'(start_delay(ruop.uop));
    int unsigned late = (shift == LATE_DELAY) ? 1 : 0;
    logic swap = multiplies_old(ruop.uop.op);
    logic spread_a = spreads_a(ruop.uop);
    logic spread_b = spreads_b(ruop.uop);
    if (ruop.uop.mask_valid) begin
      result = add_read(result, OFF_MASK_READ + late, ruop.pmask, 1'b0);
      result = add_read(result, OFF_MASK_READ + late, ruop.pmask, 1'b1);
    end
    if (spread_a) begin
      result = add_read(result, OFF_SPREAD_READ, ruop.psrc1, 1'b0);
      result = add_read(result, OFF_SPREAD_READ, ruop.psrc1, 1'b1);
    end
    if (spread_b) begin
      result = add_read(result, OFF_SPREAD_READ + late, ruop.psrc2, 1'b0);
      result = add_read(result, OFF_SPREAD_READ + late, ruop.psrc2, 1'b1);
    end
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (ruop.uop.src1_valid && !ruop.uop.use_scalar && !spread_a) begin
        result = add_read(result, OFF_SRC_READ + shift + b, ruop.psrc1, b[0]);
      end
      if (swap ? ruop.uop.old_valid : ruop.uop.src2_valid && !spread_b) begin
        result = add_read(result, OFF_SRC_READ + shift + b, swap ? ruop.pold : ruop.psrc2, b[0]);
      end
      if (swap ? ruop.uop.src2_valid : ruop.uop.old_valid) begin
        result = add_read(result, OFF_ADDEND_READ + shift + b, swap ? ruop.psrc2 : ruop.pold, b[0]);
      end
      if (ruop.uop.dst_valid) begin
        result = add_write(result, OFF_MAC_WRITE + shift + b, ruop.pdst, b[0]);
      end
    end
    return result;
  endfunction

  // Bank reads of a divide micro-op. Its writes are posted when it finishes.
  function automatic bank_slots_t div_slots(ruop_t ruop);
    bank_slots_t result = arith_slots(ruop);
    result.writes = '0;
    return result;
  endfunction

  // Element 0 of vs2 for a scalar move.
  function automatic bank_slots_t net_slots(ruop_t ruop);
    return add_read('0, OFF_NET_READ, ruop.psrc2, 1'b0);
  endfunction

  // CROSS-LANE STREAM
  // Engines of the cross-lane unit. Each takes one micro-op at a time and
  // receives its registers as a stream of beats over the operand network.
  typedef enum logic [1:0] {
    XLU_PERM   = 2'd0,
    XLU_REDUCE = 2'd1,
    XLU_MASK   = 2'd2,
    XLU_MOVE   = 2'd3   // vmv.x.s
  } xlu_engine_e;

  localparam int unsigned XLU_ENGINES = 4;
  localparam int unsigned OFF_NET_WRITE = 2;  // result beat 0, beat 1 follows
  localparam int unsigned NET_WAKE = 1;  // grant to readiness, in cycles

  function automatic xlu_engine_e xlu_engine(op_e op);
    unique case (op)
      OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX,
          OP_WREDSUMU, OP_WREDSUM:
      return XLU_REDUCE;
      OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA: return XLU_MASK;
      OP_MV_X_S: return XLU_MOVE;
      default: return XLU_PERM;
    endcase
  endfunction

  // Registers of a cross-lane micro-op in the order its engine takes them.
  // Every slot is sent as beat 0 then beat 1, or beat 0 alone when single.
  localparam int unsigned STREAM_FIXED = 6;  // v0, two index, vs2, running, old
  localparam int unsigned STREAM_SLOTS = STREAM_FIXED + MAX_UOPS;

  typedef struct packed {
    logic [STREAM_SLOTS-1:0]             valid;
    logic [STREAM_SLOTS-1:0]             single;
    logic [STREAM_SLOTS-1:0][PREG_W-1:0] preg;
  } stream_t;

  function automatic stream_t stream_of(ruop_t ruop);
    stream_t     result = '0;
    xlu_engine_e engine = xlu_engine(ruop.uop.op);
    logic        perm = engine == XLU_PERM;
    result.preg[0] = ruop.pmask;
    result.preg[1] = ruop.psrc1;
    result.preg[2] = ruop.psrc3;
    result.preg[3] = ruop.psrc2;
    result.preg[4] = ruop.uop.first ? ruop.psrc1 : ruop.pold;
    result.preg[5] = ruop.pold;
    for (int unsigned k = 0; k < MAX_UOPS; k++) result.preg[STREAM_FIXED+k] = ruop.pgroup[k];
    result.valid[0] = ruop.uop.mask_valid && ruop.uop.op != OP_COMPRESS
        && engine inside {XLU_PERM, XLU_REDUCE, XLU_MASK};
    result.valid[1] = perm && ruop.uop.src1_valid && !ruop.uop.use_scalar;
    result.valid[2] = perm && ruop.uop.op == OP_RGATHEREI16 && ruop.uop.src3_valid;
    result.valid[3] = !perm;
    result.valid[4] = engine == XLU_REDUCE;
    result.valid[5] = perm || engine == XLU_REDUCE
        || (engine == XLU_MASK && !(ruop.uop.op inside {OP_CPOP, OP_FIRST}));
    if (perm) result.valid[STREAM_SLOTS-1:STREAM_FIXED] = ruop.pgroup_valid;
    result.single[3] = engine == XLU_MOVE;
    result.single[4] = 1'b1;
    return result;
  endfunction

  // COMMIT MATCH
  function automatic logic committed_now(logic [ROB_IDX_W-1:0] rob_idx,
                                         logic [COMMIT_WIDTH-1:0] commit_valid,
                                         logic [ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH]);
    logic hit = 1'b0;
    for (int unsigned c = 0; c < COMMIT_WIDTH; c++) begin
      if (commit_valid[c] && commit_rob_idx[c] == rob_idx) hit = 1'b1;
    end
    return hit;
  endfunction

  // Pipe command of a selected micro-op, starting with beat 0.
  function automatic pipe_cmd_t pipe_command(ruop_t ruop);
    pipe_cmd_t cmd;
    cmd.valid = 1'b1;
    cmd.beat = 1'b0;
    cmd.op = ruop.uop.op;
    cmd.sew = widening_op(ruop.uop.op) ? ruop.uop.dst_eew : ruop.uop.sew;
    cmd.data_sew = ruop.uop.sew;
    cmd.vxrm = ruop.uop.vxrm;
    cmd.vl = ruop.uop.vl;
    cmd.vstart = ruop.uop.vstart;
    cmd.elem_base = ruop.uop.elem_base;
    cmd.use_scalar = ruop.uop.use_scalar;
    cmd.scalar = ruop.uop.scalar;
    cmd.src1_valid = ruop.uop.src1_valid && !ruop.uop.use_scalar && !spreads_a(ruop.uop);
    cmd.src2_valid = ruop.uop.src2_valid && !spreads_b(ruop.uop);
    cmd.old_valid = ruop.uop.old_valid;
    cmd.mask_valid = ruop.uop.mask_valid;
    cmd.part = ruop.uop.index[0];
    cmd.psrc1 = ruop.psrc1;
    cmd.psrc2 = ruop.psrc2;
    cmd.pold = ruop.pold;
    cmd.pdst = ruop.pdst;
    return cmd;
  endfunction

  function automatic logic [PHYS_REGS-1:0] preg_bit(logic valid, logic [PREG_W-1:0] preg);
    return valid ? (PHYS_REGS'(1) << preg) : '0;
  endfunction

  function automatic logic [PHYS_REGS-1:0] group_pregs(ruop_t ruop);
    logic [PHYS_REGS-1:0] result = '0;
    for (int unsigned k = 0; k < MAX_UOPS; k++) begin
      result |= preg_bit(ruop.pgroup_valid[k], ruop.pgroup[k]);
    end
    return result;
  endfunction

  // Every source a micro-op reads is ready, its whole source group included.
  function automatic logic all_sources_ready(ruop_t ruop, logic [PHYS_REGS-1:0] ready);
    logic [PHYS_REGS-1:0] wanted;
    wanted = preg_bit(ruop.uop.src1_valid && !ruop.uop.use_scalar, ruop.psrc1) |
        preg_bit(ruop.uop.src2_valid, ruop.psrc2) | preg_bit(ruop.uop.src3_valid, ruop.psrc3) |
        preg_bit(ruop.uop.old_valid, ruop.pold) | preg_bit(ruop.uop.mask_valid, ruop.pmask) |
        group_pregs(ruop);
    return (wanted & ~ready) == '0;
  endfunction

  // Every register a micro-op reads or writes.
  function automatic logic [PHYS_REGS-1:0] ruop_pregs(ruop_t ruop);
    return preg_bit(ruop.uop.src1_valid && !(ruop.uop.use_scalar && ruop.uop.unit != UNIT_MEM),
                    ruop.psrc1) | preg_bit(ruop.uop.src2_valid, ruop.psrc2) |
        preg_bit(ruop.uop.src3_valid, ruop.psrc3) | preg_bit(ruop.uop.old_valid, ruop.pold) |
        preg_bit(ruop.uop.mask_valid, ruop.pmask) | preg_bit(ruop.uop.dst_valid, ruop.pdst) |
        group_pregs(ruop);
  endfunction

  // LANE BEATS
  // Register byte of byte i of a lane's beat.
  function automatic logic [VL_W-1:0] lane_reg_byte(logic [LANE_W-1:0] lane, logic beat,
                                                    int unsigned i);
    return VL_W'(lane * LANE_REG_BYTES + i) + (beat ? VL_W'(LANE_BYTES) : '0);
  endfunction

  // Element index of every byte of a lane's beat.
  function automatic logic [LANE_BYTES-1:0][VL_W-1:0] lane_elements(
      logic [LANE_W-1:0] lane, logic beat, sew_e sew, logic [VL_W-1:0] elem_base);
    logic [LANE_BYTES-1:0][VL_W-1:0] element;
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      element[i] = elem_base + (lane_reg_byte(lane, beat, i) >> sew);
    end
    return element;
  endfunction

  // Bytes whose element lies in [vstart, vl).
  function automatic logic [LANE_BYTES-1:0] body_bytes(logic [LANE_W-1:0] lane, pipe_cmd_t cmd);
    logic [LANE_BYTES-1:0][VL_W-1:0] element = lane_elements(
        lane, cmd.beat, cmd.sew, cmd.elem_base
    );
    logic [LANE_BYTES-1:0] body;
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      body[i] = element[i] >= cmd.vstart && element[i] < cmd.vl;
    end
    return body;
  endfunction

  function automatic logic [LANE_BEAT_BITS-1:0] replicate_scalar(sew_e sew,
                                                                 logic [XLEN-1:0] scalar);
    unique case (sew)
      SEW_8:   return {8{scalar[7:0]}};
      SEW_16:  return {4{scalar[15:0]}};
      SEW_32:  return {2{scalar[31:0]}};
      default: return scalar;
    endcase
  endfunction

  // v0 bit of each byte's element, from the micro-op's mask fragment.
  function automatic logic [LANE_BYTES-1:0] fragment_bytes(logic [LANE_W-1:0] lane, logic beat,
                                                           sew_e sew, logic [FRAG_W-1:0] fragment);
    logic [LANE_BYTES-1:0] select;
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      select[i] = fragment[$clog2(FRAG_W)'(lane_reg_byte(lane, beat, i)>>sew)];
    end
    return select;
  endfunction

  // Body bytes, and for a masked micro-op only those whose v0 bit is set.
  function automatic logic [LANE_BYTES-1:0] active_bytes(
      logic [LANE_W-1:0] lane, logic beat, sew_e sew, logic [LANE_BYTES-1:0] body, logic mask_valid,
      logic [FRAG_W-1:0] fragment);
    return body & (mask_valid ? fragment_bytes(lane, beat, sew, fragment) : '1);
  endfunction

  function automatic logic [LANE_BEAT_BITS-1:0] byte_bits(logic [LANE_BYTES-1:0] bytes);
    logic [LANE_BEAT_BITS-1:0] bits;
    for (int unsigned i = 0; i < LANE_BYTES; i++) bits[8*i+:8] = {8{bytes[i]}};
    return bits;
  endfunction

  // Active bits take the result and the others the old destination, or zero
  // when the micro-op reads no old destination.
  function automatic logic [LANE_BEAT_BITS-1:0] merge_old(
      logic [LANE_BEAT_BITS-1:0] active, logic [LANE_BEAT_BITS-1:0] result, logic old_valid,
      logic [LANE_BEAT_BITS-1:0] old);
    return (active & result) | (~active & (old_valid ? old : '0));
  endfunction

endpackage
