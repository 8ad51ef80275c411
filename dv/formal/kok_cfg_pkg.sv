// Build parameters of the small sizes used by the proofs.
package kok_cfg_pkg;

  localparam int unsigned VLEN = 256;
  localparam int unsigned LANES = 2;
  localparam int unsigned PHYS_REGS = 36;
  localparam int unsigned CHECKPOINTS = 2;
  localparam int unsigned ELEMS_PER_CYCLE = 1;
  localparam int unsigned UNIT_LINES_PER_CYCLE = 1;
  localparam int unsigned UTLB_ENTRIES = 4;
  localparam int unsigned BUFFER_LINES = 2;
  localparam int unsigned READ_IDS = 4;
  localparam int unsigned WRITES_OUTSTANDING = 2;
  localparam int unsigned DETECT_ENTRIES = 4;
  localparam int unsigned LOAD_TAGS = 8;
  localparam int unsigned STORE_QUEUE = 8;
  localparam int unsigned STORE_FILTER = 4;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 2;

endpackage
