// Legality check and micro-op template of one dispatched instruction.
module kok_decoder
  import kok_pkg::*;
  import kok_seq_pkg::*;
(
    input  logic   [    31:0] insn,
    input  logic   [XLEN-1:0] rs1,
    input  logic   [XLEN-1:0] rs2,
    input  vtype_t            vtype,
    input  logic              vill,
    input  logic   [VL_W-1:0] vl,
    input  logic   [VL_W-1:0] vstart,
    input  vxrm_e             vxrm,
    output dec_t              dec
);

  localparam int unsigned VLEN_LOG = $clog2(VLEN);
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPMVX = 3'b110;

  // Unsigned register range [base, base + count) against another. Sizes
  // are in registers and never exceed eight.
  function automatic logic ranges_meet(logic [4:0] a, logic [3:0] a_count, logic [4:0] b,
                                       logic [3:0] b_count);
    return ({1'b0, a} < 6'(b) + 6'(b_count)) && ({1'b0, b} < 6'(a) + 6'(a_count));
  endfunction

  // Overlap of the destination with a source of another EEW is legal only
  // in the highest part of the destination (widening, source EMUL at
  // least one) or in the lowest part of the source (narrowing).
  function automatic logic overlap_bad(logic [4:0] d, logic [3:0] d_count, logic signed [3:0] d_eew,
                                       logic [4:0] s, logic [3:0] s_count, logic signed [3:0] s_eew,
                                       logic s_fractional, logic apart);
    if (!ranges_meet(d, d_count, s, s_count)) return 1'b0;
    if (apart) return 1'b1;
    if (d_eew == s_eew) return 1'b0;
    if (d_eew > s_eew) return s_fractional || (6'(d) + 6'(d_count) != 6'(s) + 6'(s_count));
    return d != s;
  endfunction

  function automatic reg_step_t step_of(logic signed [3:0] diff);
    reg_step_t step;
    step.fixed  = 1'b0;
    step.down   = diff < 0;
    step.amount = (diff < 0) ? 2'(-diff) : 2'(diff);
    return step;
  endfunction

  function automatic logic [1:0] regs_log_of(logic signed [3:0] emul);
    return (emul > 0) ? 2'(emul) : 2'd0;
  endfunction

  function automatic sew_e eew_of(logic signed [3:0] eew);
    return (eew < 0) ? SEW_8 : (eew > 3) ? SEW_64 : sew_e'(eew[1:0]);
  endfunction

  insn_class_t       cls;
  logic        [2:0] funct3;
  logic              vm;
  logic        [4:0] vd;
  logic        [4:0] vs1;
  logic        [4:0] vs2;
  logic        [2:0] nf;
  logic              form_vx;
  logic              form_vi;

  assign funct3 = insn[14:12];
  assign vm = insn[25];
  assign vd = insn[11:7];
  assign vs1 = insn[19:15];
  assign vs2 = insn[24:20];
  assign nf = insn[31:29];
  assign form_vx = !cls.mem && (funct3 == F3_OPIVX || funct3 == F3_OPMVX);
  assign form_vi = !cls.mem && funct3 == F3_OPIVI && cls.op != OP_MVNR;

  // VECTOR TYPE
  logic signed [3:0] sew_log;
  logic signed [3:0] lmul_log;
  logic              vtype_ok;
  logic signed [4:0] vlmax_log;
  logic              vl_over;

  assign sew_log = 4'(vtype.sew);
  assign lmul_log = 4'(signed'(vtype.lmul));
  assign vtype_ok = !vill && !vtype.sew_rsv && vtype.lmul != LMUL_RSV
                 && !(lmul_log < 0 && sew_log > 4'sd3 + lmul_log);
  assign vlmax_log = 5'(VLEN_LOG - 3) - 5'(sew_log) + 5'(lmul_log);
  assign vl_over = vlmax_log < 0 || {1'b0, vl} > ((VL_W + 1)'(1) << vlmax_log[3:0]);

  kok_decode_table u_table (
      .insn   (insn),
      .sew_log(sew_log),
      .cls    (cls)
  );

  // OPERAND GROUPS
  logic signed [3:0] dst_emul;
  logic signed [3:0] vs1_emul;
  logic signed [3:0] vs2_emul;
  logic        [1:0] whole_log;
  logic        [1:0] dst_regs_log;
  logic        [1:0] vs1_regs_log;
  logic        [1:0] vs2_regs_log;
  logic        [6:0] data_count;  // vd registers of every field
  logic        [3:0] vs1_count;
  logic        [3:0] vs2_count;
  logic        [3:0] fields;
  logic signed [3:0] dst_eew;
  logic signed [3:0] vs2_eew;

  always_comb begin
    unique case (cls.whole_regs)
      4'd2: whole_log = 2'd1;
      4'd4: whole_log = 2'd2;
      4'd8: whole_log = 2'd3;
      default: whole_log = 2'd0;
    endcase
  end

  // Whole-register moves run at SEW, or bytes when vtype is not valid.
  assign dst_eew = (cls.op == OP_MVNR) ? (vtype_ok ? sew_log : 4'sd0) : cls.dst_eew;
  assign vs2_eew = (cls.op == OP_MVNR) ? dst_eew : cls.vs2_eew;
  assign dst_emul = cls.vtype_free ? 4'(whole_log) : lmul_log + dst_eew - sew_log;
  assign vs1_emul = lmul_log + cls.vs1_eew - sew_log;
  assign vs2_emul = cls.vtype_free ? 4'(whole_log) : lmul_log + vs2_eew - sew_log;
  assign dst_regs_log = (cls.dst_kind == OPD_GROUP) ? regs_log_of(dst_emul) : 2'd0;
  assign vs1_regs_log = (cls.vs1_kind == OPD_GROUP) ? regs_log_of(vs1_emul) : 2'd0;
  assign vs2_regs_log = (cls.vs2_kind == OPD_GROUP) ? regs_log_of(vs2_emul) : 2'd0;
  assign fields = (cls.mem && cls.umop != UMOP_WHOLE) ? 4'(nf) + 4'd1 : 4'd1;
  assign data_count = 7'(fields) << dst_regs_log;
  assign vs1_count = 4'd1 << vs1_regs_log;
  assign vs2_count = 4'd1 << vs2_regs_log;

  // LEGALITY
  logic bad_vtype;
  logic bad_width;
  logic bad_align;
  logic bad_overlap;
  logic bad_form;
  logic bad_vstart;
  logic legal;

  function automatic logic group_bad(opd_kind_e kind, logic [4:0] register, logic signed [3:0] eew,
                                     logic signed [3:0] emul);
    if (kind == OPD_ONE) return eew > 4'sd3;
    if (kind != OPD_GROUP) return 1'b0;
    if (eew < 0 || eew > 4'sd3 || emul < -4'sd3 || emul > 4'sd3) return 1'b1;
    return (register & ((5'd1 << regs_log_of(emul)) - 5'd1)) != 5'd0;
  endfunction

  always_comb begin
    bad_vtype = !cls.vtype_free && (!vtype_ok || vl_over);
    bad_width = cls.no_sew64 && sew_log == 4'sd3;
    bad_form  = (cls.vm_one && !vm) || (cls.vm_zero && vm) || (cls.vs2_zero && vs2 != 5'd0);
    if (cls.vtype_free) begin
      bad_form = bad_form || !(cls.whole_regs inside {4'd1, 4'd2, 4'd4, 4'd8});
    end
    bad_vstart = !cls.mem && vstart != '0;

    bad_align = group_bad(cls.dst_kind, vd, dst_eew, dst_emul) ||
        group_bad(cls.vs1_kind, vs1, cls.vs1_eew, vs1_emul) ||
        group_bad(cls.vs2_kind, vs2, vs2_eew, vs2_emul);
    if (cls.mem) bad_align = bad_align || data_count > 7'd8 || 7'(vd) + data_count > 7'd32;

    bad_overlap = 1'b0;
    if (!cls.store && (cls.dst_kind == OPD_GROUP || cls.dst_kind == OPD_MASK)) begin
      // a mask destination behaves as the narrowest EEW
      if (cls.vs1_kind == OPD_GROUP || cls.vs1_kind == OPD_MASK) begin
        bad_overlap = bad_overlap || overlap_bad(
          vd,
          4'(data_count),
          (cls.dst_kind == OPD_MASK) ? -4'sd1 : dst_eew,
          vs1,
          vs1_count,
          (cls.vs1_kind == OPD_MASK) ? -4'sd1 : cls.vs1_eew,
          vs1_emul < 0,
          cls.vs1_apart
        );
      end
      if (cls.vs2_kind == OPD_GROUP || cls.vs2_kind == OPD_MASK) begin
        bad_overlap = bad_overlap || overlap_bad(
          vd,
          4'(data_count),
          (cls.dst_kind == OPD_MASK) ? -4'sd1 : dst_eew,
          vs2,
          vs2_count,
          (cls.vs2_kind == OPD_MASK) ? -4'sd1 : vs2_eew,
          vs2_emul < 0,
          cls.vs2_apart
        );
      end
      // masked destination over v0
      if (!vm && vd == 5'd0 && (cls.dst_kind == OPD_GROUP || cls.v0_apart)) bad_overlap = 1'b1;
    end

    legal = cls.known && !bad_vtype && !bad_width && !bad_form && !bad_vstart && !bad_align
         && !bad_overlap;
  end

  // SEGMENT STORE RANGES
  logic                      seg_store;
  logic signed [        5:0] range_log_s;
  logic signed [        5:0] elem_log;
  logic        [SHIFT_W-1:0] index_shift;  // index register bytes, log2

  assign seg_store = cls.store && cls.shape == SHAPE_MEM && nf != 3'd0;
  assign elem_log = 6'(VLENB_LOG) - 6'(eew_of(dst_eew));
  assign index_shift = SHIFT_W'(VLENB_LOG) - SHIFT_W'(eew_of(vs2_eew));
  assign range_log_s = segment_range_log(
      nf, eew_of(dst_eew), eew_of(vs2_eew), cls.vs2_kind == OPD_GROUP, dst_regs_log
  );

  // MICRO-OP TEMPLATE
  logic [VL_W-1:0] whole_evl;
  logic [VL_W-1:0] mask_evl;
  logic signed [3:0] step_eew;
  logic masked_keeps;

  assign whole_evl = VL_W'((VLENB << whole_log) >> dst_eew[1:0]);
  assign mask_evl = VL_W'(((VL_W + 3)'(vl) + (VL_W + 3)'(7)) >> 3);
  assign step_eew = (cls.shape == SHAPE_CHAIN) ? sew_log : dst_eew;

  // Merge and carry forms read v0 as an operand, so every body element is written.
  assign masked_keeps = !vm && !(cls.op inside {OP_MERGE, OP_ADC, OP_SBC});

  always_comb begin
    dec = '0;
    dec.tmpl.op = cls.op;
    dec.tmpl.unit = cls.unit;
    dec.tmpl.first = 1'b1;

    // registers
    dec.tmpl.dst_valid = cls.dst_kind != OPD_NONE && !cls.store;
    dec.tmpl.dst = dec.tmpl.dst_valid ? vd : 5'd0;
    if (cls.mem) begin
      dec.tmpl.src1_valid = cls.vs2_kind == OPD_GROUP;
      dec.tmpl.src1 = dec.tmpl.src1_valid ? vs2 : 5'd0;
      dec.tmpl.src3_valid = cls.store;
      dec.tmpl.src3 = cls.store ? vd : 5'd0;
    end else begin
      dec.tmpl.src1_valid = cls.vs1_kind != OPD_NONE;
      dec.tmpl.src1 = dec.tmpl.src1_valid ? vs1 : 5'd0;
      dec.tmpl.src2_valid = cls.vs2_kind != OPD_NONE;
      dec.tmpl.src2 = dec.tmpl.src2_valid ? vs2 : 5'd0;
    end
    dec.tmpl.mask_valid = !vm;

    // element type and range
    dec.tmpl.sew = cls.vtype_free ? eew_of(dst_eew) : vtype.sew;
    dec.tmpl.lmul = cls.vtype_free ? lmul_e'({1'b0, whole_log}) : vtype.lmul;
    dec.tmpl.dst_eew = eew_of(dst_eew);
    dec.tmpl.src_eew = eew_of(vs2_eew);
    if (cls.mem && cls.vs2_kind == OPD_NONE) dec.tmpl.src_eew = eew_of(dst_eew);
    dec.tmpl.vta = vtype_ok && vtype.vta;
    dec.tmpl.vma = vtype_ok && vtype.vma;
    dec.tmpl.vl = cls.vtype_free ? whole_evl : (cls.umop == UMOP_MASK) ? mask_evl : vl;
    dec.tmpl.vstart = vstart;
    dec.tmpl.vxrm = vxrm;

    // scalar operands
    dec.tmpl.use_scalar = cls.mem || form_vx || form_vi;
    if (cls.mem || form_vx) dec.tmpl.scalar = rs1;
    else if (form_vi && cls.imm_zext) dec.tmpl.scalar = XLEN'(vs1);
    else if (form_vi) dec.tmpl.scalar = XLEN'(signed'(vs1));
    dec.tmpl.scalar2 = (cls.mem && cls.mop == MOP_STRIDE) ? rs2 : '0;

    // memory and commit
    dec.tmpl.store = cls.store;
    dec.tmpl.mop = cls.mop;
    dec.tmpl.umop = cls.umop;
    dec.tmpl.fields = (cls.mem && cls.umop != UMOP_WHOLE) ? nf : 3'd0;
    dec.tmpl.resp_kind = cls.resp_kind;
    dec.tmpl.exec_commit = cls.exec_commit;

    // whole source groups
    dec.group_step = STEP_FIXED;
    if (cls.op inside {OP_RGATHER, OP_RGATHEREI16, OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP,
                       OP_SLIDE1DOWN, OP_COMPRESS}) begin
      dec.tmpl.group_valid = 1'b1;
      dec.tmpl.group_base  = vs2;
      dec.tmpl.group_count = (UOP_IDX_W + 1)'(4'd1 << vs2_regs_log);
    end else if (seg_store) begin
      dec.tmpl.group_valid = 1'b1;
      dec.tmpl.group_base = vd;
      dec.tmpl.group_count = (UOP_IDX_W + 1)'((4'(nf) << dst_regs_log) + 4'd1);
      dec.group_step = STEP_ONE;
    end else if (cls.mem && cls.vs2_kind == OPD_GROUP) begin
      dec.tmpl.group_valid = 1'b1;
      dec.tmpl.group_base = vs2;
      dec.tmpl.group_count = (UOP_IDX_W + 1)'(
          (vs2_regs_log > dst_regs_log) ? (4'd1 << (vs2_regs_log - dst_regs_log)) : 4'd1);
    end

    // splitting
    dec.dst_step  = STEP_FIXED;
    dec.src1_step = STEP_FIXED;
    dec.src2_step = STEP_FIXED;
    dec.src3_step = STEP_FIXED;
    unique case (cls.shape)
      SHAPE_ELEM: begin
        dec.regs_log = dst_regs_log;
        dec.dst_step = STEP_ONE;
        if (cls.vs1_kind == OPD_GROUP) dec.src1_step = step_of(4'(vs1_regs_log) - 4'(dst_regs_log));
        if (cls.vs2_kind == OPD_GROUP) dec.src2_step = step_of(4'(vs2_regs_log) - 4'(dst_regs_log));
        dec.src3_step = dec.src2_step;
      end
      SHAPE_CHAIN: begin
        dec.regs_log  = vs2_regs_log;
        dec.src2_step = STEP_ONE;
        if (cls.vs1_kind == OPD_GROUP) dec.src1_step = STEP_ONE;
        dec.chain = 1'b1;
      end
      SHAPE_MEM, SHAPE_WHOLE: begin
        dec.regs_log = dst_regs_log;
        dec.dst_step = STEP_ONE;
        dec.dst_by_field = 1'b1;
        dec.src3_step = STEP_ONE;
        dec.src3_by_field = 1'b1;
        if (cls.vs2_kind == OPD_GROUP) begin
          dec.src1_step = cls.mem ? step_of(4'(vs2_regs_log) - 4'(dst_regs_log)) : STEP_ONE;
          dec.src2_step = STEP_ONE;
        end
      end
      default: dec.regs_log = 2'd0;
    endcase
    if (cls.mem && cls.vs2_kind == OPD_GROUP && !seg_store) dec.group_step = dec.src1_step;

    // vrgatherei16 at SEW 8 reads two vs1 registers per destination register
    if (cls.op == OP_RGATHEREI16 && vs1_regs_log > dst_regs_log) begin
      dec.tmpl.src3_valid = 1'b1;
      dec.tmpl.src3 = vs1 + 5'd1;
      dec.src3_step = dec.src1_step;
    end

    dec.last_index = (cls.shape == SHAPE_MEM) ? UOP_IDX_W'(data_count - 7'd1)
                   : (cls.shape == SHAPE_SINGLE) ? '0 : UOP_IDX_W'((4'd1 << dec.regs_log) - 4'd1);

    // A narrowing op with two vs2 registers per destination register reads
    // one of them per micro-op. The first of each pair writes a renamed chain
    // register, and the second merges its half into it and maps vd.
    if (cls.narrow && vs2_emul > 0) begin
      dec.pairs = 1'b1;
      dec.range_last = UOP_IDX_W'(1);
      dec.last_index = UOP_IDX_W'((5'd2 << dst_regs_log) - 5'd1);
    end

    // Segment stores read every field in one micro-op per element range.
    if (seg_store) begin
      dec.tmpl.src3_valid = 1'b0;
      dec.tmpl.src3 = '0;
      dec.src3_step = STEP_FIXED;
      dec.src3_by_field = 1'b0;
      dec.ranges = 1'b1;
      dec.range_log = SHIFT_W'(range_log_s);
      dec.range_last = UOP_IDX_W'((4'd1 << (elem_log - range_log_s)) - 4'd1);
      dec.last_index = UOP_IDX_W'((5'd1 << (6'(dst_regs_log) + elem_log - range_log_s)) - 5'd1);
      if (cls.vs2_kind == OPD_GROUP) begin
        dec.src1_step = STEP_FIXED;
        dec.src1_by_elem = 1'b1;
        dec.index_shift = index_shift;
      end
    end
    dec.elem_shift = SHIFT_W'(VLENB_LOG) - SHIFT_W'(eew_of(step_eew));
    dec.force_old = masked_keeps || cls.reads_dst || cls.dst_kind != OPD_GROUP || dst_emul < 0
                 || cls.shape == SHAPE_CHAIN;

    // ILLEGAL-INSTRUCTION TRAP
    if (!legal) begin
      dec = '0;
      dec.tmpl.op = OP_ILLEGAL;
      dec.tmpl.unit = UNIT_NONE;
      dec.tmpl.first = 1'b1;
      dec.tmpl.vstart = vstart;
      dec.tmpl.scalar = XLEN'(insn);
      dec.tmpl.resp_kind = RESP_TRAP;
      dec.tmpl.illegal = 1'b1;
      dec.dst_step = STEP_FIXED;
      dec.src1_step = STEP_FIXED;
      dec.src2_step = STEP_FIXED;
      dec.src3_step = STEP_FIXED;
      dec.group_step = STEP_FIXED;
    end
  end

endmodule
