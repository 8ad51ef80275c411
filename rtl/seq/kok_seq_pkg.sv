// Decoded instruction record passed from decode to the micro-op splitter.
package kok_seq_pkg;

  import kok_pkg::*;

  localparam int unsigned VLENB_LOG = $clog2(VLENB);
  localparam int unsigned SHIFT_W = $clog2(VLENB_LOG + 1);

  // OPERANDS
  typedef enum logic [1:0] {
    OPD_NONE  = 2'd0,
    OPD_GROUP = 2'd1,  // register group of EMUL registers
    OPD_MASK  = 2'd2,  // one register holding a mask
    OPD_ONE   = 2'd3   // one register, element 0 only
  } opd_kind_e;

  typedef enum logic [2:0] {
    SHAPE_ELEM   = 3'd0,  // one micro-op per destination register
    SHAPE_CHAIN  = 3'd1,  // one micro-op per vs2 register, renamed chain
    SHAPE_SINGLE = 3'd2,
    SHAPE_MEM    = 3'd3,  // fields times data registers, field-major
    SHAPE_WHOLE  = 3'd4   // whole-register access or move
  } shape_e;

  // Operand layout and rules of one instruction, independent of its registers.
  typedef struct packed {
    logic              known;        // defined encoding of a vector instruction
    op_e               op;
    unit_e             unit;
    shape_e            shape;
    opd_kind_e         dst_kind;     // vd, or vs3 for stores
    opd_kind_e         vs1_kind;
    opd_kind_e         vs2_kind;     // vs2, or the index group of a memory access
    logic signed [3:0] dst_eew;      // log2 of bytes
    logic signed [3:0] vs1_eew;
    logic signed [3:0] vs2_eew;
    logic              vs1_apart;    // vd may not overlap the source at all
    logic              vs2_apart;
    logic              v0_apart;     // masked mask result may not be v0
    logic              vm_one;       // unmasked form only
    logic              vm_zero;      // masked form only
    logic              vs2_zero;     // vs2 field must be zero
    logic              no_sew64;
    logic              imm_zext;
    logic              reads_dst;    // multiply-add reads vd
    logic              narrow;       // vs2 spans two registers per micro-op
    logic              mem;
    logic              store;
    logic              vtype_free;   // whole-register access or move
    logic [3:0]        whole_regs;   // registers of a whole-register access or move
    mop_e              mop;
    umop_e             umop;
    resp_kind_e        resp_kind;
    logic              exec_commit;
  } insn_class_t;

  // Register offset of micro-op j within its field: j << amount, j >> amount or 0.
  typedef struct packed {
    logic       fixed;
    logic       down;
    logic [1:0] amount;
  } reg_step_t;

  localparam reg_step_t STEP_FIXED = '{fixed: 1'b1, down: 1'b0, amount: 2'd0};
  localparam reg_step_t STEP_ONE = '{fixed: 1'b0, down: 1'b0, amount: 2'd0};

  typedef struct packed {
    uop_t                 tmpl;           // micro-op 0 of the instruction
    logic [UOP_IDX_W-1:0] last_index;
    logic [1:0]           regs_log;       // data registers per field
    reg_step_t            dst_step;
    reg_step_t            src1_step;
    reg_step_t            src2_step;
    reg_step_t            src3_step;
    reg_step_t            group_step;
    logic                 dst_by_field;
    logic                 src3_by_field;
    logic [SHIFT_W-1:0]   elem_shift;     // elements per register, log2
    logic                 force_old;
    logic                 chain;
    // segment store ranges
    logic                 ranges;         // micro-op vl ends its element range
    logic [SHIFT_W-1:0]   range_log;      // segments per range, log2
    logic [UOP_IDX_W-1:0] range_last;     // ranges per data register, minus one
    logic                 src1_by_elem;   // index register of the range start
    logic [SHIFT_W-1:0]   index_shift;    // index elements per register, log2
  } dec_t;

  // INSTRUCTION CLASSES
  // One switch per class. A class is switched on once its execution is
  // built, and every other legal instruction is sent as an illegal-instruction
  // trap.
  localparam logic ENABLE_INT_BASIC = 1'b1;  // add, sub, logic, shifts, min, max, merge, vmv.v
  localparam logic ENABLE_SCALAR_READ = 1'b1;  // vmv.x.s
  localparam logic ENABLE_UNIT_STRIDE = 1'b1;  // vle, vse with one field
  localparam logic ENABLE_CARRY = 1'b1;  // vadc, vsbc, vmadc, vmsbc
  localparam logic ENABLE_COMPARE = 1'b1;  // vms*
  localparam logic ENABLE_WIDEN = 1'b1;  // vwadd, vwsub in every form
  localparam logic ENABLE_WIDEN_MULTIPLY = 1'b1;  // vwmul*, vwmacc*
  localparam logic ENABLE_NARROW = 1'b0;  // vnsrl, vnsra, vnclipu, vnclip
  localparam logic ENABLE_EXTEND = 1'b1;  // vzext, vsext
  localparam logic ENABLE_FIXED_POINT = 1'b1;  // saturating, averaging, scaling shifts
  localparam logic ENABLE_MULTIPLY = 1'b1;  // vmul*, multiply-add, vsmul
  localparam logic ENABLE_DIVIDE = 1'b1;  // vdiv*, vrem*
  localparam logic ENABLE_MASK_LOGIC = 1'b1;  // vmand and the other mask logical ops
  localparam logic ENABLE_SCALAR_WRITE = 1'b1;  // vmv.s.x
  localparam logic ENABLE_INDEX_ID = 1'b1;  // vid
  localparam logic ENABLE_PERMUTE = 1'b1;  // vrgather, vrgatherei16, slides, vcompress
  localparam logic ENABLE_REDUCTION = 1'b1;  // vred*, vwred*
  localparam logic ENABLE_MASK_SCALAR = 1'b1;  // vcpop.m, vfirst.m
  localparam logic ENABLE_MASK_PREFIX = 1'b1;  // vmsbf, vmsif, vmsof, viota
  localparam logic ENABLE_WHOLE_MOVE = 1'b1;  // vmv<nr>r.v
  localparam logic ENABLE_STRIDED = 1'b1;  // vlse, vsse
  localparam logic ENABLE_INDEXED = 1'b1;  // vluxei, vloxei, vsuxei, vsoxei
  localparam logic ENABLE_SEGMENT = 1'b1;  // more than one field
  localparam logic ENABLE_WHOLE_MEMORY = 1'b1;  // vl<nr>re, vs<nr>r
  localparam logic ENABLE_MASK_MEMORY = 1'b1;  // vlm, vsm
  localparam logic ENABLE_FAULT_FIRST = 1'b1;  // vle<eew>ff

  function automatic logic memory_implemented(mop_e mop, umop_e umop, logic [2:0] fields);
    logic result;
    unique case (mop)
      MOP_STRIDE: result = ENABLE_STRIDED;
      MOP_INDEX_UNORD, MOP_INDEX_ORD: result = ENABLE_INDEXED;
      default: begin
        unique case (umop)
          UMOP_WHOLE: result = ENABLE_WHOLE_MEMORY;
          UMOP_MASK:  result = ENABLE_MASK_MEMORY;
          UMOP_FOF:   result = ENABLE_FAULT_FIRST;
          default:    result = ENABLE_UNIT_STRIDE;
        endcase
      end
    endcase
    return result && (fields == 3'd0 || ENABLE_SEGMENT);
  endfunction

  function automatic logic implemented(op_e op, mop_e mop, umop_e umop, logic [2:0] fields);
    unique case (op)
      OP_ADD, OP_SUB, OP_RSUB, OP_AND, OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SRA,
      OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE, OP_MV:
      return ENABLE_INT_BASIC;
      OP_MV_X_S: return ENABLE_SCALAR_READ;
      OP_ADC, OP_SBC, OP_MADC, OP_MSBC: return ENABLE_CARRY;
      OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT:
      return ENABLE_COMPARE;
      OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W:
      return ENABLE_WIDEN;
      OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS:
      return ENABLE_WIDEN_MULTIPLY;
      OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP: return ENABLE_NARROW;
      OP_ZEXT2, OP_ZEXT4, OP_ZEXT8, OP_SEXT2, OP_SEXT4, OP_SEXT8: return ENABLE_EXTEND;
      OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB,
      OP_SSRL, OP_SSRA:
      return ENABLE_FIXED_POINT;
      OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU, OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB, OP_SMUL:
      return ENABLE_MULTIPLY;
      OP_DIVU, OP_DIV, OP_REMU, OP_REM: return ENABLE_DIVIDE;
      OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR:
      return ENABLE_MASK_LOGIC;
      OP_MV_S_X: return ENABLE_SCALAR_WRITE;
      OP_ID: return ENABLE_INDEX_ID;
      OP_RGATHER, OP_RGATHEREI16, OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP, OP_SLIDE1DOWN, OP_COMPRESS:
      return ENABLE_PERMUTE;
      OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX,
      OP_WREDSUMU, OP_WREDSUM:
      return ENABLE_REDUCTION;
      OP_CPOP, OP_FIRST: return ENABLE_MASK_SCALAR;
      OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA: return ENABLE_MASK_PREFIX;
      OP_MVNR: return ENABLE_WHOLE_MOVE;
      OP_LOAD, OP_STORE: return memory_implemented(mop, umop, fields);
      default: return 1'b0;
    endcase
  endfunction

endpackage
