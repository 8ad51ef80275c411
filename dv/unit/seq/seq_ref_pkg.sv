// Reference decode of vector instructions for the sequencer testbench.
package seq_ref_pkg;

  import kok_pkg::*;

  // OPERAND LAYOUTS
  typedef enum int {
    K_BAD,
    K_SSS,        // vd, vs2, vs1 all at SEW
    K_MV,         // vmv.v.*
    K_MERGE,      // vmerge and carry-in forms, v0 always read
    K_MSS,        // mask result from SEW sources
    K_DSS,        // widening
    K_DDS,        // widening with a wide vs2
    K_SDS,        // narrowing
    K_GATHER,
    K_GATHER16,
    K_SLIDEUP,
    K_RED,
    K_WRED,
    K_MVNR,
    K_MASKLOGIC,
    K_MVXS,
    K_CPOP,
    K_MVSX,
    K_EXT2,
    K_EXT4,
    K_EXT8,
    K_MSBF,
    K_IOTA,
    K_VID,
    K_COMPRESS,
    K_NO64        // SEW 64 excluded
  } kind_e;

  typedef struct {
    string name;
    kind_e kind;
    bit    vm_fixed;  // only one vm value exists
    bit    vm_value;
  } entry_t;

  typedef struct {
    logic [31:0]     insn;
    logic [XLEN-1:0] rs1;
    logic [XLEN-1:0] rs2;
    logic [7:0]      vtype;
    logic            vill;
    int              vl;
    int              vstart;
    logic [1:0]      vxrm;
  } dispatch_t;

  // OPCODE TABLE
  // OPI entries by funct6 with their forms (vv, vx, vi).
  function automatic entry_t opi_entry(int f6, int form);
    entry_t e;
    e = '{name: "", kind: K_BAD, vm_fixed: 0, vm_value: 0};
    case (f6)
      'h00: e = '{"vadd", K_SSS, 0, 0};
      'h02: if (form != 2) e = '{"vsub", K_SSS, 0, 0};
      'h03: if (form != 0) e = '{"vrsub", K_SSS, 0, 0};
      'h04: if (form != 2) e = '{"vminu", K_SSS, 0, 0};
      'h05: if (form != 2) e = '{"vmin", K_SSS, 0, 0};
      'h06: if (form != 2) e = '{"vmaxu", K_SSS, 0, 0};
      'h07: if (form != 2) e = '{"vmax", K_SSS, 0, 0};
      'h09: e = '{"vand", K_SSS, 0, 0};
      'h0a: e = '{"vor", K_SSS, 0, 0};
      'h0b: e = '{"vxor", K_SSS, 0, 0};
      'h0c: e = '{"vrgather", K_GATHER, 0, 0};
      'h0e: e = (form == 0) ? '{"vrgatherei16", K_GATHER16, 0, 0} : '{"vslideup", K_SLIDEUP, 0, 0};
      'h0f: if (form != 0) e = '{"vslidedown", K_SSS, 0, 0};
      'h10: e = '{"vadc", K_MERGE, 1, 0};
      'h11: e = '{"vmadc", K_MSS, 0, 0};
      'h12: if (form != 2) e = '{"vsbc", K_MERGE, 1, 0};
      'h13: if (form != 2) e = '{"vmsbc", K_MSS, 0, 0};
      'h17: e = '{"vmerge", K_MERGE, 0, 0};  // vm selects vmv.v.*
      'h18: e = '{"vmseq", K_MSS, 0, 0};
      'h19: e = '{"vmsne", K_MSS, 0, 0};
      'h1a: if (form != 2) e = '{"vmsltu", K_MSS, 0, 0};
      'h1b: if (form != 2) e = '{"vmslt", K_MSS, 0, 0};
      'h1c: e = '{"vmsleu", K_MSS, 0, 0};
      'h1d: e = '{"vmsle", K_MSS, 0, 0};
      'h1e: if (form != 0) e = '{"vmsgtu", K_MSS, 0, 0};
      'h1f: if (form != 0) e = '{"vmsgt", K_MSS, 0, 0};
      'h20: e = '{"vsaddu", K_SSS, 0, 0};
      'h21: e = '{"vsadd", K_SSS, 0, 0};
      'h22: if (form != 2) e = '{"vssubu", K_SSS, 0, 0};
      'h23: if (form != 2) e = '{"vssub", K_SSS, 0, 0};
      'h25: e = '{"vsll", K_SSS, 0, 0};
      'h27: e = (form == 2) ? '{"vmvnr", K_MVNR, 1, 1} : '{"vsmul", K_NO64, 0, 0};
      'h28: e = '{"vsrl", K_SSS, 0, 0};
      'h29: e = '{"vsra", K_SSS, 0, 0};
      'h2a: e = '{"vssrl", K_SSS, 0, 0};
      'h2b: e = '{"vssra", K_SSS, 0, 0};
      'h2c: e = '{"vnsrl", K_SDS, 0, 0};
      'h2d: e = '{"vnsra", K_SDS, 0, 0};
      'h2e: e = '{"vnclipu", K_SDS, 0, 0};
      'h2f: e = '{"vnclip", K_SDS, 0, 0};
      'h30: if (form == 0) e = '{"vwredsumu", K_WRED, 0, 0};
      'h31: if (form == 0) e = '{"vwredsum", K_WRED, 0, 0};
      default: ;
    endcase
    return e;
  endfunction

  // OPM entries by funct6 with their forms (vv, vx).
  function automatic entry_t opm_entry(int f6, int form, int vs1, int vm);
    entry_t e;
    string red[8] = '{
        "vredsum",
        "vredand",
        "vredor",
        "vredxor",
        "vredminu",
        "vredmin",
        "vredmaxu",
        "vredmax"
    };
    string logic_ops[8] = '{
        "vmandn",
        "vmand",
        "vmor",
        "vmxor",
        "vmorn",
        "vmnand",
        "vmnor",
        "vmxnor"
    };
    e = '{name: "", kind: K_BAD, vm_fixed: 0, vm_value: 0};
    if (f6 < 8) begin
      if (form == 0) e = '{red[f6], K_RED, 0, 0};
    end else if (f6 >= 'h18 && f6 <= 'h1f) begin
      if (form == 0) e = '{logic_ops[f6-'h18], K_MASKLOGIC, 1, 1};
    end else begin
      case (f6)
        'h08: e = '{"vaaddu", K_SSS, 0, 0};
        'h09: e = '{"vaadd", K_SSS, 0, 0};
        'h0a: e = '{"vasubu", K_SSS, 0, 0};
        'h0b: e = '{"vasub", K_SSS, 0, 0};
        'h0e: if (form == 1) e = '{"vslide1up", K_SLIDEUP, 0, 0};
        'h0f: if (form == 1) e = '{"vslide1down", K_SSS, 0, 0};
        'h10: begin
          if (form == 1) e = '{"vmv.s.x", K_MVSX, 1, 1};
          else if (vs1 == 0) e = '{"vmv.x.s", K_MVXS, 1, 1};
          else if (vs1 == 'h10) e = '{"vcpop", K_CPOP, 0, 0};
          else if (vs1 == 'h11) e = '{"vfirst", K_CPOP, 0, 0};
        end
        'h12: begin
          if (form == 0 && vs1 == 2) e = '{"vzext.vf8", K_EXT8, 0, 0};
          if (form == 0 && vs1 == 3) e = '{"vsext.vf8", K_EXT8, 0, 0};
          if (form == 0 && vs1 == 4) e = '{"vzext.vf4", K_EXT4, 0, 0};
          if (form == 0 && vs1 == 5) e = '{"vsext.vf4", K_EXT4, 0, 0};
          if (form == 0 && vs1 == 6) e = '{"vzext.vf2", K_EXT2, 0, 0};
          if (form == 0 && vs1 == 7) e = '{"vsext.vf2", K_EXT2, 0, 0};
        end
        'h14: begin
          if (form == 0 && vs1 == 1) e = '{"vmsbf", K_MSBF, 0, 0};
          if (form == 0 && vs1 == 2) e = '{"vmsof", K_MSBF, 0, 0};
          if (form == 0 && vs1 == 3) e = '{"vmsif", K_MSBF, 0, 0};
          if (form == 0 && vs1 == 'h10) e = '{"viota", K_IOTA, 0, 0};
          if (form == 0 && vs1 == 'h11) e = '{"vid", K_VID, 0, 0};
        end
        'h17: if (form == 0) e = '{"vcompress", K_COMPRESS, 1, 1};
        'h20: e = '{"vdivu", K_SSS, 0, 0};
        'h21: e = '{"vdiv", K_SSS, 0, 0};
        'h22: e = '{"vremu", K_SSS, 0, 0};
        'h23: e = '{"vrem", K_SSS, 0, 0};
        'h24: e = '{"vmulhu", K_NO64, 0, 0};
        'h25: e = '{"vmul", K_SSS, 0, 0};
        'h26: e = '{"vmulhsu", K_NO64, 0, 0};
        'h27: e = '{"vmulh", K_NO64, 0, 0};
        'h29: e = '{"vmadd", K_SSS, 0, 0};
        'h2b: e = '{"vnmsub", K_SSS, 0, 0};
        'h2d: e = '{"vmacc", K_SSS, 0, 0};
        'h2f: e = '{"vnmsac", K_SSS, 0, 0};
        'h30: e = '{"vwaddu", K_DSS, 0, 0};
        'h31: e = '{"vwadd", K_DSS, 0, 0};
        'h32: e = '{"vwsubu", K_DSS, 0, 0};
        'h33: e = '{"vwsub", K_DSS, 0, 0};
        'h34: e = '{"vwaddu.w", K_DDS, 0, 0};
        'h35: e = '{"vwadd.w", K_DDS, 0, 0};
        'h36: e = '{"vwsubu.w", K_DDS, 0, 0};
        'h37: e = '{"vwsub.w", K_DDS, 0, 0};
        'h38: e = '{"vwmulu", K_DSS, 0, 0};
        'h3a: e = '{"vwmulsu", K_DSS, 0, 0};
        'h3b: e = '{"vwmul", K_DSS, 0, 0};
        'h3c: e = '{"vwmaccu", K_DSS, 0, 0};
        'h3d: e = '{"vwmacc", K_DSS, 0, 0};
        'h3e: if (form == 1) e = '{"vwmaccus", K_DSS, 0, 0};
        'h3f: e = '{"vwmaccsu", K_DSS, 0, 0};
        default: ;
      endcase
    end
    if (e.vm_fixed && vm != int'(e.vm_value)) e.kind = K_BAD;
    return e;
  endfunction

  // REGISTER GROUP ARITHMETIC (LMUL and EMUL in eighths)
  function automatic int regs_of(int mul8);
    return (mul8 < 8) ? 1 : mul8 / 8;
  endfunction

  function automatic bit aligned(int register, int mul8);
    return register % regs_of(mul8) == 0;
  endfunction

  function automatic bit meets(int a, int a_regs, int b, int b_regs);
    return a < b + b_regs && b < a + a_regs;
  endfunction

  function automatic bit mul_ok(int mul8);
    return mul8 >= 1 && mul8 <= 64;
  endfunction

  function automatic int sew_bits(logic [7:0] vtype);
    return 8 << vtype[4:3];
  endfunction

  function automatic int lmul8_of(logic [7:0] vtype);
    case (vtype[2:0])
      3'b000:  return 8;
      3'b001:  return 16;
      3'b010:  return 32;
      3'b011:  return 64;
      3'b101:  return 1;
      3'b110:  return 2;
      3'b111:  return 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit vtype_usable(logic [7:0] vtype, logic vill);
    int lmul8 = lmul8_of(vtype);
    if (vill || vtype[5] || lmul8 == 0) return 0;
    return sew_bits(vtype) * 8 <= 64 * lmul8 || lmul8 >= 8;
  endfunction

  function automatic int vlmax_of(logic [7:0] vtype);
    return VLEN * lmul8_of(vtype) / (8 * sew_bits(vtype));
  endfunction

  // Widening overlap: only the top of the destination, from a source of at least one register.
  function automatic bit widen_ok(int d, int d_mul8, int s, int s_mul8);
    if (!meets(d, regs_of(d_mul8), s, regs_of(s_mul8))) return 1;
    return s_mul8 >= 8 && s + regs_of(s_mul8) == d + regs_of(d_mul8);
  endfunction

  // Narrowing overlap: only the bottom of the source.
  function automatic bit narrow_ok(int d, int d_mul8, int s, int s_mul8);
    if (!meets(d, regs_of(d_mul8), s, regs_of(s_mul8))) return 1;
    return d == s;
  endfunction

  // ARITHMETIC LEGALITY
  function automatic bit arith_legal(dispatch_t in, entry_t e);
    int funct3 = in.insn[14:12];
    bit vm = in.insn[25];
    int d = in.insn[11:7];
    int s1 = in.insn[19:15];
    int s2 = in.insn[24:20];
    bit vv = funct3 inside {0, 2};
    int sew = sew_bits(in.vtype);
    int lmul = lmul8_of(in.vtype);
    bit ok = 1;
    int nr;

    if (e.kind == K_BAD) return 0;
    if (in.vstart != 0) return 0;
    if (e.kind == K_MVNR) begin
      nr = s1 + 1;
      return vm && nr inside {1, 2, 4, 8} && aligned(d, nr * 8) && aligned(s2, nr * 8);
    end
    if (!vtype_usable(in.vtype, in.vill) || in.vl > vlmax_of(in.vtype)) return 0;

    case (e.kind)
      K_SSS, K_NO64: begin
        ok = aligned(d, lmul) && aligned(s2, lmul) && (!vv || aligned(s1, lmul)) && (vm || d != 0);
        if (e.kind == K_NO64 && sew == 64) ok = 0;
        // vmerge with vm set is vmv.v.*
      end
      K_MERGE: begin
        if (e.name == "vmerge" && vm)
          ok = s2 == 0 && aligned(d, lmul) && (!vv || aligned(s1, lmul));
        else
          ok = !vm && d != 0 && aligned(d, lmul) && aligned(s2, lmul) && (!vv || aligned(s1, lmul));
      end
      K_MSS: begin
        ok = aligned(s2, lmul) && narrow_ok(d, 1, s2, lmul);
        if (vv) ok = ok && aligned(s1, lmul) && narrow_ok(d, 1, s1, lmul);
      end
      K_DSS, K_DDS: begin
        ok = sew <= 32 && lmul <= 32 && aligned(d, 2 * lmul) && (vm || d != 0);
        if (e.kind == K_DSS) ok = ok && aligned(s2, lmul) && widen_ok(d, 2 * lmul, s2, lmul);
        else ok = ok && aligned(s2, 2 * lmul);
        if (vv) ok = ok && aligned(s1, lmul) && widen_ok(d, 2 * lmul, s1, lmul);
      end
      K_SDS: begin
        ok = sew <= 32 && lmul <= 32 && aligned(d, lmul) && aligned(s2, 2 * lmul) &&
            (vm || d != 0) && narrow_ok(d, lmul, s2, 2 * lmul) && (!vv || aligned(s1, lmul));
      end
      K_GATHER: begin
        ok = aligned(d, lmul) && aligned(s2, lmul) && (vm || d != 0) &&
            !meets(d, regs_of(lmul), s2, regs_of(lmul));
        if (vv) ok = ok && aligned(s1, lmul) && !meets(d, regs_of(lmul), s1, regs_of(lmul));
      end
      K_GATHER16: begin
        int emul = 16 * lmul / sew;
        ok = mul_ok(emul) && aligned(d, lmul) && aligned(s2, lmul) && aligned(s1, emul) &&
            (vm || d != 0) && !meets(d, regs_of(lmul), s2, regs_of(lmul)) &&
            !meets(d, regs_of(lmul), s1, regs_of(emul));
      end
      K_SLIDEUP: begin
        ok = aligned(d, lmul) && aligned(s2, lmul) && (vm || d != 0) &&
            !meets(d, regs_of(lmul), s2, regs_of(lmul));
      end
      K_RED: ok = aligned(s2, lmul);
      K_WRED: ok = sew <= 32 && aligned(s2, lmul);
      K_MASKLOGIC, K_MVXS, K_CPOP: ok = 1;
      K_MVSX: ok = s2 == 0;
      K_EXT2, K_EXT4, K_EXT8: begin
        int f = (e.kind == K_EXT2) ? 2 : (e.kind == K_EXT4) ? 4 : 8;
        ok = sew / f >= 8 && mul_ok(lmul / f) && lmul % f == 0 && aligned(d, lmul) &&
            aligned(s2, lmul / f) && (vm || d != 0) && widen_ok(d, lmul, s2, lmul / f);
      end
      K_MSBF: ok = d != s2 && (vm || d != 0);
      K_IOTA: ok = aligned(d, lmul) && (vm || d != 0) && !meets(d, regs_of(lmul), s2, 1);
      K_VID: ok = s2 == 0 && aligned(d, lmul) && (vm || d != 0);
      K_COMPRESS: begin
        ok = aligned(d, lmul) && aligned(s2, lmul) && !meets(d, regs_of(lmul), s2, regs_of(lmul)) &&
            !meets(d, regs_of(lmul), s1, 1);
      end
      default: ok = 0;
    endcase
    return ok;
  endfunction

  // MEMORY LEGALITY
  function automatic bit mem_legal(dispatch_t in);
    bit store = in.insn[6:0] == 7'b0100111;
    int nf = in.insn[31:29];
    bit mew = in.insn[28];
    int mop = in.insn[27:26];
    bit vm = in.insn[25];
    int lumop = in.insn[24:20];
    int width = in.insn[14:12];
    int d = in.insn[11:7];
    int s2 = in.insn[24:20];
    int eew;
    int sew = sew_bits(in.vtype);
    int lmul = lmul8_of(in.vtype);
    int data_mul;
    int fields = nf + 1;

    case (width)
      0: eew = 8;
      5: eew = 16;
      6: eew = 32;
      7: eew = 64;
      default: return 0;
    endcase
    if (mew) return 0;

    if (mop == 0 && lumop == 8) begin
      return vm && fields inside {1, 2, 4, 8} && (!store || eew == 8) && aligned(d, fields * 8);
    end
    if (!vtype_usable(in.vtype, in.vill) || in.vl > vlmax_of(in.vtype)) return 0;
    if (mop == 0 && lumop == 11) return vm && nf == 0 && eew == 8;
    if (mop == 0 && !(lumop == 0 || (lumop == 16 && !store))) return 0;

    if (mop inside {1, 3}) begin
      int index_mul = eew * lmul / sew;
      if (!mul_ok(index_mul) || (eew * lmul) % sew != 0 || !aligned(s2, index_mul)) return 0;
      data_mul = lmul;
      if (!store && nf > 0 && meets(d, fields * regs_of(lmul), s2, regs_of(index_mul))) return 0;
      if (!store && nf == 0) begin
        if (sew > eew && !widen_ok(d, lmul, s2, index_mul)) return 0;
        if (sew < eew && !narrow_ok(d, lmul, s2, index_mul)) return 0;
      end
    end else begin
      if ((eew * lmul) % sew != 0) return 0;
      data_mul = eew * lmul / sew;
    end
    if (!mul_ok(data_mul) || !aligned(d, data_mul)) return 0;
    if (fields * regs_of(data_mul) > 8 || d + fields * regs_of(data_mul) > 32) return 0;
    if (!store && !vm && d == 0) return 0;
    return 1;
  endfunction

  function automatic entry_t arith_entry(dispatch_t in);
    int funct3 = in.insn[14:12];
    int f6 = in.insn[31:26];
    entry_t none = '{name: "", kind: K_BAD, vm_fixed: 0, vm_value: 0};
    if (in.insn[6:0] != 7'b1010111) return none;
    case (funct3)
      0: return opi_entry(f6, 0);
      4: return opi_entry(f6, 1);
      3: return opi_entry(f6, 2);
      2: return opm_entry(f6, 0, in.insn[19:15], in.insn[25]);
      6: return opm_entry(f6, 1, in.insn[19:15], in.insn[25]);
      default: return none;
    endcase
  endfunction

  function automatic bit is_mem(dispatch_t in);
    return in.insn[6:0] inside {7'b0000111, 7'b0100111};
  endfunction

  function automatic bit ref_legal(dispatch_t in);
    if (is_mem(in)) return mem_legal(in);
    return arith_legal(in, arith_entry(in));
  endfunction

  // EXPECTED MICRO-OPS
  function automatic uop_t illegal_uop(dispatch_t in);
    uop_t u = '0;
    u.op = OP_ILLEGAL;
    u.unit = UNIT_NONE;
    u.first = 1;
    u.last = 1;
    u.vstart = VL_W'(in.vstart);
    u.scalar = XLEN'(in.insn);
    u.resp_kind = RESP_TRAP;
    u.illegal = 1;
    return u;
  endfunction

  function automatic op_e arith_op(string name, bit vm);
    case (name)
      "vadd": return OP_ADD;
      "vsub": return OP_SUB;
      "vrsub": return OP_RSUB;
      "vand": return OP_AND;
      "vor": return OP_OR;
      "vxor": return OP_XOR;
      "vsll": return OP_SLL;
      "vsrl": return OP_SRL;
      "vsra": return OP_SRA;
      "vminu": return OP_MINU;
      "vmin": return OP_MIN;
      "vmaxu": return OP_MAXU;
      "vmax": return OP_MAX;
      "vmerge": return vm ? OP_MV : OP_MERGE;
      "vmv.x.s": return OP_MV_X_S;
      "vadc": return OP_ADC;
      "vsbc": return OP_SBC;
      "vmadc": return OP_MADC;
      "vmsbc": return OP_MSBC;
      "vmseq": return OP_MSEQ;
      "vmsne": return OP_MSNE;
      "vmsltu": return OP_MSLTU;
      "vmslt": return OP_MSLT;
      "vmsleu": return OP_MSLEU;
      "vmsle": return OP_MSLE;
      "vmsgtu": return OP_MSGTU;
      "vmsgt": return OP_MSGT;
      "vsaddu": return OP_SADDU;
      "vsadd": return OP_SADD;
      "vssubu": return OP_SSUBU;
      "vssub": return OP_SSUB;
      "vaaddu": return OP_AADDU;
      "vaadd": return OP_AADD;
      "vasubu": return OP_ASUBU;
      "vasub": return OP_ASUB;
      "vssrl": return OP_SSRL;
      "vssra": return OP_SSRA;
      "vmul": return OP_MUL;
      "vmulh": return OP_MULH;
      "vmulhu": return OP_MULHU;
      "vmulhsu": return OP_MULHSU;
      "vmacc": return OP_MACC;
      "vnmsac": return OP_NMSAC;
      "vmadd": return OP_MADD;
      "vnmsub": return OP_NMSUB;
      "vsmul": return OP_SMUL;
      "vdivu": return OP_DIVU;
      "vdiv": return OP_DIV;
      "vremu": return OP_REMU;
      "vrem": return OP_REM;
      "vmand": return OP_MAND;
      "vmnand": return OP_MNAND;
      "vmandn": return OP_MANDN;
      "vmxor": return OP_MXOR;
      "vmor": return OP_MOR;
      "vmnor": return OP_MNOR;
      "vmorn": return OP_MORN;
      "vmxnor": return OP_MXNOR;
      "vmv.s.x": return OP_MV_S_X;
      "vid": return OP_ID;
      "vrgather": return OP_RGATHER;
      "vrgatherei16": return OP_RGATHEREI16;
      "vslideup": return OP_SLIDEUP;
      "vslidedown": return OP_SLIDEDOWN;
      "vslide1up": return OP_SLIDE1UP;
      "vslide1down": return OP_SLIDE1DOWN;
      "vcompress": return OP_COMPRESS;
      "vredsum": return OP_REDSUM;
      "vredand": return OP_REDAND;
      "vredor": return OP_REDOR;
      "vredxor": return OP_REDXOR;
      "vredminu": return OP_REDMINU;
      "vredmin": return OP_REDMIN;
      "vredmaxu": return OP_REDMAXU;
      "vredmax": return OP_REDMAX;
      "vwredsumu": return OP_WREDSUMU;
      "vwredsum": return OP_WREDSUM;
      "vcpop": return OP_CPOP;
      "vfirst": return OP_FIRST;
      "vmsbf": return OP_MSBF;
      "vmsof": return OP_MSOF;
      "vmsif": return OP_MSIF;
      "viota": return OP_IOTA;
      "vmvnr": return OP_MVNR;
      "vzext.vf2": return OP_ZEXT2;
      "vzext.vf4": return OP_ZEXT4;
      "vzext.vf8": return OP_ZEXT8;
      "vsext.vf2": return OP_SEXT2;
      "vsext.vf4": return OP_SEXT4;
      "vsext.vf8": return OP_SEXT8;
      "vwaddu": return OP_WADDU;
      "vwadd": return OP_WADD;
      "vwsubu": return OP_WSUBU;
      "vwsub": return OP_WSUB;
      "vwaddu.w": return OP_WADDU_W;
      "vwadd.w": return OP_WADD_W;
      "vwsubu.w": return OP_WSUBU_W;
      "vwsub.w": return OP_WSUB_W;
      "vwmulu": return OP_WMULU;
      "vwmulsu": return OP_WMULSU;
      "vwmul": return OP_WMUL;
      "vwmaccu": return OP_WMACCU;
      "vwmacc": return OP_WMACC;
      "vwmaccsu": return OP_WMACCSU;
      "vwmaccus": return OP_WMACCUS;
      "vnsrl": return OP_NSRL;
      "vnsra": return OP_NSRA;
      "vnclipu": return OP_NCLIPU;
      "vnclip": return OP_NCLIP;
      default: return OP_ILLEGAL;
    endcase
  endfunction

  // ARITHMETIC MICRO-OP PROPERTIES
  function automatic bit permutation(op_e op);
    return op inside {OP_RGATHER, OP_RGATHEREI16, OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP,
        OP_SLIDE1DOWN, OP_COMPRESS};
  endfunction

  function automatic bit reduction(op_e op);
    return op inside {OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU,
        OP_REDMAX, OP_WREDSUMU, OP_WREDSUM};
  endfunction

  // mask population and prefix ops, one micro-op unless viota
  function automatic bit mask_unit(op_e op);
    return op inside {OP_CPOP, OP_FIRST, OP_MSBF, OP_MSOF, OP_MSIF, OP_IOTA};
  endfunction

  function automatic unit_e arith_unit(op_e op);
    case (op)
      OP_ADD, OP_SUB, OP_RSUB, OP_AND, OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SRA,
      OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE, OP_MV, OP_MVNR:
      return UNIT_INT;
      OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB, OP_SSRL, OP_SSRA,
      OP_NCLIPU, OP_NCLIP:
      return UNIT_FXP;
      OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU, OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB, OP_SMUL,
      OP_WMULU, OP_WMULSU, OP_WMUL, OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS:
      return UNIT_MUL;
      OP_DIVU, OP_DIV, OP_REMU, OP_REM: return UNIT_DIV;
      OP_MV_X_S: return UNIT_XLU;
      default: return (permutation(op) || reduction(op) || mask_unit(op)) ? UNIT_XLU : UNIT_ALU;
    endcase
  endfunction

  // compares and carry-outs: one micro-op per vs2 register into one mask
  function automatic bit chained(op_e op);
    return op inside {OP_MADC, OP_MSBC, OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE,
        OP_MSGTU, OP_MSGT};
  endfunction

  function automatic bit mask_logic(op_e op);
    return op inside {OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR};
  endfunction

  function automatic bit multiply_add(op_e op);
    return op inside {OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB, OP_WMACCU, OP_WMACC, OP_WMACCSU,
        OP_WMACCUS};
  endfunction

  function automatic bit sets_vxsat(op_e op);
    return op inside {OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_SMUL, OP_NCLIPU, OP_NCLIP};
  endfunction

  // element slots per source element of an extension, log2
  function automatic int extend_log(op_e op);
    case (op)
      OP_ZEXT2, OP_SEXT2: return 1;
      OP_ZEXT4, OP_SEXT4: return 2;
      OP_ZEXT8, OP_SEXT8: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic bit widening(op_e op);
    return op inside {OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W,
        OP_WSUB_W, OP_WMULU, OP_WMULSU, OP_WMUL, OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS};
  endfunction

  function automatic bit unsigned_immediate(op_e op);
    return op inside {OP_SLL, OP_SRL, OP_SRA, OP_SSRL, OP_SSRA, OP_NSRL, OP_NSRA, OP_NCLIPU,
        OP_NCLIP, OP_RGATHER, OP_SLIDEUP, OP_SLIDEDOWN};
  endfunction

  function automatic bit narrowing(op_e op);
    return op inside {OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP};
  endfunction

  function automatic int arith_uop_count(op_e op, logic [7:0] vtype);
    if (op inside {OP_MV_X_S, OP_MV_S_X} || mask_logic(op)) return 1;
    if (mask_unit(op) && op != OP_IOTA) return 1;
    if (widening(op) || narrowing(op)) return regs_of(2 * lmul8_of(vtype));
    return regs_of(lmul8_of(vtype));
  endfunction

  // Micro-op k of a legal arithmetic instruction, on a record with the common fields set.
  function automatic void arith_fill(dispatch_t in, op_e op, int k, int count, int per_reg,
                                     ref uop_t u);
    int funct3 = in.insn[14:12];
    bit vm = in.insn[25];
    int d = in.insn[11:7];
    int s1 = in.insn[19:15];
    int s2 = in.insn[24:20];
    bit vector_vs1 = funct3 inside {0, 2} && op != OP_ID && extend_log(op) == 0;
    bit mask_dst = chained(op) || mask_logic(op);

    u.op = op;
    u.unit = arith_unit(op);
    u.exec_commit = sets_vxsat(op);

    // vmv.x.s reads element 0 of vs2 and nothing else
    if (op == OP_MV_X_S) begin
      u.src2_valid = 1;
      u.src2 = AREG_W'(s2);
      u.resp_kind = RESP_SCALAR;
      u.exec_commit = 1;
      return;
    end

    // Whole-register moves ignore vtype, run at bytes when it is not usable,
    // and cover every element of their registers.
    if (op == OP_MVNR) begin
      bit usable = vtype_usable(in.vtype, in.vill);
      int eew_code = usable ? int'(in.vtype[4:3]) : 0;
      int per_whole = (VLEN / 8) >> eew_code;
      u.sew = sew_e'(eew_code);
      u.lmul = lmul_e'($clog2(s1 + 1));
      u.dst_eew = u.sew;
      u.src_eew = u.sew;
      u.vta = usable && in.vtype[6];
      u.vma = usable && in.vtype[7];
      u.vl = VL_W'(per_whole * (s1 + 1));
      u.elem_base = VL_W'(k * per_whole);
      u.dst_valid = 1;
      u.dst = AREG_W'(d + k);
      u.src2_valid = 1;
      u.src2 = AREG_W'(s2 + k);
      return;
    end

    // reductions: a chain over the vs2 registers, vs1 and vd fixed
    if (reduction(op)) begin
      if (op inside {OP_WREDSUMU, OP_WREDSUM}) u.dst_eew = sew_e'(in.vtype[4:3] + 1);
      u.elem_base = VL_W'(k * per_reg);
      u.dst_valid = 1;
      u.dst = AREG_W'(d);
      u.dst_chain = k != count - 1;
      u.src1_valid = 1;
      u.src1 = AREG_W'(s1);
      u.src2_valid = 1;
      u.src2 = AREG_W'(s2 + k);
      u.old_valid = 1;
      return;
    end

    // mask population and prefix ops read the vs2 mask register
    if (mask_unit(op)) begin
      u.src2_valid = 1;
      u.src2 = AREG_W'(s2);
      if (op inside {OP_CPOP, OP_FIRST}) begin
        u.resp_kind = RESP_SCALAR;
        u.exec_commit = 1;
        return;
      end
      u.elem_base = VL_W'(k * per_reg);
      u.dst_valid = 1;
      u.dst = AREG_W'(d + k);
      u.old_valid = op != OP_IOTA || !vm || lmul8_of(in.vtype) < 8 || in.vl < (k + 1) * per_reg;
      return;
    end

    // permutations read the whole vs2 group in every micro-op
    if (permutation(op)) begin
      u.group_valid = 1;
      u.group_base = AREG_W'(s2);
      u.group_count = (UOP_IDX_W + 1)'(regs_of(lmul8_of(in.vtype)));
    end

    // registers
    u.elem_base = VL_W'(k * per_reg);
    u.dst_valid = 1;
    u.dst = chained(op) ? AREG_W'(d) : AREG_W'(d + k);
    u.dst_chain = chained(op) && k != count - 1;
    if (vector_vs1) begin
      u.src1_valid = 1;
      u.src1 = AREG_W'(s1 + k);
    end
    if (op == OP_COMPRESS) u.src1 = AREG_W'(s1);
    if (op == OP_RGATHEREI16) begin
      int dst_log = $clog2(regs_of(lmul8_of(in.vtype)));
      int index_log = $clog2(regs_of(16 * lmul8_of(in.vtype) / sew_bits(in.vtype)));
      int index_reg = (index_log >= dst_log) ? k << (index_log - dst_log) : k >> (dst_log - index_log);
      u.src1 = AREG_W'(s1 + index_reg);
      if (index_log > dst_log) begin
        u.src3_valid = 1;
        u.src3 = AREG_W'(s1 + 1 + index_reg);
      end
    end
    if (!(op inside {OP_MV, OP_MV_S_X, OP_ID})) begin
      u.src2_valid = 1;
      u.src2 = AREG_W'(s2 + k);
    end

    // extensions read part k mod F of source register k / F
    if (extend_log(op) != 0) begin
      u.src2 = AREG_W'(s2 + (k >> extend_log(op)));
      u.src_eew = sew_e'(in.vtype[4:3] - extend_log(op));
    end

    // widening reads part k mod 2 of narrow register k / 2, and a wide vs2 whole
    if (widening(op)) begin
      bit wide_vs2 = op inside {OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W};
      u.dst_eew = sew_e'(in.vtype[4:3] + 1);
      u.src_eew = wide_vs2 ? u.dst_eew : u.sew;
      if (u.src1_valid) u.src1 = AREG_W'(s1 + (k >> 1));
      u.src2 = AREG_W'(wide_vs2 ? s2 + k : s2 + (k >> 1));
    end

    // Narrowing reads one wide vs2 register per micro-op, two per destination
    // register when vs2 spans more than one. The first of a pair is a chain
    // that the second merges into and maps.
    if (narrowing(op)) begin
      int j = (count > 1) ? k / 2 : 0;
      u.src_eew = sew_e'(in.vtype[4:3] + 1);
      u.elem_base = VL_W'(j * per_reg);
      u.dst = AREG_W'(d + j);
      u.dst_chain = count > 1 && k % 2 == 0;
      if (u.src1_valid) u.src1 = AREG_W'(s1 + j);
      u.src2 = AREG_W'(s2 + k);
    end

    // scalar operand
    if (funct3 inside {4, 6}) begin
      u.use_scalar = 1;
      u.scalar = in.rs1;
    end else if (funct3 == 3) begin
      u.use_scalar = 1;
      if (unsigned_immediate(op)) u.scalar = XLEN'(s1);
      else u.scalar = {{(XLEN - 5) {in.insn[19]}}, in.insn[19:15]};
    end

    // old destination
    u.old_valid = (!vm && !(op inside {OP_MERGE, OP_ADC, OP_SBC})) || multiply_add(op) ||
        mask_dst || op == OP_MV_S_X || (widening(op) ? 2 : 1) * lmul8_of(in.vtype) < 8 ||
        in.vstart > k * per_reg || in.vl < (k + 1) * per_reg;
    if (narrowing(op)) begin
      int j = (count > 1) ? k / 2 : 0;
      u.old_valid = !vm || lmul8_of(in.vtype) < 8 || in.vstart > j * per_reg ||
          in.vl < (j + 1) * per_reg || (count > 1 && k % 2 == 1);
    end
  endfunction

  function automatic string uop_text(uop_t u);
    return $sformatf(
        "%s unit %0d idx %0d f%0d l%0d dst %0d:%0d s1 %0d:%0d s2 %0d:%0d s3 %0d:%0d old %0d mask %0d group %0d:%0d+%0d sew %0d lmul %0d eew %0d/%0d vl %0d vstart %0d base %0d scalar %h scalar2 %h mop %0d umop %0d nf %0d field %0d ta %0d ma %0d xrm %0d chain %0d use %0d st %0d resp %0d ec %0d ill %0d",
        u.op.name(),
        u.unit,
        u.index,
        u.first,
        u.last,
        u.dst_valid,
        u.dst,
        u.src1_valid,
        u.src1,
        u.src2_valid,
        u.src2,
        u.src3_valid,
        u.src3,
        u.old_valid,
        u.mask_valid,
        u.group_valid,
        u.group_base,
        u.group_count,
        u.sew,
        u.lmul,
        u.dst_eew,
        u.src_eew,
        u.vl,
        u.vstart,
        u.elem_base,
        u.scalar,
        u.scalar2,
        u.mop,
        u.umop,
        u.fields,
        u.field,
        u.vta,
        u.vma,
        u.vxrm,
        u.dst_chain,
        u.use_scalar,
        u.store,
        u.resp_kind,
        u.exec_commit,
        u.illegal
    );
  endfunction

  function automatic sew_e eew_code(int eew);
    return (eew == 8) ? SEW_8 : (eew == 16) ? SEW_16 : (eew == 32) ? SEW_32 : SEW_64;
  endfunction

  // log2 of the registers of a group, zero when fractional
  function automatic int log2_regs(int mul8);
    return (mul8 <= 8) ? 0 : $clog2(mul8 / 8);
  endfunction

  // Every memory access, segments included.
  function automatic bit ref_implemented(dispatch_t in);
    if (!is_mem(in)) return arith_op(arith_entry(in).name, in.insn[25]) != OP_ILLEGAL;
    return 1;
  endfunction

  // ACCESS CLASSES
  typedef enum int {
    ACCESS_UNIT,
    ACCESS_FAULT_FIRST,
    ACCESS_STRIDED,
    ACCESS_INDEX_UNORDERED,
    ACCESS_INDEX_ORDERED,
    ACCESS_WHOLE,
    ACCESS_WHOLE_VILL,
    ACCESS_MASK,
    ACCESS_CLASSES
  } access_e;

  function automatic access_e access_class(dispatch_t in);
    case (in.insn[27:26])
      2'd1: return ACCESS_INDEX_UNORDERED;
      2'd2: return ACCESS_STRIDED;
      2'd3: return ACCESS_INDEX_ORDERED;
      default: begin
        case (in.insn[24:20])
          5'h08: return in.vill ? ACCESS_WHOLE_VILL : ACCESS_WHOLE;
          5'h0b: return ACCESS_MASK;
          5'h10: return ACCESS_FAULT_FIRST;
          default: return ACCESS_UNIT;
        endcase
      end
    endcase
  endfunction

  // Segments of one store micro-op: the largest power of two whose element
  // parts fit half the store address queue, with fields rounded up to a
  // power of two and two parts per element wider than a byte, within one
  // data register and one index register.
  function automatic int store_range(int fields, int data_eew, int index_eew, bit indexed,
                                     int data_regs);
    int parts = 1;
    int range = 1;
    while (parts < fields) parts *= 2;
    if (data_eew > 8) parts *= 2;
    while (2 * range * parts <= STORE_QUEUE / 2) range *= 2;
    if (range > VLEN / data_eew) range = VLEN / data_eew;
    if (indexed && range > VLEN / index_eew) range = VLEN / index_eew;
    // eight micro-ops at most
    while (data_regs * (VLEN / data_eew) / range > 8) range *= 2;
    return range;
  endfunction

  // MEMORY MICRO-OPS
  // Called only for legal accesses.
  function automatic void memory_uops(dispatch_t in, ref uop_t list[$]);
    uop_t u;
    bit store = in.insn[6:0] == 7'b0100111;
    int mop = in.insn[27:26];
    int lumop = in.insn[24:20];
    bit vm = in.insn[25];
    int d = in.insn[11:7];
    int s2 = in.insn[24:20];
    int sew = sew_bits(in.vtype);
    int lmul = lmul8_of(in.vtype);
    bit indexed = mop inside {1, 3};
    bit whole = mop == 0 && lumop == 8;
    bit mask_access = mop == 0 && lumop == 11;
    bit fault_first = mop == 0 && lumop == 16;
    int registers = in.insn[31:29] + 1;
    int fields = (mop == 0 && lumop == 8) ? 1 : in.insn[31:29] + 1;
    int regs;
    int range;
    int ranges;
    int width_eew;
    int data_eew;
    int data_mul;
    int index_mul;
    int count;
    int per_reg;
    int evl;
    int index_shift;

    case (in.insn[14:12])
      0: width_eew = 8;
      5: width_eew = 16;
      6: width_eew = 32;
      default: width_eew = 64;
    endcase

    // data and index groups
    data_eew  = indexed ? sew : width_eew;
    data_mul  = indexed ? lmul : width_eew * lmul / sew;
    index_mul = width_eew * lmul / sew;
    if (whole) data_mul = registers * 8;
    if (mask_access) data_mul = 8;
    count   = regs_of(data_mul);
    per_reg = VLEN / data_eew;
    evl     = in.vl;
    if (whole) evl = registers * per_reg;
    if (mask_access) evl = (in.vl + 7) / 8;
    index_shift = log2_regs(index_mul) - log2_regs(data_mul);
    regs = count;
    range = per_reg;
    ranges = 1;
    if (fields > 1) begin
      if (store) begin
        range  = store_range(fields, data_eew, width_eew, indexed, regs);
        ranges = per_reg / range;
        count  = regs * ranges;
      end else begin
        count = fields * regs;
      end
    end

    for (int k = 0; k < count; k++) begin
      int position;
      int field;
      position = (fields > 1 && store) ? k / ranges : k % regs;
      field = (fields > 1 && !store) ? k / regs : 0;
      u = '0;
      u.op = store ? OP_STORE : OP_LOAD;
      u.unit = UNIT_MEM;
      u.first = k == 0;
      u.last = k == count - 1;
      u.index = UOP_IDX_W'(k);
      u.sew = whole ? eew_code(data_eew) : sew_e'(in.vtype[4:3]);
      u.lmul = whole ? lmul_e'($clog2(registers)) : lmul_e'(in.vtype[2:0]);
      // A vtype that RVV would have replaced by vill carries no agnostic bits.
      u.vta = vtype_usable(in.vtype, in.vill) && in.vtype[6];
      u.vma = vtype_usable(in.vtype, in.vill) && in.vtype[7];
      u.dst_eew = eew_code(data_eew);
      u.src_eew = eew_code(indexed ? width_eew : data_eew);
      u.vl = VL_W'(evl);
      u.vstart = VL_W'(in.vstart);
      u.elem_base = VL_W'(position * per_reg + (k % ranges) * range);
      if (fields > 1 && store && evl > position * per_reg + (k % ranges + 1) * range) begin
        u.vl = VL_W'(position * per_reg + (k % ranges + 1) * range);
      end
      u.fields = (fields > 1) ? 3'(fields - 1) : 3'd0;
      u.field = 3'(field);
      u.vxrm = vxrm_e'(in.vxrm);
      u.mask_valid = !vm;
      u.use_scalar = 1;
      u.scalar = in.rs1;
      if (mop == 2) u.scalar2 = in.rs2;
      u.store = store;
      u.mop = mop_e'(mop);
      if (whole) u.umop = UMOP_WHOLE;
      if (mask_access) u.umop = UMOP_MASK;
      if (fault_first) u.umop = UMOP_FOF;
      u.resp_kind = RESP_DONE;

      // index registers of the elements of data register k
      if (indexed && fields > 1 && store) begin
        // the one index register of the range
        u.src1_valid = 1;
        u.src1 = AREG_W'(s2 + (int'(u.elem_base) * width_eew) / VLEN);
      end else if (indexed) begin
        u.src1_valid = 1;
        u.group_valid = 1;
        if (index_shift > 0) begin
          u.group_base  = AREG_W'(s2 + (position << index_shift));
          u.group_count = (UOP_IDX_W + 1)'(1 << index_shift);
        end else begin
          u.group_base  = AREG_W'(s2 + (position >> -index_shift));
          u.group_count = 1;
        end
        u.src1 = u.group_base;
      end

      if (store && fields > 1) begin
        // every field register of the range, EMUL apart
        u.group_valid = 1;
        u.group_base = AREG_W'(d + position);
        u.group_count = (UOP_IDX_W + 1)'((fields - 1) * regs + 1);
      end else if (store) begin
        u.src3_valid = 1;
        u.src3 = AREG_W'(d + k);
      end else begin
        u.dst_valid = 1;
        u.dst = AREG_W'(d + field * regs + position);
        u.old_valid = !vm || mask_access || data_mul < 8 || in.vstart > position * per_reg ||
            evl < (position + 1) * per_reg;
      end
      list.push_back(u);
    end
  endfunction

  // Fills the micro-ops of one dispatched instruction.
  function automatic void expect_uops(dispatch_t in, ref uop_t list[$]);
    uop_t u;
    int count;
    int per_reg;
    bit vm = in.insn[25];
    int funct3 = in.insn[14:12];
    int s1 = in.insn[19:15];
    op_e op = arith_op(arith_entry(in).name, vm);

    list.delete();
    if (!ref_implemented(in) || !ref_legal(in)) begin
      list.push_back(illegal_uop(in));
      return;
    end
    if (is_mem(in)) begin
      memory_uops(in, list);
      return;
    end

    count   = (op == OP_MVNR) ? s1 + 1 : arith_uop_count(op, in.vtype);
    per_reg = VLEN / sew_bits(in.vtype) / (widening(op) ? 2 : 1);
    for (int k = 0; k < count; k++) begin
      u = '0;
      u.first = k == 0;
      u.last = k == count - 1;
      u.index = UOP_IDX_W'(k);
      u.sew = sew_e'(in.vtype[4:3]);
      u.lmul = lmul_e'(in.vtype[2:0]);
      u.vta = in.vtype[6];
      u.vma = in.vtype[7];
      u.dst_eew = sew_e'(in.vtype[4:3]);
      u.src_eew = u.dst_eew;
      u.vl = VL_W'(in.vl);
      u.vstart = VL_W'(in.vstart);
      u.vxrm = vxrm_e'(in.vxrm);
      u.mask_valid = !vm;
      u.resp_kind = RESP_DONE;
      arith_fill(in, op, k, count, per_reg, u);
      list.push_back(u);
    end
  endfunction

endpackage
