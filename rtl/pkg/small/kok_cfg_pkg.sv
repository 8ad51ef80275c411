// Build parameters of the small configuration.
package kok_cfg_pkg;

  localparam int unsigned VLEN = 256;
  localparam int unsigned LANES = 2;
  localparam int unsigned PHYS_REGS = 48;
  localparam int unsigned CHECKPOINTS = 4;
  localparam int unsigned ELEMS_PER_CYCLE = 1;  // strided and indexed addresses
  localparam int unsigned UNIT_LINES_PER_CYCLE = 1;
  localparam int unsigned UTLB_ENTRIES = 16;
  localparam int unsigned BUFFER_LINES = 8;
  localparam int unsigned READ_IDS = 16;
  localparam int unsigned WRITES_OUTSTANDING = 16;
  localparam int unsigned DETECT_ENTRIES = 32;
  localparam int unsigned LOAD_TAGS = 32;
  localparam int unsigned STORE_QUEUE = 64;
  localparam int unsigned STORE_FILTER = 16;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;

endpackage
