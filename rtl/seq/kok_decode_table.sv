// Opcode table of the vector instructions in Zve64x.
module kok_decode_table
  import kok_pkg::*;
  import kok_seq_pkg::*;
(
    // The vd field does not affect the class.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [31:0] insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [ 3:0] sew_log,
    output insn_class_t        cls
);

  localparam logic [6:0] OPC_OPV = 7'b1010111;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;

  localparam logic [2:0] F3_OPIVV = 3'b000;
  localparam logic [2:0] F3_OPMVV = 3'b010;
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPMVX = 3'b110;

  // forms an instruction exists in
  localparam logic [2:0] FORM_VV = 3'b100;
  localparam logic [2:0] FORM_VX = 3'b010;
  localparam logic [2:0] FORM_VI = 3'b001;
  localparam logic [2:0] FORM_ALL = 3'b111;
  localparam logic [2:0] FORM_VVX = 3'b110;
  localparam logic [2:0] FORM_VXI = 3'b011;

  logic        [6:0] opcode;
  logic        [2:0] funct3;
  logic        [5:0] funct6;
  logic              vm;
  logic        [4:0] vs1;
  logic        [2:0] nf;
  logic              mew;
  logic        [1:0] mop;
  logic        [4:0] lumop;
  logic        [2:0] forms;
  logic        [2:0] form;
  logic              opi;
  logic              opm;
  logic signed [3:0] width_eew;
  logic              width_ok;

  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign funct6 = insn[31:26];
  assign vm = insn[25];
  assign vs1 = insn[19:15];
  assign nf = insn[31:29];
  assign mew = insn[28];
  assign mop = insn[27:26];
  assign lumop = insn[24:20];

  assign opi = opcode == OPC_OPV && (funct3 == F3_OPIVV || funct3 == F3_OPIVX || funct3 == F3_OPIVI);
  assign opm = opcode == OPC_OPV && (funct3 == F3_OPMVV || funct3 == F3_OPMVX);

  always_comb begin
    unique case (funct3)
      F3_OPIVV, F3_OPMVV: form = FORM_VV;
      F3_OPIVX, F3_OPMVX: form = FORM_VX;
      F3_OPIVI: form = FORM_VI;
      default: form = 3'b000;
    endcase
  end

  // memory element width
  always_comb begin
    width_ok = 1'b1;
    unique case (funct3)
      3'b000: width_eew = 4'sd0;
      3'b101: width_eew = 4'sd1;
      3'b110: width_eew = 4'sd2;
      3'b111: width_eew = 4'sd3;
      default: begin
        width_eew = 4'sd0;
        width_ok  = 1'b0;
      end
    endcase
  end

  always_comb begin
    // DEFAULTS
    cls = '0;
    cls.op = OP_ILLEGAL;
    cls.unit = UNIT_NONE;
    cls.shape = SHAPE_ELEM;
    cls.dst_kind = OPD_GROUP;
    cls.vs1_kind = (form == FORM_VV) ? OPD_GROUP : OPD_NONE;
    cls.vs2_kind = OPD_GROUP;
    cls.dst_eew = sew_log;
    cls.vs1_eew = sew_log;
    cls.vs2_eew = sew_log;
    cls.mop = MOP_UNIT;
    cls.umop = UMOP_NORMAL;
    cls.resp_kind = RESP_DONE;
    forms = 3'b000;

    // INTEGER FORMS
    if (opi) begin
      cls.unit = UNIT_INT;
      unique case (funct6)
        6'b000000: {cls.op, forms} = {OP_ADD, FORM_ALL};
        6'b000010: {cls.op, forms} = {OP_SUB, FORM_VVX};
        6'b000011: {cls.op, forms} = {OP_RSUB, FORM_VXI};
        6'b000100: {cls.op, forms} = {OP_MINU, FORM_VVX};
        6'b000101: {cls.op, forms} = {OP_MIN, FORM_VVX};
        6'b000110: {cls.op, forms} = {OP_MAXU, FORM_VVX};
        6'b000111: {cls.op, forms} = {OP_MAX, FORM_VVX};
        6'b001001: {cls.op, forms} = {OP_AND, FORM_ALL};
        6'b001010: {cls.op, forms} = {OP_OR, FORM_ALL};
        6'b001011: {cls.op, forms} = {OP_XOR, FORM_ALL};
        6'b001100: begin
          {cls.op, forms} = {OP_RGATHER, FORM_ALL};
          cls.unit = UNIT_XLU;
          cls.vs1_apart = 1'b1;
          cls.vs2_apart = 1'b1;
          cls.imm_zext = 1'b1;
        end
        6'b001110: begin
          cls.unit = UNIT_XLU;
          cls.vs2_apart = 1'b1;
          if (form == FORM_VV) begin
            {cls.op, forms} = {OP_RGATHEREI16, FORM_VV};
            cls.vs1_eew = 4'sd1;
            cls.vs1_apart = 1'b1;
          end else begin
            {cls.op, forms} = {OP_SLIDEUP, FORM_VXI};
            cls.imm_zext = 1'b1;
          end
        end
        6'b001111: begin
          {cls.op, forms} = {OP_SLIDEDOWN, FORM_VXI};
          cls.unit = UNIT_XLU;
          cls.imm_zext = 1'b1;
        end
        6'b010000: begin
          {cls.op, forms} = {OP_ADC, FORM_ALL};
          cls.unit = UNIT_ALU;
          cls.vm_zero = 1'b1;
        end
        6'b010001: begin
          {cls.op, forms} = {OP_MADC, FORM_ALL};
          cls.unit = UNIT_ALU;
          cls.dst_kind = OPD_MASK;
          cls.shape = SHAPE_CHAIN;
        end
        6'b010010: begin
          {cls.op, forms} = {OP_SBC, FORM_VVX};
          cls.unit = UNIT_ALU;
          cls.vm_zero = 1'b1;
        end
        6'b010011: begin
          {cls.op, forms} = {OP_MSBC, FORM_VVX};
          cls.unit = UNIT_ALU;
          cls.dst_kind = OPD_MASK;
          cls.shape = SHAPE_CHAIN;
        end
        6'b010111: begin
          forms = FORM_ALL;
          if (vm) begin
            cls.op = OP_MV;
            cls.vs2_kind = OPD_NONE;
            cls.vs2_zero = 1'b1;
          end else begin
            cls.op = OP_MERGE;
          end
        end
        6'b011000: {cls.op, forms} = {OP_MSEQ, FORM_ALL};
        6'b011001: {cls.op, forms} = {OP_MSNE, FORM_ALL};
        6'b011010: {cls.op, forms} = {OP_MSLTU, FORM_VVX};
        6'b011011: {cls.op, forms} = {OP_MSLT, FORM_VVX};
        6'b011100: {cls.op, forms} = {OP_MSLEU, FORM_ALL};
        6'b011101: {cls.op, forms} = {OP_MSLE, FORM_ALL};
        6'b011110: {cls.op, forms} = {OP_MSGTU, FORM_VXI};
        6'b011111: {cls.op, forms} = {OP_MSGT, FORM_VXI};
        6'b100000: {cls.op, forms} = {OP_SADDU, FORM_ALL};
        6'b100001: {cls.op, forms} = {OP_SADD, FORM_ALL};
        6'b100010: {cls.op, forms} = {OP_SSUBU, FORM_VVX};
        6'b100011: {cls.op, forms} = {OP_SSUB, FORM_VVX};
        6'b100101: {cls.op, forms} = {OP_SLL, FORM_ALL};
        6'b100111: begin
          if (form == FORM_VI) begin
            {cls.op, forms} = {OP_MVNR, FORM_VI};
            cls.shape = SHAPE_WHOLE;
            cls.vm_one = 1'b1;
            cls.vtype_free = 1'b1;
            cls.whole_regs = 4'(vs1[2:0]) + 4'd1;
            if (vs1[4:3] != 2'b00) forms = 3'b000;
          end else begin
            {cls.op, forms} = {OP_SMUL, FORM_VVX};
            cls.unit = UNIT_MUL;
            cls.no_sew64 = 1'b1;
            cls.exec_commit = 1'b1;
          end
        end
        6'b101000: {cls.op, forms} = {OP_SRL, FORM_ALL};
        6'b101001: {cls.op, forms} = {OP_SRA, FORM_ALL};
        6'b101010: {cls.op, forms} = {OP_SSRL, FORM_ALL};
        6'b101011: {cls.op, forms} = {OP_SSRA, FORM_ALL};
        6'b101100: {cls.op, forms} = {OP_NSRL, FORM_ALL};
        6'b101101: {cls.op, forms} = {OP_NSRA, FORM_ALL};
        6'b101110: {cls.op, forms} = {OP_NCLIPU, FORM_ALL};
        6'b101111: {cls.op, forms} = {OP_NCLIP, FORM_ALL};
        6'b110000: {cls.op, forms} = {OP_WREDSUMU, FORM_VV};
        6'b110001: {cls.op, forms} = {OP_WREDSUM, FORM_VV};
        default:   forms = 3'b000;
      endcase

      // groups of the table above
      unique case (cls.op)
        OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT: begin
          cls.unit = UNIT_ALU;
          cls.dst_kind = OPD_MASK;
          cls.shape = SHAPE_CHAIN;
        end
        OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB: begin
          cls.unit = UNIT_FXP;
          cls.exec_commit = 1'b1;
        end
        OP_SLL, OP_SRL, OP_SRA: cls.imm_zext = 1'b1;
        OP_SSRL, OP_SSRA: begin
          cls.unit = UNIT_FXP;
          cls.imm_zext = 1'b1;
        end
        OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP: begin
          cls.unit = (cls.op == OP_NCLIPU || cls.op == OP_NCLIP) ? UNIT_FXP : UNIT_ALU;
          cls.exec_commit = cls.op == OP_NCLIPU || cls.op == OP_NCLIP;
          cls.imm_zext = 1'b1;
          cls.vs2_eew = sew_log + 4'sd1;
          cls.narrow = 1'b1;
        end
        OP_WREDSUMU, OP_WREDSUM: begin
          cls.unit = UNIT_XLU;
          cls.shape = SHAPE_CHAIN;
          cls.dst_kind = OPD_ONE;
          cls.vs1_kind = OPD_ONE;
          cls.dst_eew = sew_log + 4'sd1;
          cls.vs1_eew = sew_log + 4'sd1;
        end
        default: ;
      endcase
    end

    // MASK, MULTIPLY AND WIDENING FORMS
    if (opm) begin
      cls.unit = UNIT_ALU;
      unique case (funct6)
        6'b000000: {cls.op, forms} = {OP_REDSUM, FORM_VV};
        6'b000001: {cls.op, forms} = {OP_REDAND, FORM_VV};
        6'b000010: {cls.op, forms} = {OP_REDOR, FORM_VV};
        6'b000011: {cls.op, forms} = {OP_REDXOR, FORM_VV};
        6'b000100: {cls.op, forms} = {OP_REDMINU, FORM_VV};
        6'b000101: {cls.op, forms} = {OP_REDMIN, FORM_VV};
        6'b000110: {cls.op, forms} = {OP_REDMAXU, FORM_VV};
        6'b000111: {cls.op, forms} = {OP_REDMAX, FORM_VV};
        6'b001000: {cls.op, forms} = {OP_AADDU, FORM_VVX};
        6'b001001: {cls.op, forms} = {OP_AADD, FORM_VVX};
        6'b001010: {cls.op, forms} = {OP_ASUBU, FORM_VVX};
        6'b001011: {cls.op, forms} = {OP_ASUB, FORM_VVX};
        6'b001110: begin
          {cls.op, forms} = {OP_SLIDE1UP, FORM_VX};
          cls.unit = UNIT_XLU;
          cls.vs2_apart = 1'b1;
        end
        6'b001111: begin
          {cls.op, forms} = {OP_SLIDE1DOWN, FORM_VX};
          cls.unit = UNIT_XLU;
        end
        6'b010000: begin
          cls.shape = SHAPE_SINGLE;
          if (form == FORM_VX) begin
            {cls.op, forms} = {OP_MV_S_X, FORM_VX};
            cls.dst_kind = OPD_ONE;
            cls.vs2_kind = OPD_NONE;
            cls.vs2_zero = 1'b1;
            cls.vm_one = 1'b1;
          end else begin
            cls.unit = UNIT_XLU;
            cls.dst_kind = OPD_NONE;
            cls.vs1_kind = OPD_NONE;
            cls.resp_kind = RESP_SCALAR;
            cls.exec_commit = 1'b1;
            unique case (vs1)
              5'b00000: begin
                {cls.op, forms} = {OP_MV_X_S, FORM_VV};
                cls.vs2_kind = OPD_ONE;
                cls.vm_one = 1'b1;
              end
              5'b10000: begin
                {cls.op, forms} = {OP_CPOP, FORM_VV};
                cls.vs2_kind = OPD_MASK;
              end
              5'b10001: begin
                {cls.op, forms} = {OP_FIRST, FORM_VV};
                cls.vs2_kind = OPD_MASK;
              end
              default: forms = 3'b000;
            endcase
          end
        end
        6'b010010: begin
          cls.vs1_kind = OPD_NONE;
          unique case (vs1)
            5'b00010: {cls.op, forms, cls.vs2_eew} = {OP_ZEXT8, FORM_VV, sew_log - 4'sd3};
            5'b00011: {cls.op, forms, cls.vs2_eew} = {OP_SEXT8, FORM_VV, sew_log - 4'sd3};
            5'b00100: {cls.op, forms, cls.vs2_eew} = {OP_ZEXT4, FORM_VV, sew_log - 4'sd2};
            5'b00101: {cls.op, forms, cls.vs2_eew} = {OP_SEXT4, FORM_VV, sew_log - 4'sd2};
            5'b00110: {cls.op, forms, cls.vs2_eew} = {OP_ZEXT2, FORM_VV, sew_log - 4'sd1};
            5'b00111: {cls.op, forms, cls.vs2_eew} = {OP_SEXT2, FORM_VV, sew_log - 4'sd1};
            default:  forms = 3'b000;
          endcase
        end
        6'b010100: begin
          cls.vs1_kind = OPD_NONE;
          unique case (vs1)
            5'b00001: {cls.op, forms} = {OP_MSBF, FORM_VV};
            5'b00010: {cls.op, forms} = {OP_MSOF, FORM_VV};
            5'b00011: {cls.op, forms} = {OP_MSIF, FORM_VV};
            5'b10000: {cls.op, forms} = {OP_IOTA, FORM_VV};
            5'b10001: begin
              {cls.op, forms} = {OP_ID, FORM_VV};
              cls.vs2_kind = OPD_NONE;
              cls.vs2_zero = 1'b1;
            end
            default:  forms = 3'b000;
          endcase
          if (cls.op == OP_MSBF || cls.op == OP_MSOF || cls.op == OP_MSIF) begin
            cls.unit = UNIT_XLU;
            cls.shape = SHAPE_SINGLE;
            cls.dst_kind = OPD_MASK;
            cls.vs2_kind = OPD_MASK;
            cls.vs2_apart = 1'b1;
            cls.v0_apart = 1'b1;
          end
          if (cls.op == OP_IOTA) begin
            cls.unit = UNIT_XLU;
            cls.vs2_kind = OPD_MASK;
            cls.vs2_apart = 1'b1;
          end
        end
        6'b010111: begin
          {cls.op, forms} = {OP_COMPRESS, FORM_VV};
          cls.unit = UNIT_XLU;
          cls.vm_one = 1'b1;
          cls.vs1_kind = OPD_MASK;
          cls.vs1_apart = 1'b1;
          cls.vs2_apart = 1'b1;
        end
        6'b011000: {cls.op, forms} = {OP_MANDN, FORM_VV};
        6'b011001: {cls.op, forms} = {OP_MAND, FORM_VV};
        6'b011010: {cls.op, forms} = {OP_MOR, FORM_VV};
        6'b011011: {cls.op, forms} = {OP_MXOR, FORM_VV};
        6'b011100: {cls.op, forms} = {OP_MORN, FORM_VV};
        6'b011101: {cls.op, forms} = {OP_MNAND, FORM_VV};
        6'b011110: {cls.op, forms} = {OP_MNOR, FORM_VV};
        6'b011111: {cls.op, forms} = {OP_MXNOR, FORM_VV};
        6'b100000: {cls.op, forms} = {OP_DIVU, FORM_VVX};
        6'b100001: {cls.op, forms} = {OP_DIV, FORM_VVX};
        6'b100010: {cls.op, forms} = {OP_REMU, FORM_VVX};
        6'b100011: {cls.op, forms} = {OP_REM, FORM_VVX};
        6'b100100: {cls.op, forms} = {OP_MULHU, FORM_VVX};
        6'b100101: {cls.op, forms} = {OP_MUL, FORM_VVX};
        6'b100110: {cls.op, forms} = {OP_MULHSU, FORM_VVX};
        6'b100111: {cls.op, forms} = {OP_MULH, FORM_VVX};
        6'b101001: {cls.op, forms} = {OP_MADD, FORM_VVX};
        6'b101011: {cls.op, forms} = {OP_NMSUB, FORM_VVX};
        6'b101101: {cls.op, forms} = {OP_MACC, FORM_VVX};
        6'b101111: {cls.op, forms} = {OP_NMSAC, FORM_VVX};
        6'b110000: {cls.op, forms} = {OP_WADDU, FORM_VVX};
        6'b110001: {cls.op, forms} = {OP_WADD, FORM_VVX};
        6'b110010: {cls.op, forms} = {OP_WSUBU, FORM_VVX};
        6'b110011: {cls.op, forms} = {OP_WSUB, FORM_VVX};
        6'b110100: {cls.op, forms} = {OP_WADDU_W, FORM_VVX};
        6'b110101: {cls.op, forms} = {OP_WADD_W, FORM_VVX};
        6'b110110: {cls.op, forms} = {OP_WSUBU_W, FORM_VVX};
        6'b110111: {cls.op, forms} = {OP_WSUB_W, FORM_VVX};
        6'b111000: {cls.op, forms} = {OP_WMULU, FORM_VVX};
        6'b111010: {cls.op, forms} = {OP_WMULSU, FORM_VVX};
        6'b111011: {cls.op, forms} = {OP_WMUL, FORM_VVX};
        6'b111100: {cls.op, forms} = {OP_WMACCU, FORM_VVX};
        6'b111101: {cls.op, forms} = {OP_WMACC, FORM_VVX};
        6'b111110: {cls.op, forms} = {OP_WMACCUS, FORM_VX};
        6'b111111: {cls.op, forms} = {OP_WMACCSU, FORM_VVX};
        default:   forms = 3'b000;
      endcase

      // groups of the table above
      unique case (cls.op)
        OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX:
        begin
          cls.unit = UNIT_XLU;
          cls.shape = SHAPE_CHAIN;
          cls.dst_kind = OPD_ONE;
          cls.vs1_kind = OPD_ONE;
        end
        OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB: cls.unit = UNIT_FXP;
        OP_MANDN, OP_MAND, OP_MOR, OP_MXOR, OP_MORN, OP_MNAND, OP_MNOR, OP_MXNOR: begin
          cls.shape = SHAPE_SINGLE;
          cls.vm_one = 1'b1;
          cls.dst_kind = OPD_MASK;
          cls.vs1_kind = OPD_MASK;
          cls.vs2_kind = OPD_MASK;
        end
        OP_DIVU, OP_DIV, OP_REMU, OP_REM: cls.unit = UNIT_DIV;
        OP_MUL: cls.unit = UNIT_MUL;
        OP_MULHU, OP_MULHSU, OP_MULH: begin
          cls.unit = UNIT_MUL;
          cls.no_sew64 = 1'b1;
        end
        OP_MADD, OP_NMSUB, OP_MACC, OP_NMSAC: begin
          cls.unit = UNIT_MUL;
          cls.reads_dst = 1'b1;
        end
        OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB: cls.dst_eew = sew_log + 4'sd1;
        OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W: begin
          cls.dst_eew = sew_log + 4'sd1;
          cls.vs2_eew = sew_log + 4'sd1;
        end
        OP_WMULU, OP_WMULSU, OP_WMUL: begin
          cls.unit = UNIT_MUL;
          cls.dst_eew = sew_log + 4'sd1;
        end
        OP_WMACCU, OP_WMACC, OP_WMACCUS, OP_WMACCSU: begin
          cls.unit = UNIT_MUL;
          cls.dst_eew = sew_log + 4'sd1;
          cls.reads_dst = 1'b1;
        end
        default: ;
      endcase
    end

    cls.known = (forms & form) != 3'b000;

    // LOADS AND STORES
    if ((opcode == OPC_LOAD_FP || opcode == OPC_STORE_FP) && width_ok && !mew) begin
      cls.mem = 1'b1;
      cls.store = opcode == OPC_STORE_FP;
      cls.op = cls.store ? OP_STORE : OP_LOAD;
      cls.unit = UNIT_MEM;
      cls.shape = SHAPE_MEM;
      cls.mop = mop_e'(mop);
      cls.vs1_kind = OPD_NONE;
      cls.dst_eew = width_eew;
      cls.known = 1'b1;
      unique case (cls.mop)
        MOP_UNIT: begin
          cls.vs2_kind = OPD_NONE;
          unique case (lumop)
            5'b00000: cls.umop = UMOP_NORMAL;
            5'b01000: begin
              cls.umop = UMOP_WHOLE;
              cls.shape = SHAPE_WHOLE;
              cls.vtype_free = 1'b1;
              cls.vm_one = 1'b1;
              cls.whole_regs = 4'(nf) + 4'd1;
              if (cls.store && width_eew != 4'sd0) cls.known = 1'b0;
            end
            5'b01011: begin
              cls.umop = UMOP_MASK;
              cls.dst_kind = OPD_MASK;
              cls.shape = SHAPE_SINGLE;
              cls.vm_one = 1'b1;
              if (width_eew != 4'sd0 || nf != 3'd0) cls.known = 1'b0;
            end
            5'b10000: begin
              cls.umop = UMOP_FOF;
              if (cls.store) cls.known = 1'b0;
            end
            default:  cls.known = 1'b0;
          endcase
        end
        MOP_STRIDE: cls.vs2_kind = OPD_NONE;
        default: begin
          // indexed: data at SEW, index EEW from the width field
          cls.dst_eew   = sew_log;
          cls.vs2_eew   = width_eew;
          cls.vs2_apart = nf != 3'd0 && !cls.store;
        end
      endcase
    end

    if (!cls.known) begin
      cls.op   = OP_ILLEGAL;
      cls.unit = UNIT_NONE;
    end
  end

endmodule
