// Element and beat results of the lane datapath ops, written from the RVV 1.0 definitions.
package lane_ref_pkg;

  import kok_pkg::*;

  typedef logic [127:0] wide_t;

  typedef struct packed {
    logic [63:0] value;
    logic        flag;   // mask bit, or vxsat
  } element_t;

  typedef struct packed {
    logic [63:0] result;
    logic [7:0]  mask_bits;
    logic [7:0]  saturated;
  } beat_t;

  // WIDTH HELPERS
  function automatic wide_t low_bits(wide_t x, int unsigned width);
    return width >= 128 ? x : x & ((wide_t'(1) << width) - 1);
  endfunction

  function automatic wide_t sign_extend(wide_t x, int unsigned width);
    wide_t kept = low_bits(x, width);
    return kept[width-1] ? kept | ~((wide_t'(1) << width) - 1) : kept;
  endfunction

  function automatic logic signed_less(wide_t x, wide_t y, int unsigned width);
    return $signed(sign_extend(x, width)) < $signed(sign_extend(y, width));
  endfunction

  // Fixed-point rounding of v shifted right by d, as the vxrm table gives
  // it. v is a 128-bit two's complement value.
  function automatic wide_t roundoff(wide_t v, int unsigned d, vxrm_e vxrm);
    logic  r;
    logic  half;
    logic  rest;
    logic  lsb;
    wide_t shifted = wide_t'($signed(v) >>> d);
    if (d == 0) return v;
    half = v[d-1];
    rest = d >= 2 ? low_bits(v, d - 1) != 0 : 1'b0;
    lsb  = v[d];
    unique case (vxrm)
      VXRM_RNU: r = half;
      VXRM_RNE: r = half && (rest || lsb);
      VXRM_RDN: r = 1'b0;
      default:  r = !lsb && (half || rest);
    endcase
    return shifted + wide_t'(r);
  endfunction

  // Clamps a 128-bit two's complement value to width bits.
  function automatic element_t clip_signed(wide_t v, int unsigned width);
    wide_t maximum = (wide_t'(1) << (width - 1)) - 1;
    wide_t minimum = ~maximum;
    if ($signed(v) > $signed(maximum)) return '{value: 64'(maximum), flag: 1'b1};
    if ($signed(v) < $signed(minimum)) return '{value: 64'(low_bits(minimum, width)), flag: 1'b1};
    return '{value: 64'(low_bits(v, width)), flag: 1'b0};
  endfunction

  function automatic element_t clip_unsigned(wide_t v, int unsigned width);
    wide_t maximum = (wide_t'(1) << width) - 1;
    if ($signed(v) > $signed(maximum)) return '{value: 64'(maximum), flag: 1'b1};
    if ($signed(v) < 0) return '{value: 64'(0), flag: 1'b1};
    return '{value: 64'(v), flag: 1'b0};
  endfunction

  function automatic int unsigned extension_factor(op_e op);
    unique case (op)
      OP_ZEXT2, OP_SEXT2: return 2;
      OP_ZEXT4, OP_SEXT4: return 4;
      default: return 8;
    endcase
  endfunction

  // ONE ELEMENT
  // vs2, vs1 and vd hold the element in their low bits. sew is the SEW of
  // the instruction, so a widening op returns 2*SEW bits and a narrowing op
  // takes a 2*SEW vs2. v0 is the mask bit of the element, or zero for the
  // carry ops without a carry in.
  function automatic element_t ref_element(op_e op, int unsigned sew, logic [63:0] vs2,
                                           logic [63:0] vs1, logic [63:0] vd, logic v0,
                                           vxrm_e vxrm);
    int unsigned w = sew;
    int unsigned w2 = 2 * sew;
    wide_t x = low_bits(wide_t'(vs2), w);
    wide_t y = low_bits(wide_t'(vs1), w);
    wide_t d = low_bits(wide_t'(vd), w);
    wide_t sx = sign_extend(x, w);
    wide_t sy = sign_extend(y, w);
    wide_t c = wide_t'(v0);
    wide_t shift = y & (wide_t'(w) - 1);
    wide_t value;
    logic flag = 1'b0;
    element_t clipped;

    unique case (op)
      // single width integer
      OP_ADD: value = x + y;
      OP_SUB: value = x - y;
      OP_RSUB: value = y - x;
      OP_ADC: value = x + y + c;
      OP_SBC: value = x - y - c;
      OP_AND: value = x & y;
      OP_OR: value = x | y;
      OP_XOR: value = x ^ y;
      OP_SLL: value = x << shift;
      OP_SRL: value = x >> shift;
      OP_SRA: value = wide_t'($signed(sx) >>> shift);
      OP_MINU: value = x < y ? x : y;
      OP_MIN: value = signed_less(x, y, w) ? x : y;
      OP_MAXU: value = x < y ? y : x;
      OP_MAX: value = signed_less(x, y, w) ? y : x;
      OP_MERGE: value = v0 ? y : x;
      OP_MV, OP_MV_S_X: value = y;

      // mask results
      OP_MADC: begin
        value = '0;
        flag  = (x + y + c) >> w != 0;
      end
      OP_MSBC: begin
        value = '0;
        flag  = x < y + c;
      end
      OP_MSEQ: begin
        value = '0;
        flag  = x == y;
      end
      OP_MSNE: begin
        value = '0;
        flag  = x != y;
      end
      OP_MSLTU: begin
        value = '0;
        flag  = x < y;
      end
      OP_MSLT: begin
        value = '0;
        flag  = signed_less(x, y, w);
      end
      OP_MSLEU: begin
        value = '0;
        flag  = x <= y;
      end
      OP_MSLE: begin
        value = '0;
        flag  = signed_less(x, y, w) || x == y;
      end
      OP_MSGTU: begin
        value = '0;
        flag  = x > y;
      end
      OP_MSGT: begin
        value = '0;
        flag  = signed_less(y, x, w);
      end

      // widening and narrowing
      OP_WADDU: value = x + y;
      OP_WADD: value = sx + sy;
      OP_WSUBU: value = x - y;
      OP_WSUB: value = sx - sy;
      OP_WADDU_W: value = low_bits(wide_t'(vs2), w2) + y;
      OP_WADD_W: value = low_bits(wide_t'(vs2), w2) + sy;
      OP_WSUBU_W: value = low_bits(wide_t'(vs2), w2) - y;
      OP_WSUB_W: value = low_bits(wide_t'(vs2), w2) - sy;
      OP_ZEXT2, OP_ZEXT4, OP_ZEXT8: value = low_bits(x, w / extension_factor(op));
      OP_SEXT2, OP_SEXT4, OP_SEXT8: value = sign_extend(x, w / extension_factor(op));
      OP_NSRL: value = low_bits(wide_t'(vs2), w2) >> (y & (wide_t'(w2) - 1));
      OP_NSRA: value = wide_t'($signed(sign_extend(wide_t'(vs2), w2)) >>> (y & (wide_t'(w2) - 1)));

      // fixed point
      OP_SADDU: begin
        clipped = clip_unsigned(x + y, w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end
      OP_SADD: begin
        clipped = clip_signed(sx + sy, w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end
      OP_SSUBU: begin
        clipped = clip_unsigned(x - y, w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end
      OP_SSUB: begin
        clipped = clip_signed(sx - sy, w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end
      OP_AADDU: value = roundoff(x + y, 1, vxrm);
      OP_AADD:  value = roundoff(sx + sy, 1, vxrm);
      OP_ASUBU: value = roundoff(x - y, 1, vxrm);
      OP_ASUB:  value = roundoff(sx - sy, 1, vxrm);
      OP_SSRL:  value = roundoff(x, int'(shift), vxrm);
      OP_SSRA:  value = roundoff(sx, int'(shift), vxrm);
      OP_NCLIPU: begin
        clipped = clip_unsigned(
            roundoff(low_bits(wide_t'(vs2), w2), int'(y & (wide_t'(w2) - 1)), vxrm), w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end
      OP_NCLIP: begin
        clipped = clip_signed(
            roundoff(sign_extend(wide_t'(vs2), w2), int'(y & (wide_t'(w2) - 1)), vxrm), w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end

      // multiply
      OP_MUL: value = x * y;
      OP_MULH: value = (sx * sy) >> w;
      OP_MULHU: value = (x * y) >> w;
      OP_MULHSU: value = (sx * y) >> w;
      OP_MACC: value = d + x * y;
      OP_NMSAC: value = d - x * y;
      OP_MADD: value = y * d + x;
      OP_NMSUB: value = x - y * d;
      OP_WMULU: value = x * y;
      OP_WMUL: value = sx * sy;
      OP_WMULSU: value = sx * y;
      OP_WMACCU: value = low_bits(wide_t'(vd), w2) + x * y;
      OP_WMACC: value = low_bits(wide_t'(vd), w2) + sx * sy;
      OP_WMACCSU: value = low_bits(wide_t'(vd), w2) + sy * x;
      OP_WMACCUS: value = low_bits(wide_t'(vd), w2) + y * sx;
      OP_SMUL: begin
        clipped = clip_signed(roundoff(sx * sy, w - 1, vxrm), w);
        value = wide_t'(clipped.value);
        flag = clipped.flag;
      end

      // divide
      OP_DIVU: value = y == 0 ? '1 : x / y;
      OP_REMU: value = y == 0 ? x : x % y;
      OP_DIV: begin
        if (y == 0) value = '1;
        else if (x == (wide_t'(1) << (w - 1)) && y == low_bits('1, w)) value = x;
        else value = wide_t'($signed(sx) / $signed(sy));
      end
      OP_REM: begin
        if (y == 0) value = x;
        else if (x == (wide_t'(1) << (w - 1)) && y == low_bits('1, w)) value = '0;
        else value = wide_t'($signed(sx) % $signed(sy));
      end
      default: value = 'x;
    endcase

    return '{value: 64'(low_bits(value, is_widening(op) ? w2 : w)), flag: flag};
  endfunction

  // OPERATION GROUPS
  function automatic logic is_widening(op_e op);
    unique case (op)
      OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W,
      OP_WMULU, OP_WMUL, OP_WMULSU, OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_narrowing(op_e op);
    return op inside {OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP};
  endfunction

  function automatic logic is_mask_logical(op_e op);
    return op inside {OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR};
  endfunction

  function automatic logic is_mask_result(op_e op);
    return op inside {OP_MADC, OP_MSBC, OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE,
                      OP_MSGTU, OP_MSGT};
  endfunction

  // vs2 of the .wv and .wx forms is already 2*SEW wide.
  function automatic logic wide_vs2(op_e op);
    return op inside {OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W};
  endfunction

  // vmadd and vnmsub multiply by old vd, which the pipe feeds on b, and add
  // vs2, which it feeds on the addend.
  function automatic logic multiplies_vd(op_e op);
    return op inside {OP_MADD, OP_NMSUB};
  endfunction

  // ONE BEAT
  // Operands are laid out as the lane datapath receives them: narrow sources
  // of widening ops in the low half of each 2*SEW slot, narrowing results
  // packed into the low half of the beat.
  function automatic beat_t ref_beat(op_e op, sew_e sew, logic [63:0] a, logic [63:0] b,
                                     logic [7:0] select, logic masked, vxrm_e vxrm,
                                     logic [63:0] addend);
    int unsigned w = 8 << sew;
    int unsigned slot = (is_widening(op) || is_narrowing(op)) ? 2 * w : w;
    int unsigned elements = 64 / slot;
    int unsigned out_w = is_narrowing(op) ? w : slot;
    beat_t beat = '0;

    if (is_mask_logical(op)) begin
      unique case (op)
        OP_MAND:  beat.result = b & a;
        OP_MNAND: beat.result = ~(b & a);
        OP_MANDN: beat.result = b & ~a;
        OP_MXOR:  beat.result = b ^ a;
        OP_MOR:   beat.result = b | a;
        OP_MNOR:  beat.result = ~(b | a);
        OP_MORN:  beat.result = b | ~a;
        default:  beat.result = ~(b ^ a);
      endcase
      return beat;
    end

    for (int unsigned e = 0; e < elements; e++) begin
      logic [63:0] vs2;
      logic [63:0] vs1;
      logic [63:0] vd;
      logic v0;
      element_t element;
      vs2 = 64'(low_bits(wide_t'(b) >> (slot * e), slot));
      vs1 = 64'(low_bits(wide_t'(a) >> (slot * e), slot));
      vd  = 64'(low_bits(wide_t'(addend) >> (slot * e), slot));
      v0  = select[slot*e/8];
      if (multiplies_vd(op)) begin
        vd  = vs2;
        vs2 = 64'(low_bits(wide_t'(addend) >> (slot * e), slot));
      end
      if (op inside {OP_ADC, OP_SBC, OP_MADC, OP_MSBC}) v0 = v0 && masked;
      element = ref_element(op, w, vs2, vs1, vd, v0, vxrm);
      beat.result |= 64'(low_bits(wide_t'(element.value), out_w)) << (out_w * e);
      if (is_mask_result(op)) beat.mask_bits[e] = element.flag;
      else if (element.flag) beat.saturated |= 8'(((1 << (out_w / 8)) - 1) << (out_w / 8 * e));
    end
    return beat;
  endfunction

endpackage
