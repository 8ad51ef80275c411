// Cluster testbench of the issue unit, the lanes and the cross-lane unit.

module kok_exec_tb;

  import kok_pkg::*;
  import kok_exec_pkg::*;

  localparam int unsigned SLICE = kok_exec_pkg::SLICE_BITS;
  localparam int unsigned CHAIN_TARGET = 26;
  localparam int unsigned ZERO_LIMIT = 32;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned STARVE_LIMIT = 4;  // passed-over cycles before a guard holds others off
  localparam int unsigned OLDEST_BOUND = 24;  // cycles for the oldest ready arithmetic micro-op
  localparam int unsigned SQUASH_PERIOD = 6;

  typedef enum int {
    KIND_ARITH,
    KIND_LOAD,
    KIND_STORE,
    KIND_SCALAR
  } kind_e;

  typedef struct {
    ruop_t             ruop;
    kind_e             kind;
    int                instr;
    logic              maps;          // changes the map of arch_dst
    logic              chain;         // intermediate link of a mask result chain
    logic              link_release;  // also frees the previous link at commit
    int                arch_dst;
    logic [PREG_W-1:0] prev_map;
    logic [VLEN-1:0]   data;          // load data or expected store data
    logic [XLEN-1:0]   scalar;        // expected vmv.x.s result
    logic              vxsat;         // expected saturation report
    logic              done;
    int                seq;
  } tb_uop_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst;
  int unsigned cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DESIGN UNDER TEST
  kok_issue_in_if issue_in ();
  kok_ctrl_if ctrl ();
  kok_preg_if preg ();
  kok_mem_uop_if mem_uop ();
  kok_vrf_if vrf ();
  kok_done_if arith_done ();
  kok_done_if xlu_done ();
  kok_lane_if lane_cmd ();

  logic [FRAG_W-1:0] mask_fragment;
  logic [DLEN-1:0] lane_rd_data;
  logic [LANES*SLICE-1:0] mask_slices;
  logic [DLEN-1:0] net_slices;
  logic [LANES*SAT_PIPES-1:0] lane_saturated;
  logic [LANES*LANE_BYTES-1:0] pack_values;
  logic [LANES*LANE_BYTES-1:0] pack_takes;
  logic [FRAG_W-1:0] fragment_value;
  logic [FRAG_W-1:0] fragment_take;
  logic [LANES*SLICE-1:0] spread_a_slices;
  logic [LANES*SLICE-1:0] spread_b_slices;
  logic [SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] spread_a;
  logic [SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] spread_b;
  logic [INT_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] narrow_results;
  logic [INT_PIPES-1:0][LANES-1:0][BEATS-1:0][LANE_BEAT_BITS-1:0] narrow_packed;

  kok_issue u_issue (
      .clk           (clk),
      .rst           (rst),
      .issue_in      (issue_in),
      .ctrl          (ctrl),
      .preg          (preg),
      .mem_uop       (mem_uop),
      .vrf           (vrf),
      .arith_done    (arith_done),
      .lanes         (lane_cmd),
      .lane_rd_data  (lane_rd_data),
      .lane_saturated(lane_saturated)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [LANE_BEAT_BITS-1:0] lane_spread_a[SPREAD_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_spread_b[SPREAD_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_narrow_result[INT_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_narrow_packed[INT_PIPES][BEATS];

    for (genvar p = 0; p < INT_PIPES; p++) begin : g_int_pipe
      assign narrow_results[p][l] = lane_narrow_result[p];
      for (genvar b = 0; b < BEATS; b++) begin : g_beat
        assign lane_narrow_packed[p][b] = narrow_packed[p][l][b];
      end
    end

    for (genvar p = 0; p < SPREAD_PIPES; p++) begin : g_pipe
      assign lane_spread_a[p] = spread_a[p][l];
      assign lane_spread_b[p] = spread_b[p][l];
    end

    kok_lane u_lane (
        .clk           (clk),
        .rst           (rst),
        .lane_index    (LANE_W'(l)),
        .cmd           (lane_cmd),
        .mask_fragment (mask_fragment),
        .fragment_value(fragment_value),
        .fragment_take (fragment_take),
        .pack_value    (pack_values[l*LANE_BYTES+:LANE_BYTES]),
        .pack_take     (pack_takes[l*LANE_BYTES+:LANE_BYTES]),
        .vrf_rd_data   (lane_rd_data[l*LANE_BEAT_BITS+:LANE_BEAT_BITS]),
        .mask_slice    (mask_slices[l*SLICE+:SLICE]),
        .net_slice     (net_slices[l*LANE_BEAT_BITS+:LANE_BEAT_BITS]),
        .spread_a_slice(spread_a_slices[l*SLICE+:SLICE]),
        .spread_b_slice(spread_b_slices[l*SLICE+:SLICE]),
        .spread_a      (lane_spread_a),
        .spread_b      (lane_spread_b),
        .narrow_result (lane_narrow_result),
        .narrow_packed (lane_narrow_packed),
        .saturated     (lane_saturated[l*SAT_PIPES+:SAT_PIPES])
    );
  end

  kok_xlu u_xlu (
      .clk           (clk),
      .rst           (rst),
      .cmd           (lane_cmd),
      .ctrl          (ctrl),
      .xlu_done      (xlu_done),
      .mask_slices   (mask_slices),
      .net_slices    (net_slices),
      .mask_fragment (mask_fragment),
      .pack_values   (pack_values),
      .pack_takes    (pack_takes),
      .fragment_value(fragment_value),
      .fragment_take (fragment_take)
  );

  kok_xlu_spread u_spread (
      .clk          (clk),
      .rst          (rst),
      .lanes        (lane_cmd),
      .slices_a       (spread_a_slices),
      .slices_b       (spread_b_slices),
      .operand_a      (spread_a),
      .operand_b      (spread_b),
      .narrow_results (narrow_results),
      .narrow_packed  (narrow_packed)
  );

  // MODEL STATE
  logic [VLEN-1:0] model_reg[PHYS_REGS];
  logic [PREG_W-1:0] arch_map[ARCH_REGS];
  logic [PREG_W-1:0] free_list[$];
  logic [PREG_W-1:0] release_list[$];
  tb_uop_t gen_q[$];  // renamed, not yet accepted by the issue unit
  tb_uop_t rob_q[$];  // accepted, not yet committed
  int unsigned rob_tail;
  int instr_count;
  int uop_seq;
  logic [PHYS_REGS-1:0] squashed_dst;  // destinations of dropped integer micro-ops
  logic [PHYS_REGS-1:0] pending_write;  // accepted writer has not written its last beat
  int unsigned squash_cycle;
  bit stop_at_failure;
  int last_vd;
  logic trace;
  int sent_instr;  // last instruction whose final micro-op was accepted
  int unsigned errors;
  int unsigned checks;
  int unsigned squashes;
  int unsigned narrow_instructions;  // narrowing shifts and clips generated

  // load-store side
  tb_uop_t mem_q[$];  // accepted by the issue unit, not yet by the load-store side
  tb_uop_t lsu_q[$];
  int lsu_step;
  int unsigned lsu_pins[PHYS_REGS];
  typedef struct {
    int unsigned cycle;
    logic [DLEN-1:0] data;
    logic [PREG_W-1:0] preg;
    logic beat;
    logic unpin;
  } read_expect_t;
  read_expect_t read_q[$];
  logic probe_active;
  logic [PREG_W-1:0] probe_preg;
  logic probe_beat;
  logic [VLEN-1:0] probe_data;

  // knobs of the current phase
  int unsigned mem_ready_pct;
  int unsigned squash_per_mille;
  int unsigned commit_pct;
  int unsigned front_pct;
  logic divides;  // divide micro-ops in the random mix
  logic spreads;  // widening and extension micro-ops in the random mix
  int unsigned probe_pct;

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned errors_before = 0;

  function automatic void close_test(string name);
    if (errors == errors_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s, %0d errors", name, errors - errors_before);
      if (stop_at_failure) $fatal(1, "unit-exec stops at its first failure");
    end
    errors_before = errors;
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [VLEN-1:0] rand_reg();
    logic [VLEN-1:0] value;
    for (int unsigned w = 0; w < VLEN / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Beat b of a register as the VRF port carries it.
  function automatic logic [DLEN-1:0] reg_beat(logic [VLEN-1:0] value, logic beat);
    logic [DLEN-1:0] data;
    for (int unsigned l = 0; l < LANES; l++) begin
      data[64*l+:64] = value[128*l+64*beat+:64];
    end
    return data;
  endfunction

  // ELEMENT MODEL
  function automatic logic [63:0] element_op(op_e op, int unsigned bits, logic [63:0] a,
                                             logic [63:0] b, logic select);
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic [63:0] sa;
    logic [63:0] sb;
    logic [63:0] r;
    int unsigned amount = a & (bits - 1);
    a &= mask;
    b &= mask;
    sa = (bits == 64) ? a : (a[bits-1] ? (a | ~mask) : a);
    sb = (bits == 64) ? b : (b[bits-1] ? (b | ~mask) : b);
    case (op)
      OP_ADD: r = b + a;
      OP_SUB: r = b - a;
      OP_RSUB: r = a - b;
      OP_AND: r = a & b;
      OP_OR: r = a | b;
      OP_XOR: r = a ^ b;
      OP_SLL: r = b << amount;
      OP_SRL: r = b >> amount;
      OP_SRA: r = 64'($signed(sb) >>> amount);
      OP_MINU: r = (b < a) ? b : a;
      OP_MIN: r = ($signed(sb) < $signed(sa)) ? b : a;
      OP_MAXU: r = (b < a) ? a : b;
      OP_MAX: r = ($signed(sb) < $signed(sa)) ? a : b;
      OP_MERGE: r = select ? a : b;
      OP_MV, OP_MV_S_X: r = a;
      OP_ADC: r = b + a + 64'(select);
      OP_SBC: r = b - a - 64'(select);
      default: r = 'x;
    endcase
    return r & mask;
  endfunction

  // Rounding increment of RVV 1.0 for value v shifted right by d bits.
  function automatic logic round_bit(vxrm_e vxrm, logic [65:0] v, int unsigned d);
    logic [65:0] below = (d >= 2) ? (v & ((66'd1 << (d - 1)) - 1)) : '0;
    if (d == 0) return 1'b0;
    unique case (vxrm)
      VXRM_RNU: return v[d-1];
      VXRM_RNE: return v[d-1] && (below != '0 || v[d]);
      VXRM_RDN: return 1'b0;
      default:  return !v[d] && (v & ((66'd1 << d) - 1)) != '0;
    endcase
  endfunction

  // Fixed-point element ops, with the saturation flag.
  function automatic logic [63:0] fixed_op(op_e op, int unsigned bits, vxrm_e vxrm, logic [63:0] a,
                                           logic [63:0] b, output logic saturated);
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic signed [65:0] sa;
    logic signed [65:0] sb;
    logic [65:0] ua;
    logic [65:0] ub;
    logic signed [65:0] wide;
    logic signed [65:0] top = (66'sd1 <<< (bits - 1)) - 1;
    logic signed [65:0] bottom = -(66'sd1 <<< (bits - 1));
    int unsigned amount = a & (bits - 1);
    a &= mask;
    b &= mask;
    ua = 66'(a);
    ub = 66'(b);
    sa = a[bits-1] ? $signed(ua | ~66'(mask)) : $signed(ua);
    sb = b[bits-1] ? $signed(ub | ~66'(mask)) : $signed(ub);
    saturated = 1'b0;
    unique case (op)
      OP_SADDU: begin
        wide = $signed(ub + ua);
        saturated = wide > $signed(66'(mask));
        return saturated ? mask : 64'(wide);
      end
      OP_SSUBU: begin
        saturated = ub < ua;
        return saturated ? '0 : 64'(ub - ua);
      end
      OP_SADD, OP_SSUB: begin
        wide = (op == OP_SADD) ? sb + sa : sb - sa;
        if (wide > top) begin
          saturated = 1'b1;
          wide = top;
        end else if (wide < bottom) begin
          saturated = 1'b1;
          wide = bottom;
        end
        return 64'(wide) & mask;
      end
      OP_AADDU, OP_ASUBU: begin
        wide = (op == OP_AADDU) ? $signed(ub + ua) : $signed(ub - ua);
        return 64'((wide >>> 1) + $signed({65'd0, round_bit(vxrm, 66'(wide), 1)})) & mask;
      end
      OP_AADD, OP_ASUB: begin
        wide = (op == OP_AADD) ? sb + sa : sb - sa;
        return 64'((wide >>> 1) + $signed({65'd0, round_bit(vxrm, 66'(wide), 1)})) & mask;
      end
      OP_SSRL: return 64'((ub >> amount) + 66'(round_bit(vxrm, ub, amount))) & mask;
      OP_SSRA:
      return 64'((sb >>> amount) + $signed({65'd0, round_bit(vxrm, 66'(sb), amount)})) & mask;
      default: return element_op(op, bits, a, b, 1'b0);
    endcase
  endfunction

  // Multiply, multiply-add and vsmul elements. d is the old destination.
  function automatic logic [63:0] multiply_op(op_e op, int unsigned bits, vxrm_e vxrm,
                                              logic [63:0] a, logic [63:0] b, logic [63:0] d,
                                              output logic saturated);
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic signed [129:0] sa;
    logic signed [129:0] sb;
    logic signed [129:0] ua;
    logic signed [129:0] ub;
    logic signed [129:0] product;
    logic signed [129:0] top = (130'sd1 <<< (bits - 1)) - 1;
    a &= mask;
    b &= mask;
    d &= mask;
    ua = $signed({66'd0, a});
    ub = $signed({66'd0, b});
    sa = a[bits-1] ? $signed({66'd0, a} | ~{66'd0, mask}) : ua;
    sb = b[bits-1] ? $signed({66'd0, b} | ~{66'd0, mask}) : ub;
    saturated = 1'b0;
    unique case (op)
      OP_MUL: return 64'(a * b) & mask;
      OP_MULH: return 64'((sa * sb) >>> bits) & mask;
      OP_MULHU: return 64'((ua * ub) >>> bits) & mask;
      OP_MULHSU: return 64'((sb * ua) >>> bits) & mask;
      OP_MACC: return (d + a * b) & mask;
      OP_NMSAC: return (d - a * b) & mask;
      OP_MADD: return (a * d + b) & mask;
      OP_NMSUB: return (b - a * d) & mask;
      default: begin
        product = sa * sb;
        product = (product >>> (bits - 1)) +
            $signed({129'd0, round_bit(vxrm, 66'(product), bits - 1)});
        if (product > top) begin
          saturated = 1'b1;
          product   = top;
        end
        return 64'(product) & mask;
      end
    endcase
  endfunction

  // Divide and remainder elements, with RVV's results for a zero divisor and
  // for signed overflow.
  function automatic logic [63:0] divide_op(op_e op, int unsigned bits, logic [63:0] a,
                                            logic [63:0] b);
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic signed [64:0] sa;
    logic signed [64:0] sb;
    logic [63:0] minimum = 64'd1 << (bits - 1);
    a &= mask;
    b &= mask;
    sa = a[bits-1] ? $signed({1'b1, a | ~mask}) : $signed({1'b0, a});
    sb = b[bits-1] ? $signed({1'b1, b | ~mask}) : $signed({1'b0, b});
    unique case (op)
      OP_DIVU: return (a == 0) ? mask : b / a;
      OP_REMU: return (a == 0) ? b : b % a;
      OP_DIV: begin
        if (a == 0) return mask;
        if (b == minimum && a == mask) return b;
        return 64'(sb / sa) & mask;
      end
      default: begin
        if (a == 0) return b;
        if (b == minimum && a == mask) return '0;
        return 64'(sb % sa) & mask;
      end
    endcase
  endfunction

  // Compare and carry-out flag of one element.
  function automatic logic mask_flag(op_e op, int unsigned bits, logic [63:0] a, logic [63:0] b,
                                     logic carry);
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic signed [64:0] sa;
    logic signed [64:0] sb;
    logic [64:0] wide;
    a &= mask;
    b &= mask;
    sa = a[bits-1] ? $signed({1'b1, a | ~mask}) : $signed({1'b0, a});
    sb = b[bits-1] ? $signed({1'b1, b | ~mask}) : $signed({1'b0, b});
    unique case (op)
      OP_MSEQ:  return b == a;
      OP_MSNE:  return b != a;
      OP_MSLTU: return b < a;
      OP_MSLT:  return sb < sa;
      OP_MSLEU: return b <= a;
      OP_MSLE:  return sb <= sa;
      OP_MSGTU: return b > a;
      OP_MSGT:  return sb > sa;
      OP_MADC: begin
        wide = 65'(b) + 65'(a) + 65'(carry);
        return wide[bits];
      end
      default: begin
        wide = 65'(b) - 65'(a) - 65'(carry);
        return wide[bits];
      end
    endcase
  endfunction

  // One micro-op of a mask result chain: the flags of its source register
  // replace bits elem_base on of the previous link.
  function automatic logic [VLEN-1:0] model_mask_result(ruop_t r);
    int unsigned bytes = sew_bytes(r.uop.sew);
    int unsigned bits = 8 * bytes;
    int unsigned elems = VLENB / bytes;
    logic [VLEN-1:0] v1 = model_reg[r.psrc1];
    logic [VLEN-1:0] v2 = model_reg[r.psrc2];
    logic [VLEN-1:0] v0 = model_reg[r.pmask];
    logic [VLEN-1:0] result = r.uop.old_valid ? model_reg[r.pold] : '0;
    for (int unsigned j = 0; j < elems; j++) begin
      int unsigned e = r.uop.elem_base + j;
      logic [63:0] a = r.uop.use_scalar ? r.uop.scalar : 64'(v1 >> (bits * j));
      logic [63:0] b = 64'(v2 >> (bits * j));
      logic carry_op = r.uop.op inside {OP_MADC, OP_MSBC};
      logic active = e >= r.uop.vstart && e < r.uop.vl && (!r.uop.mask_valid || carry_op || v0[e]);
      if (active)
        result[e] = mask_flag(r.uop.op, bits, a, b, carry_op && r.uop.mask_valid && v0[e]);
    end
    return result;
  endfunction

  function automatic logic mask_logic_op(op_e op);
    return op inside {OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR};
  endfunction

  // Mask-register logical ops work on bits vstart to vl-1 of whole registers.
  function automatic logic [VLEN-1:0] model_mask_logic(ruop_t r);
    logic [VLEN-1:0] a = model_reg[r.psrc1];
    logic [VLEN-1:0] b = model_reg[r.psrc2];
    logic [VLEN-1:0] value;
    logic [VLEN-1:0] result = r.uop.old_valid ? model_reg[r.pold] : '0;
    unique case (r.uop.op)
      OP_MAND:  value = b & a;
      OP_MNAND: value = ~(b & a);
      OP_MANDN: value = b & ~a;
      OP_MXOR:  value = b ^ a;
      OP_MOR:   value = b | a;
      OP_MNOR:  value = ~(b | a);
      OP_MORN:  value = b | ~a;
      default:  value = ~(b ^ a);
    endcase
    for (int unsigned i = 0; i < VLEN; i++) begin
      if (i >= r.uop.vstart && i < r.uop.vl) result[i] = value[i];
    end
    return result;
  endfunction

  function automatic logic [VLEN-1:0] model_arith(ruop_t r, output logic vxsat);
    int unsigned bytes = sew_bytes(r.uop.sew);
    int unsigned bits = 8 * bytes;
    int unsigned elems = VLENB / bytes;
    logic [VLEN-1:0] old = r.uop.old_valid ? model_reg[r.pold] : '0;
    logic [VLEN-1:0] old_read = model_reg[r.pold];
    logic [VLEN-1:0] v1 = model_reg[r.psrc1];
    logic [VLEN-1:0] v2 = model_reg[r.psrc2];
    logic [VLEN-1:0] v0 = model_reg[r.pmask];
    logic [VLEN-1:0] result = old;
    vxsat = 1'b0;
    if (mask_logic_op(r.uop.op)) return model_mask_logic(r);
    if (r.uop.op inside {OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT,
                         OP_MADC, OP_MSBC})
      return model_mask_result(r);
    for (int unsigned j = 0; j < elems; j++) begin
      int unsigned e = r.uop.elem_base + j;
      logic [63:0] a = r.uop.use_scalar ? r.uop.scalar : 64'(v1 >> (bits * j));
      logic [63:0] b = 64'(v2 >> (bits * j));
      logic select = v0[e];
      logic active = e >= r.uop.vstart && e < r.uop.vl
          && (!r.uop.mask_valid || r.uop.op inside {OP_MERGE, OP_ADC, OP_SBC} || select)
          && (r.uop.op != OP_MV_S_X || e == 0);
      if (active) begin
        logic [63:0] value;
        logic saturated;
        logic [63:0] d = 64'(old_read >> (bits * j));
        if (r.uop.op == OP_ID) value = 64'(e);
        else if (r.uop.unit == UNIT_FXP)
          value = fixed_op(r.uop.op, bits, r.uop.vxrm, a, b, saturated);
        else if (r.uop.unit == UNIT_MUL)
          value = multiply_op(r.uop.op, bits, r.uop.vxrm, a, b, d, saturated);
        else if (r.uop.unit == UNIT_DIV) value = divide_op(r.uop.op, bits, a, b);
        else value = element_op(r.uop.op, bits, a, b, select);
        if (r.uop.unit inside {UNIT_FXP, UNIT_MUL} && saturated) vxsat = 1'b1;
        for (int unsigned i = 0; i < bytes; i++) result[8*(bytes*j+i)+:8] = value[8*i+:8];
      end
    end
    return result;
  endfunction

  // Widening and extension results, written from RVV 1.0: element j of
  // destination register k takes source element part * per_reg + j, where
  // part is k mod F, from source register k / F.
  function automatic logic [63:0] narrow_element(logic [VLEN-1:0] value, int unsigned index,
                                                 int unsigned bits, logic sign);
    logic [63:0] raw = 64'(value >> (bits * index));
    logic [63:0] mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    raw &= mask;
    if (sign && bits < 64 && raw[bits-1]) raw |= ~mask;
    return raw;
  endfunction

  function automatic logic [VLEN-1:0] model_spread(ruop_t r);
    int unsigned dst_bytes = sew_bytes(r.uop.dst_eew);
    int unsigned dst_bits = 8 * dst_bytes;
    int unsigned per_reg = VLENB / dst_bytes;
    int unsigned factor = 1 << spread_log(r.uop.op);
    int unsigned src_bits = dst_bits / factor;
    int unsigned part = r.uop.index % factor;
    logic [VLEN-1:0] old = r.uop.old_valid ? model_reg[r.pold] : '0;
    logic [VLEN-1:0] v0 = model_reg[r.pmask];
    logic [VLEN-1:0] result = old;
    logic sign = r.uop.op inside {OP_SEXT2, OP_SEXT4, OP_SEXT8, OP_WADD, OP_WSUB, OP_WADD_W,
        OP_WSUB_W, OP_WMUL, OP_WMACC};
    logic a_signed = sign || r.uop.op inside {OP_WMACCSU};
    logic b_signed = sign || r.uop.op inside {OP_WMULSU, OP_WMACCUS};
    logic accumulate = r.uop.op inside {OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS};
    logic wide_b = r.uop.op inside {OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W};
    logic subtract = r.uop.op inside {OP_WSUBU, OP_WSUB, OP_WSUBU_W, OP_WSUB_W};
    for (int unsigned j = 0; j < per_reg; j++) begin
      int unsigned e = r.uop.elem_base + j;
      int unsigned source = part * per_reg + j;
      logic active = e >= r.uop.vstart && e < r.uop.vl && (!r.uop.mask_valid || v0[e]);
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] value;
      if (!active) continue;
      b = wide_b ? narrow_element(model_reg[r.psrc2], j, dst_bits, 1'b0)
                 : narrow_element(model_reg[r.psrc2], source, src_bits, b_signed);
      if (widening_op(r.uop.op)) begin
        a = r.uop.use_scalar ? narrow_element(r.uop.scalar, 0, src_bits, a_signed)
                             : narrow_element(model_reg[r.psrc1], source, src_bits, a_signed);
        if (r.uop.unit == UNIT_MUL) begin
          value = a * b;
          if (accumulate) value += narrow_element(model_reg[r.pold], j, dst_bits, 1'b0);
        end else begin
          value = subtract ? b - a : b + a;
        end
      end else begin
        value = b;
      end
      for (int unsigned i = 0; i < dst_bytes; i++) result[8*(dst_bytes*j+i)+:8] = value[8*i+:8];
    end
    return result;
  endfunction

  // Narrowing shift or clip of one wide element, written from RVV 1.0.
  function automatic logic [63:0] narrow_op(op_e op, int unsigned bits, vxrm_e vxrm,
                                            logic [63:0] wide, logic [63:0] amount,
                                            output logic saturated);
    int unsigned shift = int'(amount & 64'(2 * bits - 1));
    logic sign = op inside {OP_NSRA, OP_NCLIP};
    logic signed [65:0] value = sign ? $signed(66'(signed'(wide))) : $signed({2'b00, wide});
    logic signed [65:0] shifted = value >>> shift;
    logic signed [65:0] top = sign ? (66'sd1 <<< (bits - 1)) - 1 : (66'sd1 <<< bits) - 1;
    logic signed [65:0] bottom = sign ? -(66'sd1 <<< (bits - 1)) : 66'sd0;
    saturated = 1'b0;
    if (op inside {OP_NCLIPU, OP_NCLIP}) begin
      shifted += $signed({65'd0, round_bit(vxrm, value, shift)});
      if (shifted > top) begin
        shifted   = top;
        saturated = 1'b1;
      end else if (shifted < bottom) begin
        shifted   = bottom;
        saturated = 1'b1;
      end
    end
    return 64'(shifted);
  endfunction

  // Micro-op part p of a narrowing destination register fills its half p
  // from the one wide vs2 register it reads, and keeps the other half of old
  // vd, the chain register for part 1.
  function automatic logic [VLEN-1:0] model_narrow(ruop_t r, output logic vxsat);
    int unsigned bits = 8 * sew_bytes(r.uop.sew);
    int unsigned per_reg = VLENB / sew_bytes(r.uop.sew);
    int unsigned part = r.uop.index % 2;
    logic [VLEN-1:0] old = r.uop.old_valid ? model_reg[r.pold] : '0;
    logic [VLEN-1:0] v0 = model_reg[r.pmask];
    logic [VLEN-1:0] result = old;
    logic sign = r.uop.op inside {OP_NSRA, OP_NCLIP};
    vxsat = 1'b0;
    for (int unsigned j = part * per_reg / 2; j < (part + 1) * per_reg / 2; j++) begin
      int unsigned e = r.uop.elem_base + j;
      logic active = e >= r.uop.vstart && e < r.uop.vl && (!r.uop.mask_valid || v0[e]);
      logic [63:0] wide;
      logic [63:0] amount;
      logic [63:0] value;
      logic saturated;
      if (!active) continue;
      wide = narrow_element(model_reg[r.psrc2], j - part * per_reg / 2, 2 * bits, sign);
      amount = r.uop.use_scalar ? r.uop.scalar : narrow_element(model_reg[r.psrc1], j, bits, 1'b0);
      value = narrow_op(r.uop.op, bits, r.uop.vxrm, wide, amount, saturated);
      if (saturated) vxsat = 1'b1;
      for (int unsigned i = 0; i < bits / 8; i++) result[8*(bits/8*j+i)+:8] = value[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic [XLEN-1:0] model_scalar(ruop_t r);
    logic [63:0] low = model_reg[r.psrc2][63:0];
    unique case (r.uop.sew)
      SEW_8:   return XLEN'(signed'(low[7:0]));
      SEW_16:  return XLEN'(signed'(low[15:0]));
      SEW_32:  return XLEN'(signed'(low[31:0]));
      default: return low;
    endcase
  endfunction

  // RENAME
  function automatic logic [PREG_W-1:0] allocate();
    logic [PREG_W-1:0] p = free_list.pop_front();
    squashed_dst[p] = 1'b0;
    return p;
  endfunction

  function automatic void push_uop(tb_uop_t u);
    gen_q.push_back(u);
  endfunction

  function automatic tb_uop_t new_uop(op_e op, unit_e unit, kind_e kind);
    tb_uop_t u;
    u.ruop = '0;
    u.ruop.uop.op = op;
    u.ruop.uop.unit = unit;
    u.kind = kind;
    u.instr = instr_count;
    u.maps = 1'b0;
    u.chain = 1'b0;
    u.link_release = 1'b0;
    u.arch_dst = 0;
    u.prev_map = '0;
    u.data = '0;
    u.scalar = '0;
    u.vxsat = 1'b0;
    u.done = 1'b0;
    u.seq = uop_seq++;
    return u;
  endfunction

  // A source group read as a whole, as the index registers of an indexed
  // access or vs2 of a gather would be.
  function automatic void add_group(ref tb_uop_t u);
    int unsigned count = rand_range(1, MAX_UOPS);
    int unsigned base = rand_range(0, ARCH_REGS - count);
    u.ruop.uop.group_valid = 1'b1;
    u.ruop.uop.group_base  = AREG_W'(base);
    u.ruop.uop.group_count = (UOP_IDX_W + 1)'(count);
    for (int unsigned k = 0; k < count; k++) begin
      u.ruop.pgroup_valid[k] = 1'b1;
      u.ruop.pgroup[k] = arch_map[base+k];
    end
  endfunction

  function automatic int unsigned uops_in_flight();
    return gen_q.size() + rob_q.size();
  endfunction

  // One element-wise instruction, split into one micro-op per destination
  // register, with sources looked up in the map as it stood before it.
  function automatic void gen_arith(op_e op, unit_e unit, sew_e sew, int lmul_log, int vl,
                                    int vstart, logic vm, logic use_scalar, logic [XLEN-1:0] scalar,
                                    int vd, int vs1, int vs2);
    int unsigned emul = (lmul_log > 0) ? (1 << lmul_log) : 1;
    int unsigned per_reg = VLENB / sew_bytes(sew);
    logic [PREG_W-1:0] map_before[ARCH_REGS] = arch_map;
    for (int unsigned k = 0; k < emul; k++) begin
      tb_uop_t u = new_uop(op, unit, KIND_ARITH);
      int unsigned base = k * per_reg;
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == emul - 1);
      u.ruop.uop.index = UOP_IDX_W'(k);
      u.ruop.uop.dst_valid = 1'b1;
      u.ruop.uop.dst = AREG_W'(vd + k);
      u.ruop.uop.src1_valid = !use_scalar && !(op inside {OP_MV_X_S, OP_ID});
      u.ruop.uop.src1 = AREG_W'(vs1 + k);
      u.ruop.uop.src2_valid = !(op inside {OP_MV, OP_ID, OP_MV_S_X});
      u.ruop.uop.src2 = AREG_W'(vs2 + k);
      u.ruop.uop.mask_valid = !vm;
      u.ruop.uop.sew = sew;
      u.ruop.uop.dst_eew = sew;
      u.ruop.uop.vl = VL_W'(vl);
      u.ruop.uop.vstart = VL_W'(vstart);
      u.ruop.uop.elem_base = VL_W'(base);
      u.ruop.uop.use_scalar = use_scalar;
      u.ruop.uop.scalar = scalar;
      u.ruop.uop.vxrm = vxrm_e'($urandom % 4);
      u.ruop.uop.exec_commit = op inside {OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_SMUL};
      u.ruop.uop.old_valid = (!vm && !(op inside {OP_MERGE, OP_ADC, OP_SBC})) || vstart > int'(base)
          || vl < int'(base + per_reg) || op == OP_MV_S_X || mask_logic_op(op) ||
          op inside {OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB};
      u.ruop.psrc1 = map_before[vs1+k];
      u.ruop.psrc2 = map_before[vs2+k];
      u.ruop.pold = map_before[vd+k];
      u.ruop.pmask = map_before[0];
      u.ruop.pdst = allocate();
      u.ruop.prelease = u.ruop.pold;
      u.ruop.release_valid = 1'b1;
      u.maps = 1'b1;
      u.arch_dst = vd + k;
      u.prev_map = arch_map[vd+k];
      arch_map[vd+k] = u.ruop.pdst;
      model_reg[u.ruop.pdst] = model_arith(u.ruop, u.vxsat);
      push_uop(u);
    end
    instr_count++;
  endfunction

  // A widening add or subtract, or an extension, split like the sequencer
  // does: one micro-op per destination register k, reading part k mod F of
  // each narrow source register k / F and register k of a wide vs2. The
  // group sizes follow the destination group, dst_log registers.
  function automatic void gen_spread(op_e op, sew_e dst_eew, int dst_log, int vl, int vstart,
                                     logic vm, logic use_scalar, logic [XLEN-1:0] scalar, int vd,
                                     int vs1, int vs2);
    int unsigned count = (dst_log > 0) ? (1 << dst_log) : 1;
    int unsigned per_reg = VLENB / sew_bytes(dst_eew);
    int unsigned factor_log = spread_log(op);
    logic wide_b = op inside {OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W};
    logic multiply = op inside {OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC, OP_WMACCSU,
        OP_WMACCUS};
    logic accumulate = op inside {OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS};
    logic [PREG_W-1:0] map_before[ARCH_REGS] = arch_map;
    for (int unsigned k = 0; k < count; k++) begin
      tb_uop_t u = new_uop(op, multiply ? UNIT_MUL : UNIT_ALU, KIND_ARITH);
      int unsigned base = k * per_reg;
      int unsigned narrow_reg = k >> factor_log;
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == count - 1);
      u.ruop.uop.index = UOP_IDX_W'(k);
      u.ruop.uop.dst_valid = 1'b1;
      u.ruop.uop.dst = AREG_W'(vd + k);
      u.ruop.uop.src1_valid = widening_op(op) && !use_scalar;
      u.ruop.uop.src1 = AREG_W'(vs1 + narrow_reg);
      u.ruop.uop.src2_valid = 1'b1;
      u.ruop.uop.src2 = AREG_W'(vs2 + (wide_b ? k : narrow_reg));
      u.ruop.uop.mask_valid = !vm;
      u.ruop.uop.sew = widening_op(op) ? sew_e'(dst_eew - 1) : dst_eew;
      u.ruop.uop.dst_eew = dst_eew;
      u.ruop.uop.src_eew = sew_e'(dst_eew - factor_log);
      u.ruop.uop.vl = VL_W'(vl);
      u.ruop.uop.vstart = VL_W'(vstart);
      u.ruop.uop.elem_base = VL_W'(base);
      u.ruop.uop.use_scalar = use_scalar;
      u.ruop.uop.scalar = scalar;
      u.ruop.uop.vxrm = vxrm_e'($urandom % 4);
      u.ruop.uop.old_valid = !vm || vstart > int'(base) || vl < int'(base + per_reg) || dst_log < 0
          || accumulate;
      u.ruop.psrc1 = map_before[vs1+narrow_reg];
      u.ruop.psrc2 = map_before[vs2+(wide_b ? k : narrow_reg)];
      u.ruop.pold = map_before[vd+k];
      u.ruop.pmask = map_before[0];
      u.ruop.pdst = allocate();
      u.ruop.prelease = u.ruop.pold;
      u.ruop.release_valid = 1'b1;
      u.maps = 1'b1;
      u.arch_dst = vd + k;
      u.prev_map = arch_map[vd+k];
      arch_map[vd+k] = u.ruop.pdst;
      model_reg[u.ruop.pdst] = model_spread(u.ruop);
      push_uop(u);
    end
    instr_count++;
  endfunction

  // A narrowing instruction split like the sequencer does: with a wide vs2
  // of two or more registers, destination register j is written by micro-op
  // 2j, a chain register, and micro-op 2j+1, which merges into it and maps.
  function automatic void gen_narrow(op_e op, sew_e sew, int lmul_log, int vl, int vstart,
                                     logic vm, logic use_scalar, logic [XLEN-1:0] scalar, int vd,
                                     int vs1, int vs2);
    int unsigned count = (lmul_log >= 0) ? (2 << lmul_log) : 1;
    int unsigned per_reg = VLENB / sew_bytes(sew);
    logic pairs = count > 1;
    logic [PREG_W-1:0] map_before[ARCH_REGS] = arch_map;
    logic [PREG_W-1:0] link = '0;
    for (int unsigned k = 0; k < count; k++) begin
      tb_uop_t u = new_uop(op, op inside {OP_NCLIPU, OP_NCLIP} ? UNIT_FXP : UNIT_ALU, KIND_ARITH);
      int unsigned j = pairs ? k / 2 : 0;
      int unsigned base = j * per_reg;
      logic second = pairs && k % 2 == 1;
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == count - 1);
      u.ruop.uop.index = UOP_IDX_W'(k);
      u.ruop.uop.dst_valid = 1'b1;
      u.ruop.uop.dst_chain = pairs && !second;
      u.ruop.uop.dst = AREG_W'(vd + j);
      u.ruop.uop.src1_valid = !use_scalar;
      u.ruop.uop.src1 = AREG_W'(vs1 + j);
      u.ruop.uop.src2_valid = 1'b1;
      u.ruop.uop.src2 = AREG_W'(vs2 + k);
      u.ruop.uop.mask_valid = !vm;
      u.ruop.uop.sew = sew;
      u.ruop.uop.dst_eew = sew;
      u.ruop.uop.src_eew = sew_e'(sew + 1);
      u.ruop.uop.vl = VL_W'(vl);
      u.ruop.uop.vstart = VL_W'(vstart);
      u.ruop.uop.elem_base = VL_W'(base);
      u.ruop.uop.use_scalar = use_scalar;
      u.ruop.uop.scalar = scalar;
      u.ruop.uop.vxrm = vxrm_e'($urandom % 4);
      u.ruop.uop.exec_commit = op inside {OP_NCLIPU, OP_NCLIP};
      u.ruop.uop.old_valid = !vm || vstart > int'(base) || vl < int'(base + per_reg)
          || lmul_log < 0 || second;
      u.ruop.psrc1 = map_before[vs1+j];
      u.ruop.psrc2 = map_before[vs2+k];
      u.ruop.pold = second ? link : map_before[vd+j];
      u.ruop.pmask = map_before[0];
      u.ruop.pdst = allocate();
      // The second of a pair frees the old vd and, through link_release, the
      // chain register.
      u.ruop.prelease = arch_map[vd+j];
      u.ruop.release_valid = !pairs || second;
      if (pairs && !second) begin
        u.chain = 1'b1;
        link = u.ruop.pdst;
      end else begin
        u.maps = 1'b1;
        u.arch_dst = vd + j;
        u.prev_map = arch_map[vd+j];
        u.link_release = second;
        arch_map[vd+j] = u.ruop.pdst;
      end
      model_reg[u.ruop.pdst] = model_narrow(u.ruop, u.vxsat);
      push_uop(u);
    end
    instr_count++;
  endfunction

  // A compare or carry-out instruction: one micro-op per source register, each
  // merging its flags into a new register that the next one reads as old vd.
  // Only the last link is mapped.
  function automatic void gen_compare(op_e op, sew_e sew, int lmul_log, int vl, int vstart,
                                      logic vm, logic use_scalar, logic [XLEN-1:0] scalar, int vd,
                                      int vs1, int vs2);
    int unsigned emul = (lmul_log > 0) ? (1 << lmul_log) : 1;
    int unsigned per_reg = VLENB / sew_bytes(sew);
    logic [PREG_W-1:0] map_before[ARCH_REGS] = arch_map;
    logic [PREG_W-1:0] link = arch_map[vd];
    for (int unsigned k = 0; k < emul; k++) begin
      tb_uop_t u = new_uop(op, UNIT_ALU, KIND_ARITH);
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == emul - 1);
      u.ruop.uop.index = UOP_IDX_W'(k);
      u.ruop.uop.dst_valid = 1'b1;
      u.ruop.uop.dst_chain = (k != emul - 1);
      u.ruop.uop.dst = AREG_W'(vd);
      u.ruop.uop.src1_valid = !use_scalar;
      u.ruop.uop.src1 = AREG_W'(vs1 + k);
      u.ruop.uop.src2_valid = 1'b1;
      u.ruop.uop.src2 = AREG_W'(vs2 + k);
      u.ruop.uop.mask_valid = !vm;
      u.ruop.uop.old_valid = 1'b1;
      u.ruop.uop.sew = sew;
      u.ruop.uop.dst_eew = SEW_8;
      u.ruop.uop.vl = VL_W'(vl);
      u.ruop.uop.vstart = VL_W'(vstart);
      u.ruop.uop.elem_base = VL_W'(k * per_reg);
      u.ruop.uop.use_scalar = use_scalar;
      u.ruop.uop.scalar = scalar;
      u.ruop.psrc1 = map_before[vs1+k];
      u.ruop.psrc2 = map_before[vs2+k];
      u.ruop.pold = link;
      u.ruop.pmask = map_before[0];
      u.ruop.pdst = allocate();
      // A link frees the one before it, and the last link frees the old vd.
      u.ruop.prelease = link;
      u.ruop.release_valid = (k != 0);
      link = u.ruop.pdst;
      if (k == emul - 1) begin
        u.maps = 1'b1;
        u.arch_dst = vd;
        u.prev_map = arch_map[vd];
        u.link_release = (k != 0);
        u.ruop.prelease = arch_map[vd];
        u.ruop.release_valid = 1'b1;
        arch_map[vd] = u.ruop.pdst;
      end else begin
        u.chain = 1'b1;
      end
      model_reg[u.ruop.pdst] = model_arith(u.ruop, u.vxsat);
      push_uop(u);
    end
    instr_count++;
  endfunction

  function automatic void gen_load(int vd, int regs);
    for (int k = 0; k < regs; k++) begin
      tb_uop_t u = new_uop(OP_LOAD, UNIT_MEM, KIND_LOAD);
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == regs - 1);
      u.ruop.uop.dst_valid = 1'b1;
      u.ruop.uop.dst = AREG_W'(vd + k);
      u.ruop.uop.use_scalar = 1'b1;
      u.ruop.pdst = allocate();
      u.ruop.pold = arch_map[vd+k];
      u.ruop.prelease = u.ruop.pold;
      u.ruop.release_valid = 1'b1;
      if ($urandom % 3 == 0) add_group(u);
      u.maps = 1'b1;
      u.arch_dst = vd + k;
      u.prev_map = arch_map[vd+k];
      u.data = rand_reg();
      arch_map[vd+k] = u.ruop.pdst;
      model_reg[u.ruop.pdst] = u.data;
      push_uop(u);
    end
    instr_count++;
  endfunction

  function automatic void gen_store(int vs3, int regs);
    for (int k = 0; k < regs; k++) begin
      tb_uop_t u = new_uop(OP_STORE, UNIT_MEM, KIND_STORE);
      u.ruop.uop.first = (k == 0);
      u.ruop.uop.last = (k == regs - 1);
      u.ruop.uop.store = 1'b1;
      u.ruop.uop.use_scalar = 1'b1;
      u.ruop.uop.src3_valid = 1'b1;
      u.ruop.uop.src3 = AREG_W'(vs3 + k);
      u.ruop.psrc3 = arch_map[vs3+k];
      u.data = model_reg[u.ruop.psrc3];
      if ($urandom % 3 == 0) add_group(u);
      push_uop(u);
    end
    instr_count++;
  endfunction

  function automatic void gen_scalar_move(sew_e sew, int vs2);
    tb_uop_t u = new_uop(OP_MV_X_S, UNIT_XLU, KIND_SCALAR);
    u.ruop.uop.first = 1'b1;
    u.ruop.uop.last = 1'b1;
    u.ruop.uop.src2_valid = 1'b1;
    u.ruop.uop.src2 = AREG_W'(vs2);
    u.ruop.uop.sew = sew;
    u.ruop.uop.resp_kind = RESP_SCALAR;
    u.ruop.uop.exec_commit = 1'b1;
    u.ruop.psrc2 = arch_map[vs2];
    u.scalar = model_scalar(u.ruop);
    if ($urandom % 2 == 0) add_group(u);
    push_uop(u);
    instr_count++;
  endfunction

  // RANDOM INSTRUCTIONS
  localparam op_e ARITH_OPS[15] = '{
      OP_ADD,
      OP_SUB,
      OP_RSUB,
      OP_AND,
      OP_OR,
      OP_XOR,
      OP_SLL,
      OP_SRL,
      OP_SRA,
      OP_MINU,
      OP_MIN,
      OP_MAXU,
      OP_MAX,
      OP_MERGE,
      OP_MV
  };

  localparam op_e FIXED_OPS[10] = '{
      OP_SADDU,
      OP_SADD,
      OP_SSUBU,
      OP_SSUB,
      OP_AADDU,
      OP_AADD,
      OP_ASUBU,
      OP_ASUB,
      OP_SSRL,
      OP_SSRA
  };

  localparam op_e ALU_OPS[12] = '{
      OP_ADC,
      OP_SBC,
      OP_ID,
      OP_MV_S_X,
      OP_MAND,
      OP_MNAND,
      OP_MANDN,
      OP_MXOR,
      OP_MOR,
      OP_MNOR,
      OP_MORN,
      OP_MXNOR
  };

  localparam op_e MUL_OPS[9] = '{
      OP_MUL,
      OP_MULH,
      OP_MULHU,
      OP_MULHSU,
      OP_MACC,
      OP_NMSAC,
      OP_MADD,
      OP_NMSUB,
      OP_SMUL
  };

  localparam op_e DIV_OPS[4] = '{OP_DIVU, OP_DIV, OP_REMU, OP_REM};

  localparam op_e SPREAD_OPS[21] = '{
      OP_WMUL,
      OP_WMULU,
      OP_WMULSU,
      OP_WMACCU,
      OP_WMACC,
      OP_WMACCSU,
      OP_WMACCUS,
      OP_WADDU,
      OP_WADD,
      OP_WSUBU,
      OP_WSUB,
      OP_WADDU_W,
      OP_WADD_W,
      OP_WSUBU_W,
      OP_WSUB_W,
      OP_ZEXT2,
      OP_ZEXT4,
      OP_ZEXT8,
      OP_SEXT2,
      OP_SEXT4,
      OP_SEXT8
  };

  // A widening or extension instruction at a legal destination EEW and
  // group size, masked or not, with any registers.
  function automatic void gen_random_spread();
    op_e op = SPREAD_OPS[$urandom%21];
    int unsigned factor_log = spread_log(op);
    sew_e dst_eew = sew_e'(factor_log + $urandom % (4 - factor_log));
    int dst_log = int'($urandom % 7) - 3;
    int unsigned count;
    int unsigned vlmax;
    int unsigned vl_pick;
    int vl;
    int vstart = 0;
    logic vm = $urandom % 2 == 0;
    logic use_scalar = (widening_op(op) && $urandom % 3 == 0) || op == OP_WMACCUS;
    logic [XLEN-1:0] scalar = {$urandom, $urandom};
    int vd;
    int vs1;
    int vs2;
    // Zve64x: the narrow source group must be at least SEW / 64 registers.
    while (int'(dst_eew) - int'(factor_log) + 3 - (dst_log - int'(factor_log)) > 6) dst_log++;
    if (dst_log > 3) dst_log = 3;
    count = (dst_log > 0) ? (1 << dst_log) : 1;
    vlmax = (dst_log >= 0) ? ((VLENB << dst_log) >> dst_eew) : ((VLENB >> -dst_log) >> dst_eew);
    vl_pick = $urandom % 4;
    unique case (vl_pick)
      0: vl = int'(vlmax);
      1: vl = int'($urandom % (vlmax + 1));
      2: vl = int'(vlmax) - int'($urandom % 3);
      default: vl = int'($urandom % 9);
    endcase
    if (vl < 0) vl = 0;
    if ($urandom % 8 == 0) vstart = int'($urandom % (vlmax + 1));
    do vd = int'(rand_range(0, 31 / count)) * count; while (!vm && vd == 0);
    vs1 = int'(rand_range(0, 31 - count));
    vs2 = int'(rand_range(0, 31 - count));
    gen_spread(op, dst_eew, dst_log, vl, vstart, vm, use_scalar, scalar, vd, vs1, vs2);
    last_vd = vd;
  endfunction

  localparam op_e NARROW_OPS[4] = '{OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP};

  // A narrowing instruction at a legal SEW and LMUL, masked or not, with a
  // destination at the bottom of the wide source group one time in four.
  function automatic void gen_random_narrow();
    op_e op = NARROW_OPS[$urandom%4];
    sew_e sew = sew_e'($urandom % 3);
    int lmul_log = int'($urandom % 6) - 3;  // 1/8 to 4
    int unsigned dst_regs;
    int unsigned src_regs;
    int unsigned vlmax;
    int unsigned vl_pick = $urandom % 4;
    int vl;
    int vstart = 0;
    logic vm = $urandom % 2 == 0;
    logic use_scalar = $urandom % 2 == 0;
    logic [XLEN-1:0] scalar = {$urandom, $urandom};
    int vd;
    int vs1;
    int vs2;
    // Zve64x: the wide source needs 2*SEW / LMUL <= 64.
    while (int'(sew) + 4 - lmul_log > 6) lmul_log++;
    dst_regs = (lmul_log > 0) ? (1 << lmul_log) : 1;
    src_regs = (lmul_log >= 0) ? (2 << lmul_log) : 1;
    vlmax = (lmul_log >= 0) ? ((VLENB << lmul_log) >> sew) : ((VLENB >> -lmul_log) >> sew);
    unique case (vl_pick)
      0: vl = int'(vlmax);
      1: vl = int'($urandom % (vlmax + 1));
      2: vl = int'(vlmax) - int'($urandom % 3);
      default: vl = int'($urandom % 9);
    endcase
    if (vl < 0) vl = 0;
    if ($urandom % 8 == 0) vstart = int'($urandom % (vlmax + 1));
    do vs2 = int'(rand_range(0, 31 / src_regs)) * src_regs; while (!vm && vs2 == 0);
    if ($urandom % 4 == 0) vd = vs2;
    else do vd = int'(rand_range(0, 31 / dst_regs)) * dst_regs;
      while ((!vm && vd == 0) || (vd + int'(dst_regs) > vs2 && vd < vs2 + int'(src_regs)));
    vs1 = int'(rand_range(0, 31 / dst_regs)) * dst_regs;
    gen_narrow(op, sew, lmul_log, vl, vstart, vm, use_scalar, scalar, vd, vs1, vs2);
    narrow_instructions++;
    last_vd = vd;
  endfunction

  localparam op_e COMPARE_OPS[10] = '{
      OP_MSEQ,
      OP_MSNE,
      OP_MSLTU,
      OP_MSLT,
      OP_MSLEU,
      OP_MSLE,
      OP_MSGTU,
      OP_MSGT,
      OP_MADC,
      OP_MSBC
  };

  function automatic logic gen_random();
    int unsigned pick = $urandom % 100;
    sew_e sew = sew_e'($urandom % 4);
    int lmul_log = int'($urandom % 7) - 3;  // 1/8 to 8
    int unsigned emul;
    int unsigned vlmax;
    int vl;
    int vstart = 0;
    int vd;
    int vs1;
    int vs2;
    op_e op;
    unit_e unit;
    logic vm;
    logic use_scalar;
    logic [XLEN-1:0] scalar;

    // Zve64x needs SEW / LMUL <= 64.
    while (int'(sew) + 3 - lmul_log > 6) lmul_log++;
    emul = (lmul_log > 0) ? (1 << lmul_log) : 1;
    if (free_list.size() < 8 || uops_in_flight() + 8 > ROB_ENTRIES) return 1'b0;

    if (pick < 12) begin
      gen_load(int'(rand_range(0, 31 / emul)) * emul, emul);
      return 1'b1;
    end
    if (pick < 22) begin
      vd = int'(rand_range(0, 31 / emul)) * emul;
      gen_store(vd, emul);
      return 1'b1;
    end
    if (pick < 27) begin
      gen_scalar_move(sew, ($urandom % 2 == 0) ? last_vd : int'($urandom % 32));
      return 1'b1;
    end

    if (spreads && $urandom % 100 < 10) begin
      gen_random_spread();
      return 1'b1;
    end

    if (spreads && $urandom % 100 < 8) begin
      gen_random_narrow();
      return 1'b1;
    end

    pick = $urandom % 100;
    unit = UNIT_INT;
    if (pick < 50) begin
      op = ARITH_OPS[$urandom%15];
    end else if (pick < 75) begin
      op   = FIXED_OPS[$urandom%10];
      unit = UNIT_FXP;
    end else if (pick < 80) begin
      op   = ALU_OPS[$urandom%12];
      unit = UNIT_ALU;
    end else if (pick < 88) begin
      op   = COMPARE_OPS[$urandom%10];
      unit = UNIT_ALU;
    end else if (pick < 98 || !divides) begin
      op   = MUL_OPS[$urandom%9];
      unit = UNIT_MUL;
      // Zve64x has no vmulh or vsmul at SEW 64
      if (op inside {OP_MULH, OP_MULHU, OP_MULHSU, OP_SMUL} && sew == SEW_64) sew = SEW_32;
    end else begin
      op   = DIV_OPS[$urandom%4];
      unit = UNIT_DIV;
      if (lmul_log > 1) lmul_log = 1;
    end
    // vmv.s.x and the mask logical ops are one micro-op at LMUL 1
    if (op == OP_MV_S_X || mask_logic_op(op)) lmul_log = 0;
    while (int'(sew) + 3 - lmul_log > 6) sew = sew_e'(sew - 1);
    emul  = (lmul_log > 0) ? (1 << lmul_log) : 1;
    vlmax = (lmul_log >= 0) ? ((VLENB << lmul_log) >> sew) : ((VLENB >> -lmul_log) >> sew);
    pick  = $urandom % 4;
    unique case (pick)
      0: vl = int'(vlmax);
      1: vl = int'($urandom % (vlmax + 1));
      2: vl = int'(vlmax) - int'($urandom % 3);
      default: vl = int'($urandom % 9);
    endcase
    if (mask_logic_op(op)) vl = int'($urandom % (VLEN + 1));
    if (vl < 0) vl = 0;
    if ($urandom % 8 == 0) vstart = int'($urandom % (vlmax + 1));
    if (mask_logic_op(op) && $urandom % 8 == 0) vstart = int'($urandom % (VLEN + 1));
    vm = (op inside {OP_MV, OP_MV_S_X} || mask_logic_op(op)) ?
        1'b1 : (op inside {OP_MERGE, OP_ADC, OP_SBC}) ? 1'b0 : ($urandom % 2 == 0);
    use_scalar = (op == OP_MV_S_X) || (!mask_logic_op(op) && op != OP_ID && $urandom % 3 == 0);
    scalar = {$urandom, $urandom};
    if (use_scalar && $urandom % 2 == 0) scalar = XLEN'(signed'(5'($urandom)));
    if (unit == UNIT_DIV && $urandom % 4 == 0) scalar = '0;
    if (op inside {OP_SLL, OP_SRL, OP_SRA} && $urandom % 2 == 0) unit = UNIT_ALU;
    if (op inside {OP_ADD, OP_SUB} && $urandom % 8 == 0) unit = UNIT_FXP;

    // A masked destination must not overlap v0.
    do vd = int'(rand_range(0, 31 / emul)) * emul; while (!vm && vd == 0);
    // v0 written just before masked ops read it
    if (vm && $urandom % 6 == 0) vd = 0;
    vs1 = int'(rand_range(0, 31 / emul)) * emul;
    vs2 = int'(rand_range(0, 31 / emul)) * emul;
    if ($urandom % 4 == 0) vs2 = vd;
    if (mask_result_op(op)) begin
      do vd = int'($urandom % 32); while (!vm && vd == 0);
      gen_compare(op, sew, lmul_log, vl, vstart, vm, use_scalar, scalar, vd, vs1, vs2);
      last_vd = vd;
      return 1'b1;
    end
    gen_arith(op, unit, sew, lmul_log, vl, vstart, vm, use_scalar, scalar, vd, vs1, vs2);
    last_vd = vd;
    return 1'b1;
  endfunction

  // STATE RESET
  function automatic void model_reset();
    free_list.delete();
    release_list.delete();
    gen_q.delete();
    rob_q.delete();
    lsu_q.delete();
    read_q.delete();
    for (int unsigned p = 0; p < PHYS_REGS; p++) begin
      model_reg[p] = '0;
      if (p >= ARCH_REGS) free_list.push_back(PREG_W'(p));
    end
    for (int unsigned a = 0; a < ARCH_REGS; a++) arch_map[a] = PREG_W'(a);
    rob_tail   = 0;
    sent_instr = -1;
    for (int q = 0; q < QUEUES; q++) front_credit[q] = queue_depth(queue_e'(q));
    mem_q.delete();
    squashed_dst = '0;
    pending_write = '0;
    squash_cycle = 0;
    lsu_step = 0;
    lsu_pins = '{default: 0};
    probe_active = 1'b0;
  endfunction

  task automatic idle_inputs();
    issue_in.valid = 1'b0;
    issue_in.ruop = '0;
    ctrl.squash = 1'b0;
    ctrl.trap_hold = 1'b0;
    ctrl.trap_taken = 1'b0;
    ctrl.commit_mem = '0;
    ctrl.commit_valid = '0;
    ctrl.commit_rob_idx = '{default: '0};
    ctrl.seq_idle = 1'b1;
    ctrl.vlsu_idle = 1'b1;
    preg.vlsu_busy = '0;
    mem_uop.ready = 1'b0;
    vrf.rd_valid = 1'b0;
    vrf.rd_preg = '0;
    vrf.rd_beat = 1'b0;
    vrf.wr_valid = 1'b0;
    vrf.wr_preg = '0;
    vrf.wr_beat = 1'b0;
    vrf.wr_data = '0;
    vrf.wr_strb = '0;
    vrf.done_valid = 1'b0;
    vrf.done_preg = '0;
  endtask

  // Reset, then check that nothing is accepted before the zeroing ends, that
  // it ends within ZERO_LIMIT cycles and that a read in its first cycle works.
  task automatic reset_cluster(int unsigned cycles);
    int unsigned waited = 0;
    logic [PREG_W-1:0] first_preg = PREG_W'($urandom % PHYS_REGS);
    rst = 1'b1;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    model_reset();
    vrf.rd_valid = 1'b1;
    vrf.rd_preg  = first_preg;
    vrf.rd_beat  = 1'b0;
    forever begin
      #1;
      if (ctrl.init_done) break;
      if (vrf.rd_ready || vrf.wr_ready || issue_in.credit != '0) begin
        error("a port accepts or returns credit before the register file is zeroed");
      end
      @(negedge clk);
      waited++;
      if (waited > ZERO_LIMIT + 2) begin
        error("zeroing did not finish");
        break;
      end
    end
    if (waited > ZERO_LIMIT) error($sformatf("zeroing took %0d cycles", waited));
    if (!vrf.rd_ready) error("first read after zeroing not accepted");
    read_q.push_back('{cycle: cycle + VRF_READ_LATENCY, data: '0, preg: first_preg, beat: 1'b0,
                     unpin: 1'b1});
    lsu_pins[first_preg]++;
    @(negedge clk);
    observe();
    vrf.rd_valid = 1'b0;
  endtask

  // PER-CYCLE CHECKS
  task automatic observe();
    // load-store reads come back exactly VRF_READ_LATENCY cycles after acceptance
    if (read_q.size() != 0 && read_q[0].cycle < cycle) begin
      error($sformatf("read of p%0d beat %0d did not return", read_q[0].preg, read_q[0].beat));
      void'(read_q.pop_front());
    end
    if (vrf.rd_data_valid) begin
      if (read_q.size() == 0 || read_q[0].cycle != cycle) begin
        error("read data without a read");
      end else begin
        read_expect_t expect_read = read_q.pop_front();
        checks++;
        if (vrf.rd_data !== expect_read.data) begin
          error($sformatf(
                "p%0d beat %0d read %h, expected %h",
                expect_read.preg,
                expect_read.beat,
                vrf.rd_data,
                expect_read.data
                ));
        end
        if (expect_read.unpin) lsu_pins[expect_read.preg]--;
      end
    end

    // scalar results
    if (xlu_done.valid) begin
      int found = -1;
      foreach (rob_q[i]) begin
        if (found < 0 && rob_q[i].kind == KIND_SCALAR && !rob_q[i].done
            && ROB_IDX_W'(rob_q[i].ruop.rob_idx) == xlu_done.done.rob_idx)
          found = i;
      end
      if (found < 0) begin
        error($sformatf("xlu_done for rob %0d, which expects none", xlu_done.done.rob_idx));
      end else begin
        checks++;
        rob_q[found].done = 1'b1;
        if (xlu_done.done.scalar !== rob_q[found].scalar) begin
          error($sformatf("vmv.x.s gave %h, expected %h", xlu_done.done.scalar, rob_q[found].scalar
                ));
        end
      end
    end
    // saturation reports
    if (arith_done.valid) begin
      int found = -1;
      foreach (rob_q[i]) begin
        if (found < 0 && rob_q[i].kind == KIND_ARITH && rob_q[i].ruop.uop.exec_commit
            && !rob_q[i].done && rob_q[i].ruop.rob_idx == arith_done.done.rob_idx)
          found = i;
      end
      if (found < 0) begin
        error($sformatf("arith_done for rob %0d, which expects none", arith_done.done.rob_idx));
      end else begin
        checks++;
        rob_q[found].done = 1'b1;
        if (arith_done.done.vxsat !== rob_q[found].vxsat) begin
          error($sformatf(
                "rob %0d reported vxsat %0d, expected %0d",
                arith_done.done.rob_idx,
                arith_done.done.vxsat,
                rob_q[found].vxsat
                ));
        end
      end
    end
  endtask

  // Released registers return to the free list once nothing reads or writes them.
  task automatic free_registers();
    for (int i = release_list.size() - 1; i >= 0; i--) begin
      logic [PREG_W-1:0] p = release_list[i];
      if (!preg.issue_busy[p] && lsu_pins[p] == 0) begin
        free_list.push_back(p);
        release_list.delete(i);
      end
    end
  endtask

  // COMMIT AND SQUASH
  task automatic drive_commit();
    int unsigned slots = 0;
    ctrl.commit_valid = '0;
    ctrl.squash = 1'b0;
    if (rob_q.size() != 0 && lsu_q.size() == 0 && !probe_active
        && ($urandom % 1000) < squash_per_mille) begin
      squash();
      return;
    end
    while (slots < COMMIT_WIDTH && rob_q.size() != 0 && ($urandom % 100) < commit_pct) begin
      tb_uop_t head = rob_q[0];
      if (head.instr > sent_instr) break;
      if (head.ruop.uop.exec_commit && !head.done) break;
      ctrl.commit_valid[slots]   = 1'b1;
      ctrl.commit_rob_idx[slots] = head.ruop.rob_idx;
      if (head.ruop.release_valid) release_list.push_back(head.ruop.prelease);
      if (head.link_release) release_list.push_back(head.ruop.pold);
      void'(rob_q.pop_front());
      slots++;
    end
  endtask

  // Every uncommitted micro-op is dropped and the map walks back to the
  // oldest of them.
  task automatic squash();
    ctrl.squash = 1'b1;
    if (trace) $display("TRACE %0d squash", cycle);
    squashes++;
    squash_cycle = cycle;
    foreach (rob_q[i]) if (rob_q[i].kind == KIND_ARITH) squashed_dst[rob_q[i].ruop.pdst] = 1'b1;
    for (int i = gen_q.size() - 1; i >= 0; i--) begin
      if (gen_q[i].maps) begin
        arch_map[gen_q[i].arch_dst] = gen_q[i].prev_map;
        release_list.push_back(gen_q[i].ruop.pdst);
      end
      if (gen_q[i].chain) release_list.push_back(gen_q[i].ruop.pdst);
    end
    for (int i = mem_q.size() - 1; i >= 0; i--) begin
      foreach (rob_q[j])
      if (rob_q[j].seq == mem_q[i].seq) begin
        mem_q.delete(i);
        break;
      end
    end
    for (int i = rob_q.size() - 1; i >= 0; i--) begin
      if (rob_q[i].maps) begin
        arch_map[rob_q[i].arch_dst] = rob_q[i].prev_map;
        release_list.push_back(rob_q[i].ruop.pdst);
      end
      if (rob_q[i].chain) release_list.push_back(rob_q[i].ruop.pdst);
    end
    // A squashed link whose predecessor committed frees that predecessor.
    foreach (rob_q[i]) begin
      if (rob_q[i].ruop.uop.dst_valid && mask_result_op(
              rob_q[i].ruop.uop.op
          ) && !rob_q[i].ruop.uop.first) begin
        logic squashed_before = 1'b0;
        foreach (rob_q[j]) if (rob_q[j].ruop.pdst == rob_q[i].ruop.pold) squashed_before = 1'b1;
        if (!squashed_before) release_list.push_back(rob_q[i].ruop.pold);
      end
    end
    if (rob_q.size() != 0) rob_tail = rob_q[0].ruop.rob_idx;
    gen_q.delete();
    rob_q.delete();
    sent_instr = instr_count - 1;
    // every model value of a surviving mapping is unchanged, so nothing to redo
  endtask

  // FRONT END
  // The front end plays rename and sends a micro-op only while it holds a
  // credit of its queue. Credits come back from the issue unit a cycle after
  // an entry leaves.
  int unsigned front_credit[QUEUES];

  always @(posedge clk) begin
    if (!rst) begin
      for (int q = 0; q < QUEUES; q++) front_credit[q] += int'(issue_in.credit[q]);
    end
  end

  task automatic drive_front();
    issue_in.valid = 1'b0;
    if (ctrl.squash) return;
    if (gen_q.size() != 0 && front_credit[unit_queue(gen_q[0].ruop.uop.unit)] != 0
        && ($urandom % 100) < front_pct) begin
      gen_q[0].ruop.rob_idx = ROB_IDX_W'(rob_tail);
      issue_in.valid = 1'b1;
      issue_in.ruop = gen_q[0].ruop;
    end
  endtask

  task automatic settle_front();
    tb_uop_t u;
    if (!issue_in.valid) return;
    u = gen_q.pop_front();
    front_credit[unit_queue(u.ruop.uop.unit)]--;
    if (trace) begin
      $display("TRACE %0d send seq %0d %s sew %0d vl %0d vstart %0d base %0d", cycle, u.seq,
               u.ruop.uop.op.name(), u.ruop.uop.sew, u.ruop.uop.vl, u.ruop.uop.vstart,
               u.ruop.uop.elem_base);
      $display("TRACE   mask %0d old %0d scalar %0d dst p%0d src p%0d p%0d p%0d old p%0d v0 p%0d",
               u.ruop.uop.mask_valid, u.ruop.uop.old_valid, u.ruop.uop.use_scalar, u.ruop.pdst,
               u.ruop.psrc1, u.ruop.psrc2, u.ruop.psrc3, u.ruop.pold, u.ruop.pmask);
    end
    rob_q.push_back(u);
    if (u.ruop.uop.dst_valid) pending_write[u.ruop.pdst] = 1'b1;
    if (u.kind inside {KIND_LOAD, KIND_STORE}) mem_q.push_back(u);
    rob_tail = (rob_tail + 1) % ROB_ENTRIES;
    if (u.ruop.uop.last) sent_instr = u.instr;
  endtask

  // LOAD-STORE SIDE
  logic wr_hold;
  logic rd_hold;
  logic [DLEN_BYTES-1:0] split_strb;

  task automatic drive_lsu();
    mem_uop.ready  = !ctrl.squash && ($urandom % 100) < mem_ready_pct;
    vrf.done_valid = 1'b0;
    if (!wr_hold) vrf.wr_valid = 1'b0;
    if (!rd_hold) vrf.rd_valid = 1'b0;
    if (lsu_q.size() == 0) begin
      drive_probe();
      return;
    end
    if (lsu_q[0].kind == KIND_LOAD) begin
      // the read port is free while a load writes
      drive_probe();
      // beat 0 in two writes with split strobes, then beat 1 whole, then done
      if (!wr_hold && ($urandom % 100) < 70 && lsu_step < 3) begin
        logic beat = (lsu_step == 2);
        vrf.wr_valid = 1'b1;
        vrf.wr_preg  = lsu_q[0].ruop.pdst;
        vrf.wr_beat  = beat;
        vrf.wr_data  = reg_beat(lsu_q[0].data, beat);
        if (lsu_step == 0) begin
          for (int unsigned w = 0; w < DLEN_BYTES / 32; w++) split_strb[32*w+:32] = $urandom;
          vrf.wr_strb = split_strb;
        end else if (lsu_step == 1) begin
          vrf.wr_strb = ~split_strb;
        end else begin
          vrf.wr_strb = '1;
        end
      end
    end else begin
      if (!rd_hold && lsu_step < 2 && mem_uop.written[lsu_q[0].ruop.psrc3]
          && ($urandom % 100) < 70) begin
        vrf.rd_valid = 1'b1;
        vrf.rd_preg  = lsu_q[0].ruop.psrc3;
        vrf.rd_beat  = lsu_step[0];
      end
    end
  endtask

  // A read of a written register, pinned until its data returns.
  task automatic offer_probe(logic [PREG_W-1:0] preg, logic beat);
    probe_active = 1'b1;
    probe_preg   = preg;
    probe_beat   = beat;
    probe_data   = model_reg[preg];
    lsu_pins[preg]++;
    vrf.rd_valid = 1'b1;
    vrf.rd_preg  = preg;
    vrf.rd_beat  = beat;
  endtask

  // Reads of mapped registers while the store side is quiet.
  task automatic drive_probe();
    int unsigned a;
    if (rd_hold || probe_active || ($urandom % 100) >= probe_pct) return;
    a = $urandom % ARCH_REGS;
    if (!mem_uop.written[arch_map[a]]) return;
    foreach (gen_q[i]) if (gen_q[i].maps && gen_q[i].arch_dst == int'(a)) return;
    offer_probe(arch_map[a], 1'($urandom % 2));
  endtask

  // The load-store side holds a micro-op's group registers until it is done.
  function automatic void pin_group(tb_uop_t u, int change);
    for (int unsigned k = 0; k < MAX_UOPS; k++) begin
      if (u.ruop.pgroup_valid[k]) lsu_pins[u.ruop.pgroup[k]] += change;
    end
  endfunction

  task automatic settle_lsu();
    if (mem_uop.valid && mem_uop.ready) begin
      if (mem_q.size() == 0) begin
        error("memory micro-op that was never sent or was squashed");
      end else begin
        tb_uop_t u = mem_q.pop_front();
        if (u.ruop !== mem_uop.ruop) error("memory micro-ops out of order or changed");
        lsu_q.push_back(u);
        if (u.kind == KIND_STORE) lsu_pins[u.ruop.psrc3]++;
        else lsu_pins[u.ruop.pdst]++;
        pin_group(u, 1);
      end
    end

    wr_hold = vrf.wr_valid && !vrf.wr_ready;
    if (vrf.wr_valid && vrf.wr_ready) begin
      lsu_step++;
      if (lsu_step == 3) begin
        // done in the cycle of the last write or the one after
        if ($urandom % 2 == 0) begin
          vrf.done_valid = 1'b1;
          vrf.done_preg = lsu_q[0].ruop.pdst;
          pending_write[lsu_q[0].ruop.pdst] = 1'b0;
          lsu_pins[lsu_q[0].ruop.pdst]--;
          pin_group(lsu_q[0], -1);
          void'(lsu_q.pop_front());
          lsu_step = 0;
        end
      end
    end else if (lsu_q.size() != 0 && lsu_q[0].kind == KIND_LOAD && lsu_step == 3
                 && !vrf.wr_valid) begin
      vrf.done_valid = 1'b1;
      vrf.done_preg = lsu_q[0].ruop.pdst;
      pending_write[lsu_q[0].ruop.pdst] = 1'b0;
      lsu_pins[lsu_q[0].ruop.pdst]--;
      pin_group(lsu_q[0], -1);
      void'(lsu_q.pop_front());
      lsu_step = 0;
    end

    rd_hold = vrf.rd_valid && !vrf.rd_ready;
    if (vrf.rd_valid && vrf.rd_ready) begin
      if (probe_active) begin
        read_q.push_back('{cycle: cycle + VRF_READ_LATENCY,
                         data: reg_beat(probe_data, probe_beat), preg: probe_preg,
                         beat: probe_beat, unpin: 1'b1});
        probe_active = 1'b0;
      end else begin
        read_q.push_back('{cycle: cycle + VRF_READ_LATENCY,
                         data: reg_beat(lsu_q[0].data, vrf.rd_beat), preg: vrf.rd_preg,
                         beat: vrf.rd_beat, unpin: vrf.rd_beat});
        lsu_step++;
        if (lsu_step == 2) begin
          pin_group(lsu_q[0], -1);
          void'(lsu_q.pop_front());
          lsu_step = 0;
        end
      end
    end
  endtask

  // ONE CYCLE
  task automatic step();
    @(negedge clk);
    observe();
    free_registers();
    drive_commit();
    drive_front();
    drive_lsu();
    #1;
    settle_front();
    settle_lsu();
  endtask

  function automatic logic quiet();
    return gen_q.size() == 0 && rob_q.size() == 0 && lsu_q.size() == 0 && read_q.size() == 0
        && mem_q.size() == 0
        && !wr_hold && !rd_hold && !probe_active;
  endfunction

  // Wait for all work to finish, then read every mapped register.
  task automatic drain_and_sweep(string phase);
    int unsigned waited = 0;
    squash_per_mille = 0;
    while (!quiet()) begin
      step();
      if (++waited > DRAIN_LIMIT) begin
        error($sformatf(
              "%s: no progress, %0d queued, %0d uncommitted, %0d at the load-store side",
              phase,
              gen_q.size(),
              rob_q.size(),
              lsu_q.size()
              ));
        return;
      end
    end
    // arithmetic commits before it executes, so wait for the pipes too
    waited = 0;
    while (preg.issue_busy != '0) begin
      @(negedge clk);
      // the last done pulse has been sampled, and nothing raises another here
      vrf.done_valid = 1'b0;
      observe();
      ctrl.commit_valid = '0;
      if (++waited > DRAIN_LIMIT) begin
        error($sformatf("%s: issue_busy %h never clears", phase, preg.issue_busy));
        return;
      end
    end
    for (int unsigned a = 0; a < ARCH_REGS; a++) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        @(negedge clk);
        observe();
        ctrl.commit_valid = '0;
        vrf.rd_valid = 1'b1;
        vrf.rd_preg = arch_map[a];
        vrf.rd_beat = b[0];
        #1;
        while (!vrf.rd_ready) begin
          @(negedge clk);
          observe();
          #1;
        end
        read_q.push_back('{cycle: cycle + VRF_READ_LATENCY,
                         data: reg_beat(model_reg[arch_map[a]], b[0]), preg: arch_map[a],
                         beat: b[0], unpin: 1'b0});
      end
    end
    @(negedge clk);
    vrf.rd_valid   = 1'b0;
    vrf.done_valid = 1'b0;
    repeat (4) begin
      observe();
      @(negedge clk);
    end
    if (preg.issue_busy != '0)
      error($sformatf("%s: issue_busy %h while idle", phase, preg.issue_busy));
    for (int unsigned a = 0; a < ARCH_REGS; a++) begin
      if (!mem_uop.written[arch_map[a]])
        error($sformatf("%s: mapped p%0d not marked written", phase, arch_map[a]));
    end
  endtask

  // CHAINING FIGURE
  // Two dependent LMUL=8, SEW=64 vadd.vv, the second reading the first's
  // destination group, presented one micro-op per cycle.
  int unsigned chain_cycles;
  int unsigned chain_overlap;

  task automatic measure_chaining();
    int unsigned vlmax = (VLENB << 3) >> 3;
    int unsigned first_issue = 0;
    int unsigned second_start = 0;
    int unsigned first_last_write = 0;
    int unsigned last_write = 0;
    logic [PREG_W-1:0] first_last;
    logic [PREG_W-1:0] second_first;
    logic [PREG_W-1:0] second_last;
    int unsigned waited = 0;
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    gen_arith(OP_ADD, UNIT_INT, SEW_64, 3, int'(vlmax), 0, 1'b1, 1'b0, '0, 8, 24, 16);
    first_last = gen_q[7].ruop.pdst;
    gen_arith(OP_ADD, UNIT_INT, SEW_64, 3, int'(vlmax), 0, 1'b1, 1'b0, '0, 16, 24, 8);
    second_first = gen_q[8].ruop.pdst;
    second_last  = gen_q[15].ruop.pdst;
    while (waited < 100 && (last_write == 0 || !quiet())) begin
      @(negedge clk);
      observe();
      free_registers();
      drive_commit();
      drive_front();
      drive_lsu();
      #1;
      if (first_issue == 0 && issue_in.valid) begin
        first_issue = cycle;
      end
      for (int unsigned p = 0; p < INT_PIPES; p++) begin
        if (second_start == 0 && lane_cmd.pipe_cmd[p].valid && !lane_cmd.pipe_cmd[p].beat
            && lane_cmd.pipe_cmd[p].pdst == second_first)
          second_start = cycle;
      end
      // last beat written, seen at lane 0's bank write port
      for (int unsigned k = 0; k < BANKS; k++) begin
        if (bank_write(k, first_last)) first_last_write = cycle;
        if (bank_write(k, second_last)) last_write = cycle;
      end
      settle_front();
      settle_lsu();
      waited++;
    end
    chain_cycles  = last_write - first_issue + 1;
    chain_overlap = (second_start != 0 && second_start < first_last_write);
    $display(
        "chaining: two dependent LMUL=8 SEW=64 vadd.vv wrote their last group %0d cycles after the first issue (target %0d)",
        chain_cycles, CHAIN_TARGET);
    $display(
        "chaining: second instruction's first read in cycle %0d, first instruction's last write in cycle %0d",
        second_start - first_issue + 1, first_last_write - first_issue + 1);
    if (last_write == 0) error("chaining pair never finished");
    if (chain_cycles > CHAIN_TARGET) error("chaining target missed");
    if (!chain_overlap) error("second instruction did not start before the first finished");
  endtask

  function automatic logic bank_write(int unsigned bank, logic [PREG_W-1:0] preg_id);
    logic en;
    logic [ROW_W-1:0] row;
    unique case (bank)
      0: begin
        en  = g_lane[0].u_lane.g_bank[0].u_bank.wr_en;
        row = g_lane[0].u_lane.g_bank[0].u_bank.wr_addr;
      end
      1: begin
        en  = g_lane[0].u_lane.g_bank[1].u_bank.wr_en;
        row = g_lane[0].u_lane.g_bank[1].u_bank.wr_addr;
      end
      2: begin
        en  = g_lane[0].u_lane.g_bank[2].u_bank.wr_en;
        row = g_lane[0].u_lane.g_bank[2].u_bank.wr_addr;
      end
      default: begin
        en  = g_lane[0].u_lane.g_bank[3].u_bank.wr_en;
        row = g_lane[0].u_lane.g_bank[3].u_bank.wr_addr;
      end
    endcase
    return en && bank == int'(bank_of(preg_id, 1'b1)) && row == row_of(preg_id);
  endfunction

  // EVERY PIPE BUSY
  // Loads, integer adds on both pipes, saturating adds, vmacc and stores
  // from disjoint register groups, so the ALU, fixed-point and
  // multiply-accumulate pipes, the load write-back and the store data reads
  // all compete for the bank ports at once.
  int unsigned all_busy_cycles;

  task automatic run_all_busy(int unsigned rounds);
    int unsigned waited = 0;
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    probe_pct = 100;
    all_busy_cycles = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      while (free_list.size() < 16 || uops_in_flight() + 16 > ROB_ENTRIES) begin
        step();
        if (++waited > STALL_LIMIT) begin
          error("every-pipe phase stalled");
          return;
        end
      end
      gen_load(0, 4);
      for (int k = 0; k < 4; k++) begin
        gen_arith(OP_ADD, UNIT_ALU, SEW_32, 0, int'(VLENB / 4), 0, 1'b1, 1'b0, '0, 8 + k, 12, 13);
        gen_arith(OP_MACC, UNIT_MUL, SEW_16, 0, int'(VLENB / 2), 0, 1'b1, 1'b0, '0, 20 + k, 24, 25);
        gen_arith(OP_SADD, UNIT_FXP, SEW_8, 0, int'(VLENB), 0, 1'b1, 1'b0, '0, 4 + k, 26, 27);
      end
      gen_store(16, 4);
      repeat (12) step();
    end
    probe_pct = 20;
    drain_and_sweep("every pipe busy");
    $display(
        "every pipe busy: %0d cycles with the ALU, fixed-point and multiply pipes, a port write and a port read all active",
        all_busy_cycles);
    if (all_busy_cycles == 0) error("the pipes and the port were never all busy in one cycle");
  endtask

  always @(negedge clk) begin
    if (!rst && lane_cmd.pipe_cmd[PIPE_ALU].valid && lane_cmd.pipe_cmd[PIPE_FXP].valid
        && lane_cmd.mac_cmd.valid && lane_cmd.vrf_wr_valid && lane_cmd.vrf_rd_valid)
      all_busy_cycles++;
  end

  // MASKED WIDENING IN ONE BANK PARITY
  // A masked vwadd.vv whose v0, vs1 and vs2 all sit in physical registers of
  // one parity needs three reads of each of two banks if it reads them
  // together. It must start two cycles late instead and never deadlock. The
  // widening multiplies meet the same case in the multiply pipe.
  int unsigned early_reads;

  always @(negedge clk) begin
    if (!rst && lane_cmd.spread_cmd.valid && lane_cmd.spread_cmd.a_early) early_reads++;
  end

  localparam op_e PARITY_OPS[4] = '{OP_WADD, OP_WMACC, OP_WSUBU, OP_WMULSU};

  task automatic run_same_parity(int unsigned instructions);
    int unsigned waited = 0;
    int same[$];
    int vs1;
    int vs2;
    int vd;
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    early_reads = 0;
    for (int unsigned n = 0; n < instructions; n++) begin
      while (free_list.size() < 8 || uops_in_flight() + 8 > ROB_ENTRIES) begin
        step();
        if (++waited > STALL_LIMIT) begin
          error("same-parity phase stalled");
          return;
        end
      end
      same.delete();
      for (int a = 1; a < ARCH_REGS; a++) begin
        if (arch_map[a][0] == arch_map[0][0]) same.push_back(a);
      end
      if (same.size() < 2) begin
        error("no two registers share the parity of v0");
        return;
      end
      vs1 = same[$urandom%same.size()];
      vs2 = same[$urandom%same.size()];
      do vd = int'(rand_range(1, 31)); while (vd == vs1 || vd == vs2);
      gen_spread(PARITY_OPS[n%4], sew_e'(1 + n % 3), 0,
                 int'(VLENB >> (1 + n % 3)), 0, 1'b0, 1'b0, '0, vd, vs1, vs2);
      step();
    end
    drain_and_sweep("masked widening in one bank parity");
    $display("masked widening in one bank parity: %0d early vs1 reads for %0d micro-ops",
             early_reads, instructions);
    if (early_reads != instructions) error("not every micro-op started two cycles late");
  endtask

  // OLDEST ACROSS SQUASHES
  // Partial-vl vadd.vv on the ALU and fixed-point pipes, whose old vd reads
  // also take even banks, come before and after a vadd.vv in even registers,
  // so the latter is passed over. A squash every SQUASH_PERIOD cycles
  // disables select while the guard counts. Every micro-op is committed a
  // cycle after it is accepted, so the queued ones outlive the squashes. One
  // run per squash phase.
  logic oldest_watch;  // bound check of the oldest arithmetic micro-op on
  int unsigned oldest_wait_max;

  // Move an even register to the front of the free list.
  function automatic logic even_first();
    for (int i = 0; i < free_list.size(); i++) begin
      if (!free_list[i][0]) begin
        logic [PREG_W-1:0] p = free_list[i];
        free_list.delete(i);
        free_list.push_front(p);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic run_oldest_squash(int unsigned phase);
    int even_regs[$];
    int vs1;
    int vs2;
    int vd_oldest;
    int destinations[$];
    int unsigned next_dst = 0;
    int unsigned others = 0;
    int oldest_seq = -1;
    logic oldest_committed = 1'b0;
    int unsigned partial = VLENB / 8 - 1;
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    probe_pct = 0;
    commit_pct = 100;

    for (int a = 1; a < ARCH_REGS; a++) if (!arch_map[a][0]) even_regs.push_back(a);
    if (even_regs.size() < 7) begin
      error($sformatf("only %0d architectural registers map to even registers", even_regs.size()));
      return;
    end
    vs1 = even_regs[0];
    vs2 = even_regs[1];
    vd_oldest = even_regs[2];
    for (int k = 3; k < 7; k++) destinations.push_back(even_regs[k]);

    for (int unsigned n = 0; n < 90; n++) begin
      logic squash_now;
      @(negedge clk);
      observe();
      free_registers();

      // older ones first, then the oldest, then a stream of younger ones
      if (gen_q.size() < 2 && uops_in_flight() + 2 < ROB_ENTRIES && n < 70 && even_first()) begin
        if (others == 8 && oldest_seq < 0) begin
          gen_arith(OP_ADD, UNIT_INT, SEW_64, 0, int'(VLENB / 8), 0, 1'b1, 1'b0, '0, vd_oldest, vs1,
                    vs2);
          oldest_seq = gen_q[$].seq;
        end else begin
          gen_arith(OP_ADD, others % 2 == 0 ? UNIT_ALU : UNIT_FXP, SEW_64, 0, int'(partial), 0, 1'b1,
                    1'b0, '0, destinations[next_dst], vs1, vs2);
          next_dst = (next_dst + 1) % destinations.size();
          others++;
        end
      end

      if (oldest_seq >= 0 && !oldest_committed) begin
        oldest_committed = 1'b1;
        foreach (gen_q[i]) if (gen_q[i].seq == oldest_seq) oldest_committed = 1'b0;
        foreach (rob_q[i]) if (rob_q[i].seq == oldest_seq) oldest_committed = 1'b0;
      end
      squash_now = oldest_committed && n < 70 && cycle % SQUASH_PERIOD == phase;
      if (squash_now) begin
        ctrl.commit_valid = '0;
        squash();
      end else begin
        drive_commit();
      end
      drive_front();
      drive_lsu();
      #1;
      settle_front();
      settle_lsu();
    end
    commit_pct = 70;
  endtask

  // SQUASH WITHDRAWS A READ
  // The load-store side offers a read that the port refuses, and a squash in
  // that cycle removes the micro-op it belongs to. The next cycle offers a
  // read of another register. Vadd.vv with both sources in even registers
  // fill bank 0 at the port offset, so reads of beat 0 of an even register
  // are refused in the cycle after each pick.
  task automatic run_read_withdrawn();
    int even_regs[$];
    int odd_regs[$];
    logic withdrawn = 1'b0;
    int unsigned next_dst = 0;
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    probe_pct = 0;

    for (int a = 1; a < ARCH_REGS; a++) begin
      if (arch_map[a][0]) odd_regs.push_back(a);
      else even_regs.push_back(a);
    end
    if (even_regs.size() < 4 || odd_regs.size() < 1) begin
      error("too few even or odd registers for the withdrawn read");
      return;
    end

    for (int unsigned n = 0; n < 200 && !withdrawn; n++) begin
      logic offered = 1'b0;
      logic refused = 1'b0;
      @(negedge clk);
      observe();
      free_registers();
      if (gen_q.size() < 2 && free_list.size() > 2 && uops_in_flight() + 2 < ROB_ENTRIES) begin
        gen_arith(OP_ADD, UNIT_INT, SEW_64, 0, int'(VLENB / 8), 0, 1'b1, 1'b0, '0,
                  even_regs[2+next_dst], even_regs[0], even_regs[1]);
        next_dst = (next_dst + 1) % (even_regs.size() - 2);
      end

      // offer beat 0 of a mapped even register
      if (!rd_hold && !probe_active && n > 4 && mem_uop.written[arch_map[even_regs[0]]]) begin
        offer_probe(arch_map[even_regs[0]], 1'b0);
        offered = 1'b1;
        #1;
        refused = !vrf.rd_ready;
      end

      if (refused) begin
        probe_active = 1'b0;
        lsu_pins[probe_preg]--;
        ctrl.commit_valid = '0;
        squash();
      end else begin
        drive_commit();
      end
      drive_front();
      drive_lsu();
      if (offered) vrf.rd_valid = 1'b1;
      #1;
      settle_front();
      settle_lsu();
      if (refused) begin
        rd_hold  = 1'b0;
        withdrawn = 1'b1;
      end
    end
    if (!withdrawn) begin
      error("no read was refused, so none was withdrawn");
      return;
    end

    // another register's read in the next cycle
    @(negedge clk);
    observe();
    free_registers();
    drive_commit();
    drive_front();
    drive_lsu();
    offer_probe(arch_map[odd_regs[0]], 1'b1);
    #1;
    settle_front();
    settle_lsu();
    repeat (20) step();
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(string phase, int unsigned instructions, logic stop_midway);
    int unsigned generated = 0;
    int unsigned stalled = 0;
    while (generated < instructions) begin
      if (gen_random()) begin
        generated++;
        stalled = 0;
      end else if (++stalled > STALL_LIMIT) begin
        error($sformatf(
              "%s: no free registers or reorder entries for %0d cycles", phase, STALL_LIMIT));
        return;
      end
      step();
      if (stop_midway && generated == instructions / 2) return;
    end
    drain_and_sweep(phase);
  endtask

  // ONE-CYCLE RESET
  // Random traffic runs until a spread micro-op is in an integer pipe, and
  // reset is then held for exactly one clock edge.
  int unsigned spread_resets;  // reset edges that found a spread micro-op in a pipe

  always @(posedge clk) begin
    if (rst && (u_spread.u_spread_check.a_in_r != '0 || u_spread.u_spread_check.b_in_r != '0)) begin
      spread_resets++;
    end
  end

  task automatic reset_with_spread_in_pipe();
    int unsigned waited = 0;
    squash_per_mille = 0;
    while (u_spread.u_spread_check.a_in_r == '0 && u_spread.u_spread_check.b_in_r == '0) begin
      void'(gen_random());
      step();
      if (++waited > STALL_LIMIT) begin
        error("no spread micro-op reached a pipe");
        return;
      end
    end
    spread_resets = 0;
    reset_cluster(1);
    if (spread_resets != 1) error($sformatf("%0d reset edges found a spread micro-op", spread_resets));
  endtask

  // MAIN
  initial begin
    int unsigned seed = 1;
    int unsigned instructions = 12000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("instructions=%d", instructions));
    trace = $test$plusargs("trace");
    stop_at_failure = $test$plusargs("stop_at_failure");
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    squashes = 0;
    arith_guard_holds = 0;
    mul_guard_holds = 0;
    narrow_instructions = 0;
    instr_count = 0;
    uop_seq = 0;
    last_vd = 0;
    divides = 1'b1;
    spreads = 1'b1;
    probe_pct = 20;
    commit_pct = 70;
    wr_hold = 1'b0;
    rd_hold = 1'b0;

    $display("unit-exec: VLEN %0d, %0d lanes, %0d physical registers, seed %0d", VLEN, LANES,
             PHYS_REGS, seed);

    // chaining from a clean reset
    reset_cluster(RESET_CYCLES);
    measure_chaining();
    drain_and_sweep("chaining");
    close_test("chaining");

    run_all_busy(40);
    close_test("every pipe busy");

    run_same_parity(60);
    close_test("masked widening in one bank parity");

    oldest_watch = 1'b1;
    oldest_wait_max = 0;
    for (int unsigned phase = 0; phase < SQUASH_PERIOD; phase++) begin
      run_oldest_squash(phase);
      drain_and_sweep("oldest across squashes");
    end
    oldest_watch = 1'b0;
    $display("oldest across squashes: the oldest ready arithmetic micro-op waited at most %0d cycles (bound %0d)",
             oldest_wait_max, OLDEST_BOUND);
    close_test("oldest across squashes");

    run_read_withdrawn();
    drain_and_sweep("read withdrawn by a squash");
    close_test("read withdrawn by a squash");

    // random traffic with full rates, then with backpressure and squashes
    front_pct = 100;
    mem_ready_pct = 100;
    squash_per_mille = 0;
    run_random("random, full rate", instructions / 3, 1'b0);
    close_test("random, full rate");
    front_pct = 70;
    mem_ready_pct = 40;
    squash_per_mille = 8;
    run_random("random, backpressure and squash", instructions / 3, 1'b0);
    close_test("random, backpressure and squash");

    // reset in the middle of traffic, then traffic again
    front_pct = 90;
    mem_ready_pct = 60;
    squash_per_mille = 4;
    run_random("before mid-traffic reset", instructions / 3, 1'b1);
    reset_cluster(1 + $urandom % 4);
    run_random("after mid-traffic reset", instructions / 3, 1'b0);
    close_test("mid-traffic reset");

    front_pct = 90;
    mem_ready_pct = 60;
    reset_with_spread_in_pipe();
    run_random("after one-cycle reset", instructions / 6, 1'b0);
    close_test("one-cycle reset with a spread micro-op in a pipe");

    $display("unit-exec: %0d data checks, %0d squashes, %0d instructions, %0d narrowing", checks,
             squashes, instr_count, narrow_instructions);
    $display("unit-exec: the arithmetic guard held younger picks off %0d times, the multiply guard %0d times",
             arith_guard_holds, mul_guard_holds);
    if (narrow_instructions == 0) begin
      $display("FAIL no narrowing instruction was generated");
      tests_failed++;
    end
    $display("unit-exec: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "unit-exec failed");
    $finish;
  end

  // PIPE WRITES
  // Every beat a pipe writes is compared with the model as it is written,
  // which catches a bad result before any later read hides it.
  for (genvar l = 0; l < LANES; l++) begin : g_write_check
    for (genvar p = 0; p < INT_PIPES; p++) begin : g_pipe
      always @(negedge clk) begin
        if (!rst && g_lane[l].u_lane.pipe_wr_valid[p]) begin
          automatic logic [PREG_W-1:0] r = g_lane[l].u_lane.pipe_wr_preg[p];
          automatic logic b = g_lane[l].u_lane.pipe_wr_beat[p];
          automatic logic [63:0] want = model_reg[r][128*l+64*b+:64];
          checks++;
          if (l == 0 && b) pending_write[r] = 1'b0;
          if (g_lane[l].u_lane.pipe_wr_data[p] !== want) begin
            error($sformatf(
                  "lane %0d pipe %0d wrote p%0d beat %0d %h, expected %h",
                  l,
                  p,
                  r,
                  b,
                  g_lane[l].u_lane.pipe_wr_data[p],
                  want
                  ));
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_unit_write_check
    always @(negedge clk) begin
      if (!rst) begin
        if (g_lane[l].u_lane.mac_wr_valid) begin
          check_write(l, "multiply", g_lane[l].u_lane.mac_wr_preg, g_lane[l].u_lane.mac_wr_beat,
                      g_lane[l].u_lane.mac_wr_data);
        end
        for (int unsigned p = 0; p < INT_PIPES; p++) begin
          if (g_lane[l].u_lane.pack_wr_valid[p]) begin
            check_write(l, "mask or narrowing result", g_lane[l].u_lane.pack_wr_preg[p],
                        g_lane[l].u_lane.pack_wr_beat[p], g_lane[l].u_lane.pack_wr_data[p]);
          end
        end
        if (g_lane[l].u_lane.div_wr_valid) begin
          check_write(l, "divide", g_lane[l].u_lane.div_wr_preg, g_lane[l].u_lane.div_wr_beat,
                      g_lane[l].u_lane.div_wr_data);
        end
      end
    end
  end

  function automatic void check_write(int unsigned l, string pipe, logic [PREG_W-1:0] r, logic b,
                                      logic [63:0] data);
    logic [63:0] want = model_reg[r][128*l+64*b+:64];
    checks++;
    if (l == 0 && b) pending_write[r] = 1'b0;
    if (data !== want) begin
      error($sformatf(
            "lane %0d %s pipe wrote p%0d beat %0d %h, expected %h", l, pipe, r, b, data, want));
    end
  endfunction

  // A cross-lane read starts only once vs2 and every register of its source
  // group have been written.
  always @(negedge clk) begin
    if (!rst && lane_cmd.net_cmd.valid) begin
      foreach (rob_q[i]) begin
        if (rob_q[i].kind == KIND_SCALAR && rob_q[i].ruop.rob_idx == lane_cmd.net_cmd.rob_idx) begin
          automatic
          logic [PHYS_REGS-1:0]
          reads = group_pregs(
              rob_q[i].ruop
          ) | preg_bit(
              1'b1, rob_q[i].ruop.psrc2
          );
          checks++;
          if ((reads & pending_write) != '0) begin
            error(
                $sformatf(
                "cross-lane read of rob %0d before its sources were written", rob_q[i].ruop.rob_idx
                ));
          end
        end
      end
    end
  end

  // A micro-op selected after a squash never belongs to the squashed ones.
  // One that takes a spread source (data SEW apart from SEW) may start two
  // cycles late, so it can still start four cycles after a squash that
  // followed its select.
  always @(negedge clk) begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      if (!rst && lane_cmd.pipe_cmd[p].valid && !lane_cmd.pipe_cmd[p].beat
          && squashed_dst[lane_cmd.pipe_cmd[p].pdst]
          && cycle > squash_cycle + (lane_cmd.pipe_cmd[p].data_sew != lane_cmd.pipe_cmd[p].sew ? 4 : 2)) begin
        error($sformatf("squashed micro-op for p%0d started", lane_cmd.pipe_cmd[p].pdst));
      end
    end
  end

  always @(negedge clk) begin
    #2;
    if (trace && vrf.wr_valid && vrf.wr_ready) begin
      $display("TRACE %0d vrf write p%0d beat %0d", cycle, vrf.wr_preg, vrf.wr_beat);
    end
    if (trace && vrf.rd_valid && vrf.rd_ready) begin
      $display("TRACE %0d vrf read p%0d beat %0d", cycle, vrf.rd_preg, vrf.rd_beat);
    end
    if (trace && vrf.done_valid) $display("TRACE %0d vrf done p%0d", cycle, vrf.done_preg);
  end

  // STARVATION GUARDS
  // The oldest ready arithmetic micro-op that has been passed over in
  // STARVE_LIMIT cycles with select enabled goes before every younger one,
  // and a multiply head that has waited as long holds the arithmetic and
  // cross-lane picks off. Cycles with select disabled neither count nor
  // restart the count.
  logic [ARITH_QUEUE_DEPTH-1:0] last_oldest_ready;
  int unsigned arith_passes;
  int unsigned oldest_wait;
  logic arith_guard_failed;
  int unsigned mul_passes;
  logic mul_guard_failed;
  int unsigned arith_guard_holds;  // episodes in which the oldest reached STARVE_LIMIT passes
  int unsigned mul_guard_holds;

  always @(posedge clk) begin
    automatic logic [ARITH_QUEUE_DEPTH-1:0] oldest_ready =
        u_issue.u_arith_queue.oldest & u_issue.u_arith_queue.sources_met;
    automatic logic [ARITH_QUEUE_DEPTH-1:0] picked = u_issue.u_arith_queue.pick;
    if (rst || oldest_ready != last_oldest_ready) begin
      arith_passes = 0;
      oldest_wait = 0;
      arith_guard_failed = 1'b0;
    end
    if (!rst && oldest_ready != '0) begin
      if ((picked & ~oldest_ready) != '0 && arith_passes >= STARVE_LIMIT && !arith_guard_failed) begin
        error($sformatf("younger arithmetic micro-op picked after the oldest was passed over %0d times",
                        arith_passes));
        arith_guard_failed = 1'b1;
      end
      if ((picked & oldest_ready) != '0) begin
        arith_passes = 0;
        oldest_wait = 0;
      end else begin
        oldest_wait++;
        if (oldest_watch && oldest_wait > oldest_wait_max) oldest_wait_max = oldest_wait;
        if (oldest_watch && oldest_wait == OLDEST_BOUND + 1) begin
          error($sformatf("oldest ready arithmetic micro-op still queued after %0d cycles", OLDEST_BOUND + 1));
        end
        if (u_issue.u_arith_queue.select_enable
            && (u_issue.u_arith_queue.candidate & oldest_ready) == '0) begin
          arith_passes++;
          if (arith_passes == STARVE_LIMIT) arith_guard_holds++;
        end
      end
    end
    last_oldest_ready = (picked & oldest_ready) != '0 ? '0 : oldest_ready;
  end

  always @(posedge clk) begin
    automatic logic mul_eligible = u_issue.u_mul.head_valid
        && all_sources_ready(u_issue.u_mul.head, u_issue.preg_ready)
        && !(u_issue.u_mul.head.uop.unit == UNIT_DIV && u_issue.u_mul.div_active);
    if (rst || !mul_eligible) begin
      mul_passes = 0;
      mul_guard_failed = 1'b0;
    end else begin
      if (mul_passes >= STARVE_LIMIT && (u_issue.arith_sel || u_issue.xlu_sel) && !mul_guard_failed) begin
        error($sformatf("a pick went ahead of a multiply head that waited %0d cycles", mul_passes));
        mul_guard_failed = 1'b1;
      end
      if (u_issue.u_mul.pop) begin
        mul_passes = 0;
        mul_guard_failed = 1'b0;
      end else if (u_issue.u_mul.select_enable) begin
        mul_passes++;
        if (mul_passes == STARVE_LIMIT) mul_guard_holds++;
      end
    end
  end

  // Cycle watchdog
  initial begin
    int unsigned limit = 400000;
    void'($value$plusargs("cycles=%d", limit));
    wait (cycle > limit);
    $display("ERROR: watchdog at cycle %0d", cycle);
    $display("unit-exec: %0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "unit-exec watchdog");
  end

endmodule
