// Shared constants, micro-op formats and event types of the vector unit.
package kok_pkg;

  import kok_cfg_pkg::*;
  export kok_cfg_pkg::VLEN;
  export kok_cfg_pkg::LANES;
  export kok_cfg_pkg::PHYS_REGS;
  export kok_cfg_pkg::CHECKPOINTS;
  export kok_cfg_pkg::ELEMS_PER_CYCLE;
  export kok_cfg_pkg::UNIT_LINES_PER_CYCLE;
  export kok_cfg_pkg::UTLB_ENTRIES;
  export kok_cfg_pkg::BUFFER_LINES;
  export kok_cfg_pkg::READ_IDS;
  export kok_cfg_pkg::WRITES_OUTSTANDING;
  export kok_cfg_pkg::DETECT_ENTRIES;
  export kok_cfg_pkg::LOAD_TAGS;
  export kok_cfg_pkg::STORE_QUEUE;
  export kok_cfg_pkg::STORE_FILTER;
  export kok_cfg_pkg::AXI_DATA_W;
  export kok_cfg_pkg::AXI_ID_W;

  // DERIVED SIZES
  localparam int unsigned XLEN = 64;
  localparam int unsigned ARCH_REGS = 32;
  localparam int unsigned ROB_ENTRIES = 32;
  localparam int unsigned COMMIT_WIDTH = 2;
  localparam int unsigned MAX_UOPS = 8;  // micro-ops of one instruction
  localparam int unsigned DLEN = LANES * 64;
  localparam int unsigned DLEN_BYTES = DLEN / 8;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned BEATS = 2;  // beats of one register
  localparam int unsigned LANE_BEAT_BITS = 64;
  localparam int unsigned LANE_REG_BYTES = 16;  // bytes of one register held by a lane
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_DEPTH = PHYS_REGS / 2;
  localparam int unsigned VRF_READ_LATENCY = 2;  // VRF port request to data

  localparam int unsigned AREG_W = $clog2(ARCH_REGS);
  localparam int unsigned PREG_W = $clog2(PHYS_REGS);
  localparam int unsigned ROB_IDX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned CKPT_W = $clog2(CHECKPOINTS);
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned VL_W = $clog2(VLEN) + 1;  // holds VLMAX at SEW 8, LMUL 8
  localparam int unsigned UOP_IDX_W = $clog2(MAX_UOPS);

  // ADDRESSES
  localparam int unsigned VA_W = 39;  // Sv39
  localparam int unsigned PA_W = 56;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 4;  // touch bitmap bits
  localparam int unsigned LOAD_TAG_W = $clog2(LOAD_TAGS);
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEATS_PER_LINE = LINE_BITS / AXI_DATA_W;

  // COUNTERS
  localparam int unsigned COUNTERS = 16;
  localparam int unsigned COUNTER_IDX_W = $clog2(COUNTERS);

  typedef enum logic [COUNTER_IDX_W-1:0] {
    CNT_CYCLES          = 4'd0,
    CNT_INSTRUCTIONS    = 4'd1,
    CNT_UOPS            = 4'd2,
    CNT_TRAPS           = 4'd3,
    CNT_LOOKUPS         = 4'd4,
    CNT_HITS            = 4'd5,
    CNT_MISSES          = 4'd6,
    CNT_JOINS           = 4'd7,
    CNT_ALLOCATIONS     = 4'd8,
    CNT_EVICTIONS       = 4'd9,
    CNT_NO_ALLOCATE     = 4'd10,
    CNT_ALL_PINNED      = 4'd11,
    CNT_AXI_READS       = 4'd12,
    CNT_AXI_WRITES      = 4'd13,
    CNT_BUS_ERRORS      = 4'd14,
    CNT_TLB_MISSES      = 4'd15
  } counter_e;

  // VECTOR TYPE
  typedef enum logic [1:0] {
    SEW_8  = 2'd0,
    SEW_16 = 2'd1,
    SEW_32 = 2'd2,
    SEW_64 = 2'd3
  } sew_e;

  typedef enum logic [2:0] {
    LMUL_1   = 3'b000,
    LMUL_2   = 3'b001,
    LMUL_4   = 3'b010,
    LMUL_8   = 3'b011,
    LMUL_RSV = 3'b100,
    LMUL_F8  = 3'b101,
    LMUL_F4  = 3'b110,
    LMUL_F2  = 3'b111
  } lmul_e;

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  // low byte of the vtype CSR
  typedef struct packed {
    logic  vma;
    logic  vta;
    logic  sew_rsv;  // vsew[2], reserved
    sew_e  sew;
    lmul_e lmul;
  } vtype_t;

  // RESPONSES AND TRAPS
  typedef enum logic [1:0] {
    RESP_DONE   = 2'd0,
    RESP_SCALAR = 2'd1,
    RESP_VL     = 2'd2,
    RESP_TRAP   = 2'd3
  } resp_kind_e;

  typedef enum logic [4:0] {
    CAUSE_ILLEGAL_INSN     = 5'd2,
    CAUSE_LOAD_ACCESS      = 5'd5,
    CAUSE_STORE_ACCESS     = 5'd7,
    CAUSE_LOAD_PAGE_FAULT  = 5'd13,
    CAUSE_STORE_PAGE_FAULT = 5'd15
  } cause_e;

  typedef enum logic [1:0] {
    MMU_OK           = 2'd0,
    MMU_PAGE_FAULT   = 2'd1,
    MMU_ACCESS_FAULT = 2'd2
  } mmu_fault_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef enum logic [1:0] {
    TRACE_ALLOCATE = 2'd0,
    TRACE_HIT      = 2'd1,
    TRACE_EVICT    = 2'd2
  } trace_kind_e;

  localparam int unsigned TRACE_SLOTS = 4;  // line buffer events per cycle

  // EXECUTION UNITS
  typedef enum logic [2:0] {
    UNIT_INT  = 3'd0,  // either integer pipe
    UNIT_ALU  = 3'd1,  // ALU pipe only
    UNIT_FXP  = 3'd2,  // fixed-point pipe only
    UNIT_MUL  = 3'd3,
    UNIT_DIV  = 3'd4,
    UNIT_XLU  = 3'd5,
    UNIT_MEM  = 3'd6,
    UNIT_NONE = 3'd7   // trap carrier, never issued
  } unit_e;

  typedef enum logic [1:0] {
    QUEUE_ARITH = 2'd0,
    QUEUE_MUL   = 2'd1,
    QUEUE_XLU   = 2'd2,
    QUEUE_MEM   = 2'd3
  } queue_e;

  localparam int unsigned QUEUES = 4;
  localparam int unsigned ARITH_QUEUE_DEPTH = 8;
  localparam int unsigned MUL_QUEUE_DEPTH = 8;
  localparam int unsigned XLU_QUEUE_DEPTH = 4;
  localparam int unsigned MEM_QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CREDIT_W = 4;  // holds the deepest queue
  localparam int unsigned ROB_CREDIT_W = $clog2(ROB_ENTRIES + 1);

  typedef enum logic [6:0] {
    // integer pipes
    OP_ADD, OP_SUB, OP_RSUB, OP_AND, OP_OR, OP_XOR,
    OP_SLL, OP_SRL, OP_SRA,
    OP_MINU, OP_MIN, OP_MAXU, OP_MAX,
    OP_MERGE, OP_MV,
    OP_ADC, OP_SBC, OP_MADC, OP_MSBC,
    OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT,
    OP_ID,
    OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR,
    OP_MV_S_X,
    OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB,
    OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W,
    OP_ZEXT2, OP_ZEXT4, OP_ZEXT8, OP_SEXT2, OP_SEXT4, OP_SEXT8,
    OP_NSRL, OP_NSRA,
    // fixed point
    OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB,
    OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB,
    OP_SSRL, OP_SSRA, OP_NCLIPU, OP_NCLIP,
    // multiply and divide
    OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU,
    OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB,
    OP_WMUL, OP_WMULU, OP_WMULSU,
    OP_WMACCU, OP_WMACC, OP_WMACCSU, OP_WMACCUS,
    OP_SMUL,
    OP_DIVU, OP_DIV, OP_REMU, OP_REM,
    // cross-lane
    OP_RGATHER, OP_RGATHEREI16,
    OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP, OP_SLIDE1DOWN,
    OP_COMPRESS,
    OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR,
    OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX,
    OP_WREDSUMU, OP_WREDSUM,
    OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA,
    OP_MV_X_S, OP_MVNR,
    // memory
    OP_LOAD, OP_STORE,
    // trap carrier
    OP_ILLEGAL
  } op_e;

  typedef enum logic [1:0] {
    MOP_UNIT         = 2'd0,
    MOP_INDEX_UNORD  = 2'd1,
    MOP_STRIDE       = 2'd2,
    MOP_INDEX_ORD    = 2'd3
  } mop_e;

  typedef enum logic [1:0] {
    UMOP_NORMAL = 2'd0,
    UMOP_WHOLE  = 2'd1,
    UMOP_MASK   = 2'd2,
    UMOP_FOF    = 2'd3
  } umop_e;

  // MICRO-OPS
  // Every micro-op carries its own vtype, vl and vstart, so vtype changes
  // never wait for older work.
  typedef struct packed {
    op_e              op;
    unit_e            unit;
    logic             first;       // first micro-op of the instruction
    logic             last;        // last micro-op of the instruction
    logic [UOP_IDX_W-1:0] index;   // position within the instruction
    // register operands
    logic             dst_valid;
    logic             dst_chain;   // intermediate of a mask or reduction chain, not mapped
    logic [AREG_W-1:0] dst;
    logic             src1_valid;  // vs1, or index register
    logic [AREG_W-1:0] src1;
    logic             src2_valid;  // vs2
    logic [AREG_W-1:0] src2;
    logic             src3_valid;  // second vs2 register, or store data
    logic [AREG_W-1:0] src3;
    logic             old_valid;   // old destination, read for undisturbed bytes
    logic             mask_valid;  // v0 read as mask (vm = 0)
    // Source group read as a whole, group_count registers from group_base:
    // the index registers of an indexed access, or vs2 of a gather, slide
    // or compress.
    logic             group_valid;
    logic [AREG_W-1:0] group_base;
    logic [UOP_IDX_W:0] group_count; // 1 to 8
    // element type and range
    sew_e             sew;
    lmul_e            lmul;
    sew_e             dst_eew;
    sew_e             src_eew;     // vs2 for widening and narrowing, index EEW for memory
    logic             vta;
    logic             vma;
    logic [VL_W-1:0]  vl;          // evl for whole-register and mask accesses
    logic [VL_W-1:0]  vstart;
    logic [VL_W-1:0]  elem_base;   // first element held by the destination register
    vxrm_e            vxrm;
    // scalar operands
    logic             use_scalar;
    logic [XLEN-1:0]  scalar;      // rs1, immediate, or instruction bits for a trap
    logic [XLEN-1:0]  scalar2;     // rs2 (stride)
    // memory
    logic             store;
    mop_e             mop;
    umop_e            umop;
    logic [2:0]       fields;      // nf, fields minus one
    logic [2:0]       field;       // field of this micro-op
    // commit
    resp_kind_e       resp_kind;
    logic             exec_commit; // commits only once executed
    logic             illegal;
  } uop_t;

  typedef struct packed {
    uop_t             uop;
    logic [PREG_W-1:0] pdst;
    logic [PREG_W-1:0] psrc1;
    logic [PREG_W-1:0] psrc2;
    logic [PREG_W-1:0] psrc3;
    logic [PREG_W-1:0] pold;      // read for undisturbed bytes
    logic [PREG_W-1:0] pmask;     // v0
    logic [MAX_UOPS-1:0] pgroup_valid;
    logic [MAX_UOPS-1:0][PREG_W-1:0] pgroup;  // source group, in register order
    logic             release_valid;
    logic [PREG_W-1:0] prelease;  // freed once this micro-op commits
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [CKPT_W-1:0] ckpt;
  } ruop_t;

  // COMPLETION EVENTS
  typedef struct packed {
    logic [ROB_IDX_W-1:0] rob_idx;
    logic                 vxsat;
    logic [XLEN-1:0]      scalar;
  } exec_done_t;

  typedef struct packed {
    logic [ROB_IDX_W-1:0] rob_idx;  // last micro-op of the range
    logic [UOP_IDX_W:0]   count;    // micro-ops in the range, 1 to 8
    logic                 fault;    // instruction stops at vstart
    logic                 trim;     // fault-only-first past element 0, no trap
    cause_e               cause;
    logic [VL_W-1:0]      vstart;   // first faulting element
    logic [XLEN-1:0]      tval;
  } mem_done_t;

  typedef struct packed {
    logic              release_valid;
    logic [PREG_W-1:0] prelease;
    logic              ckpt_free;   // last micro-op of a memory instruction
    logic [CKPT_W-1:0] ckpt;
  } commit_slot_t;

  // EVENT COUNTS
  typedef struct packed {
    logic [1:0] instructions;  // responses sent
    logic [1:0] uops;          // micro-ops committed
    logic       trap;
  } rob_events_t;

  typedef struct packed {
    logic tlb_miss;
  } vlsu_events_t;

  typedef struct packed {
    logic lookup;
    logic hit;
    logic store;  // a store looked up the lines
    logic store_hit;
    logic miss;
    logic mshr_join;
    logic allocate;
    logic evict;
    logic no_allocate;
    logic all_pinned;
    logic axi_read;
    logic axi_write;
    logic bus_error;
  } lbuf_events_t;

  // HELPERS
  function automatic int unsigned sew_bytes(sew_e sew);
    return 1 << sew;
  endfunction

  function automatic int unsigned queue_depth(queue_e queue);
    unique case (queue)
      QUEUE_MUL: return MUL_QUEUE_DEPTH;
      QUEUE_XLU: return XLU_QUEUE_DEPTH;
      QUEUE_MEM: return MEM_QUEUE_DEPTH;
      default:   return ARITH_QUEUE_DEPTH;
    endcase
  endfunction

  function automatic queue_e unit_queue(unit_e unit);
    unique case (unit)
      UNIT_MUL, UNIT_DIV: return QUEUE_MUL;
      UNIT_XLU:           return QUEUE_XLU;
      UNIT_MEM:           return QUEUE_MEM;
      default:            return QUEUE_ARITH;
    endcase
  endfunction

  // A segment store micro-op covers the segments that fit half the store
  // address queue, with two parts per element wider than a byte because it
  // may straddle a line. It never crosses a data register, nor an index
  // register for indexed stores, and a group takes eight micro-ops at most.
  // The result is signed, because the floor is negative for small groups.
  function automatic logic signed [5:0] segment_range_log(logic [2:0] nf, sew_e eew,
                                                          sew_e index_eew, logic indexed,
                                                          logic [1:0] group_log);
    logic        [1:0] fields_log;  // fields rounded up to a power of two, log2
    logic signed [5:0] elem_log;
    logic signed [5:0] index_log;
    logic signed [5:0] floor_log;
    logic signed [5:0] range_log;
    unique case (nf)
      3'd1: fields_log = 2'd1;
      3'd2, 3'd3: fields_log = 2'd2;
      default: fields_log = 2'd3;
    endcase
    elem_log = 6'($clog2(VLENB)) - 6'(eew);
    index_log = 6'($clog2(VLENB)) - 6'(index_eew);
    floor_log = 6'(group_log) + elem_log - 6'sd3;
    range_log = 6'($clog2(STORE_QUEUE / 2)) - 6'(fields_log) - ((eew != SEW_8) ? 6'sd1 : 6'sd0);
    if (range_log > elem_log) range_log = elem_log;
    if (indexed && range_log > index_log) range_log = index_log;
    if (range_log < floor_log) range_log = floor_log;
    return range_log;
  endfunction

endpackage
