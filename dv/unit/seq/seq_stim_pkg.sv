// Random dispatch records for the sequencer testbenches.
package seq_stim_pkg;

  import kok_pkg::*;
  import seq_ref_pkg::*;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic logic [4:0] pick_reg(int group);
    if (chance(70)) return 5'(($urandom_range(31) / group) * group);
    return 5'($urandom_range(31));
  endfunction

  // A vtype with its usable LMUL range for the SEW, or something reserved.
  function automatic void pick_vtype(output logic [7:0] vtype, output logic vill);
    int sew;
    int lmul_codes[$];
    vill = 0;
    if (chance(4)) begin
      vill  = 1;
      vtype = 8'h00;
      return;
    end
    if (chance(6)) begin
      vtype = 8'($urandom_range(255));
      return;
    end
    sew = $urandom_range(3);
    lmul_codes = '{0, 1, 2, 3};
    if (sew <= 2) lmul_codes.push_back(7);
    if (sew <= 1) lmul_codes.push_back(6);
    if (sew == 0) lmul_codes.push_back(5);
    vtype = {
      1'($urandom_range(1)),
      1'($urandom_range(1)),
      1'b0,
      2'(sew),
      3'(lmul_codes[$urandom_range(lmul_codes.size()-1)])
    };
  endfunction

  function automatic int pick_vl(logic [7:0] vtype, logic vill);
    int vlmax;
    if (vill || vtype[5] || lmul8_of(vtype) == 0) return $urandom_range(VLEN);
    vlmax = vlmax_of(vtype);
    if (chance(10)) return 0;
    if (chance(20)) return vlmax;
    if (chance(5)) return vlmax + 1;
    if (chance(3)) return $urandom_range(VLEN);
    return $urandom_range(vlmax);
  endfunction

  // IMPLEMENTED ARITHMETIC
  // funct6 values of the instructions the block executes today
  function automatic logic [31:0] implemented_arith(logic [7:0] vtype);
    int opi_list[] = '{
        'h00,
        'h02,
        'h03,
        'h04,
        'h05,
        'h06,
        'h07,
        'h09,
        'h0a,
        'h0b,
        'h25,
        'h28,
        'h29,
        'h17,
        'h10,
        'h11,
        'h12,
        'h13,
        'h18,
        'h19,
        'h1a,
        'h1b,
        'h1c,
        'h1d,
        'h1e,
        'h1f,
        'h20,
        'h21,
        'h22,
        'h23,
        'h2a,
        'h2b,
        'h27
    };
    int opm_list[] = '{
        'h08,
        'h09,
        'h0a,
        'h0b,
        'h24,
        'h25,
        'h26,
        'h27,
        'h29,
        'h2b,
        'h2d,
        'h2f,
        'h20,
        'h21,
        'h22,
        'h23,
        'h30,
        'h31,
        'h32,
        'h33,
        'h34,
        'h35,
        'h36,
        'h37,
        'h38,
        'h3a,
        'h3b,
        'h3c,
        'h3d,
        'h3e,
        'h3f
    };
    int group = regs_of(lmul8_of(vtype) == 0 ? 8 : lmul8_of(vtype));
    int forms[3] = '{0, 3, 4};
    int f6;
    int f3;
    logic vm;
    logic [4:0] vd;
    logic [4:0] vs2;

    // single micro-op forms
    if (chance(6)) begin
      // vmv.x.s
      return {6'h10, 1'b1, pick_reg(1), 5'd0, 3'b010, pick_reg(1), 7'b1010111};
    end
    if (chance(4)) begin
      // vmv.s.x
      return {6'h10, 1'b1, 5'd0, pick_reg(1), 3'b110, pick_reg(1), 7'b1010111};
    end
    if (chance(5)) begin
      // vmand and the other mask logical ops
      return {
        6'('h18 + $urandom_range(7)),
        1'b1,
        pick_reg(1),
        pick_reg(1),
        3'b010,
        pick_reg(1),
        7'b1010111
      };
    end
    if (chance(4)) begin
      // vid
      return {6'h14, 1'($urandom_range(1)), 5'd0, 5'h11, 3'b010, pick_reg(group), 7'b1010111};
    end

    // OPM multiply, divide, averaging and widening, and the extensions
    vm = 1'($urandom_range(1));
    if (chance(4)) begin
      return {
        6'h12, vm, pick_reg(group), 5'($urandom_range(2, 7)), 3'b010, pick_reg(group), 7'b1010111
      };
    end
    if (chance(30)) begin
      f6 = opm_list[$urandom_range(opm_list.size()-1)];
      return {
        6'(f6),
        vm,
        pick_reg(group),
        pick_reg(group),
        chance(50) ? 3'b010 : 3'b110,
        pick_reg(group),
        7'b1010111
      };
    end

    // OPI, with a missing .vi or .vv form drawn as .vx
    f6 = opi_list[$urandom_range(opi_list.size()-1)];
    f3 = forms[$urandom_range(2)];
    if (f6 inside {'h02, 'h04, 'h05, 'h06, 'h07, 'h12, 'h13, 'h1a, 'h1b, 'h22, 'h23, 'h27} &&
        f3 == 3)
      f3 = 4;
    if (f6 inside {'h03, 'h1e, 'h1f} && f3 == 0) f3 = 4;
    if (f6 inside {'h10, 'h12} && chance(90)) vm = 0;
    if (f6 == 'h17 && vm) begin
      return {6'(f6), vm, 5'd0, pick_reg(group), 3'(f3), pick_reg(group), 7'b1010111};
    end

    // A mask result may only overlap a source at its first register.
    vs2 = pick_reg(group);
    vd  = pick_reg(group);
    if (f6 inside {'h11, 'h13} || (f6 >= 'h18 && f6 <= 'h1f)) begin
      vd = chance(25) ? vs2 : 5'($urandom_range(31));
    end
    return {6'(f6), vm, vs2, pick_reg(group), 3'(f3), vd, 7'b1010111};
  endfunction

  // IMPLEMENTED MEMORY ACCESSES
  // Every enabled access class with one field, registers mostly aligned to their groups.
  function automatic logic [31:0] implemented_memory(logic [7:0] vtype);
    int widths[4] = '{0, 5, 6, 7};
    int register_counts[4] = '{1, 2, 4, 8};
    int width = widths[$urandom_range(3)];
    int eew = (width == 0) ? 8 : 8 << (width - 4);
    int sew = sew_bits(vtype);
    int lmul = (lmul8_of(vtype) == 0) ? 8 : lmul8_of(vtype);
    logic store = 1'($urandom_range(1));
    logic vm = 1'($urandom_range(1));
    logic [1:0] mop = 2'd0;
    logic [4:0] selector = 5'd0;  // lumop, sumop, rs2 or vs2
    int nf = 0;
    int data_regs = regs_of(eew * lmul / sew);

    case ($urandom_range(6))
      0: ;
      1: begin
        store = 1'b0;
        selector = 5'h10;
      end
      2: begin
        mop = 2'd2;
        selector = 5'($urandom_range(31));
      end
      3, 4: begin
        mop = chance(50) ? 2'd1 : 2'd3;
        selector = pick_reg(regs_of(eew * lmul / sew));
        data_regs = regs_of(lmul);
      end
      5: begin
        selector = 5'h08;
        vm = 1'b1;
        data_regs = register_counts[$urandom_range(3)];
        nf = data_regs - 1;
        if (store) width = 0;
      end
      default: begin
        selector = 5'h0b;
        vm = 1'b1;
        width = 0;
        data_regs = 1;
      end
    endcase
    return {
      3'(nf),
      1'b0,
      mop,
      vm,
      selector,
      5'($urandom_range(31)),
      3'(width),
      pick_reg(data_regs > 8 ? 8 : data_regs),
      store ? 7'b0100111 : 7'b0000111
    };
  endfunction

  // ANY VECTOR ENCODING
  function automatic logic [31:0] any_opv();
    int f3_list[5] = '{0, 2, 3, 4, 6};
    int f3 = chance(5) ? $urandom_range(7) : f3_list[$urandom_range(4)];
    int group = 1 << $urandom_range(3);
    logic [4:0] vs1 = pick_reg(group);
    if (chance(30)) vs1 = 5'($urandom_range(18));
    return {
      6'($urandom_range(63)),
      1'($urandom_range(1)),
      pick_reg(group),
      vs1,
      3'(f3),
      pick_reg(group),
      7'b1010111
    };
  endfunction

  function automatic logic [31:0] any_mem();
    int widths[4] = '{0, 5, 6, 7};
    int lumops[4] = '{0, 8, 11, 16};
    int nf = chance(50) ? 0 : $urandom_range(7);
    int group = 1 << $urandom_range(3);
    logic [4:0] rs2 = chance(50) ? 5'(lumops[$urandom_range(3)]) : pick_reg(group);
    int width = chance(90) ? widths[$urandom_range(3)] : $urandom_range(7);
    return {
      3'(nf),
      1'(chance(3)),
      2'($urandom_range(3)),
      1'($urandom_range(1)),
      rs2,
      5'($urandom_range(31)),
      3'(width),
      pick_reg(group),
      chance(50) ? 7'b0100111 : 7'b0000111
    };
  endfunction

  function automatic dispatch_t random_dispatch(int implemented_percent);
    dispatch_t d;
    pick_vtype(d.vtype, d.vill);
    d.vl = pick_vl(d.vtype, d.vill);
    d.vstart = chance(85) ? 0 : $urandom_range(d.vl + 2);
    d.vxrm = 2'($urandom_range(3));
    d.rs1 = {$urandom, $urandom};
    d.rs2 = {$urandom, $urandom};
    if (chance(implemented_percent)) begin
      d.insn = chance(70) ? implemented_arith(d.vtype) : implemented_memory(d.vtype);
      // whole-register accesses ignore vtype and vl
      if (d.insn[27:26] == 2'd0 && d.insn[24:20] == 5'h08 && chance(30)) begin
        d.vill = 1;
        d.vtype = 8'h00;
        d.vl = $urandom_range(VLEN);
        d.vstart = chance(50) ? 0 : $urandom_range(VLEN);
      end
    end else begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4: d.insn = any_opv();
        5, 6, 7, 8: d.insn = any_mem();
        default: d.insn = $urandom;
      endcase
    end
    return d;
  endfunction

endpackage
