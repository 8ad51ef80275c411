// Sizes and records shared by the load-store unit blocks.
package kok_vlsu_pkg;

  import kok_pkg::*;

  // SIZES
  localparam int unsigned UOP_LINES = (VLENB + LINE_BYTES - 1) / LINE_BYTES + 1;  // lines one register can span
  localparam int unsigned LINE_IDX_W = $clog2(UOP_LINES);
  localparam int unsigned LINE_COUNT_W = $clog2(UOP_LINES + 1);
  localparam int unsigned SPAN_BYTES = UOP_LINES * LINE_BYTES;
  localparam int unsigned REG_BYTE_W = $clog2(VLENB + 1);
  // enough load micro-ops to cover a 40-cycle round trip at two beats each
  localparam int unsigned LMQ_DEPTH = 32;
  // micro-ops accepted ahead of the entry stage
  localparam int unsigned ENTRY_QUEUE = 4;
  // enough micro-ops on the small build to overflow the store filter
  localparam int unsigned SMQ_DEPTH = (STORE_QUEUE / 8 > 16) ? STORE_QUEUE / 8 : 16;
  localparam int unsigned LMQ_IDX_W = $clog2(LMQ_DEPTH);
  localparam int unsigned SMQ_IDX_W = $clog2(SMQ_DEPTH);
  localparam int unsigned SQ_IDX_W = $clog2(STORE_QUEUE);
  localparam int unsigned SQ_PTR_W = SQ_IDX_W + 1;  // index with wrap bit
  localparam int unsigned TAG_PTR_W = LOAD_TAG_W + 1;
  localparam int unsigned FILTER_IDX_W = $clog2(STORE_FILTER);
  localparam int unsigned COMMIT_RING = ROB_ENTRIES;
  localparam int unsigned REQ_COUNT_W = $clog2(VLENB + 1);  // line requests of one micro-op
  localparam int unsigned REG_OFFSET_W = $clog2(VLENB);
  localparam int unsigned LINE_VA_W = XLEN - LINE_OFFSET_W;
  localparam int unsigned PIECES = 4;  // element parts coalesced into one line request
  localparam int unsigned INDEX_BUFFERS = 2;  // index registers fetched ahead
  localparam int unsigned MAX_FIELDS = 8;
  localparam int unsigned SHIFT_W = $clog2(XLEN);

  // VRF READ CLIENTS
  typedef enum logic [2:0] {
    READ_NONE  = 3'd0,
    READ_MASK  = 3'd1,
    READ_COPY  = 3'd2,
    READ_DRAIN = 3'd3,
    READ_INDEX = 3'd4
  } read_client_e;

  // RECORDS
  // part of one element within a line request
  typedef struct packed {
    logic                     valid;
    logic [2:0]               field;        // field register of a segment store
    logic [REG_OFFSET_W-1:0]  reg_offset;   // first register byte
    logic [LINE_OFFSET_W-1:0] line_offset;  // first line byte
    logic [2:0]               length;       // bytes minus one
  } piece_t;

  // one translated line of the micro-op in generation
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  bytes;    // active bytes, line order
    logic [LINE_IDX_W-1:0]  index;    // line within the micro-op, unit-stride
    logic                   element;  // strided or indexed, bytes placed by pieces
    logic                   indexed;
    logic                   share;    // also the first line of the next micro-op
    piece_t [PIECES-1:0]    pieces;
  } gen_line_t;

  // micro-op entering generation
  typedef struct packed {
    logic                     store;
    logic [PREG_W-1:0]        pdst;
    logic [PREG_W-1:0]        pold;
    logic [PREG_W-1:0]        pdata;
    logic                     segment;  // segment store, data in the field registers
    logic [2:0]               fields;   // fields minus one
    logic [MAX_FIELDS-1:0][PREG_W-1:0] field_pregs;
    logic [ROB_IDX_W-1:0]     rob_idx;
    logic [LINE_OFFSET_W-1:0] offset;   // line offset of register byte 0, zero for elements
    logic                     share;    // first line taken from the previous micro-op
    logic                     pass;     // a taken first line also goes on to the next micro-op
  } gen_start_t;

  // micro-op leaving generation
  typedef struct packed {
    logic                   store;
    logic [VLENB-1:0]       bytes;   // register bytes to take from memory
    logic [REQ_COUNT_W-1:0] lines;   // line requests made
    logic                   report;  // last micro-op of a stopped load
    logic [UOP_IDX_W:0]     count;   // micro-ops of the instruction
  } gen_end_t;

  typedef struct packed {
    logic            trim;
    cause_e          cause;
    logic [VL_W-1:0] element;
    logic [XLEN-1:0] tval;
  } fault_t;

  // HELPERS
  // beat b of a register holds bytes [16l + 8b, +8) of every lane l
  function automatic logic [DLEN_BYTES-1:0] beat_strobes(logic [VLENB-1:0] bytes, logic beat);
    logic [DLEN_BYTES-1:0] strobes;
    for (int unsigned l = 0; l < LANES; l++) begin
      strobes[8*l+:8] = bytes[LANE_REG_BYTES*l+8*beat+:8];
    end
    return strobes;
  endfunction

  function automatic logic [DLEN-1:0] beat_data(logic [8*VLENB-1:0] image, logic beat);
    logic [DLEN-1:0] data;
    for (int unsigned l = 0; l < LANES; l++) begin
      data[64*l+:64] = image[8*(LANE_REG_BYTES*l+8*beat)+:64];
    end
    return data;
  endfunction

  // bytes [offset, offset + length] of a piece
  function automatic logic in_piece(logic [REG_OFFSET_W:0] position, logic [REG_OFFSET_W:0] offset,
                                    logic [2:0] length);
    logic [REG_OFFSET_W:0] distance;
    distance = position - offset;
    return (position >= offset) && (distance <= (REG_OFFSET_W + 1)'(length));
  endfunction

  // ring distance with wrap bit, (a - b) modulo twice the depth
  function automatic logic [SQ_PTR_W-1:0] sq_distance(logic [SQ_PTR_W-1:0] a,
                                                      logic [SQ_PTR_W-1:0] b);
    return a - b;
  endfunction

endpackage
