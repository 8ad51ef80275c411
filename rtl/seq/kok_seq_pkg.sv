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
    logic              narrow;       // vs2 spans two registers per destination register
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
    logic                 pairs;          // one micro-op per vs2 register, two per destination
    // segment store ranges
    logic                 ranges;         // micro-op vl ends its element range
    logic [SHIFT_W-1:0]   range_log;      // segments per range, log2
    logic [UOP_IDX_W-1:0] range_last;     // ranges per data register, minus one
    logic                 src1_by_elem;   // index register of the range start
    logic [SHIFT_W-1:0]   index_shift;    // index elements per register, log2
  } dec_t;

endpackage
