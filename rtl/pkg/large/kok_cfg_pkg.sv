// Build parameters of the large configuration.
package kok_cfg_pkg;

  localparam int unsigned VLEN = 1024;
  localparam int unsigned LANES = 8;
  localparam int unsigned PHYS_REGS = 64;
  localparam int unsigned CHECKPOINTS = 8;
  localparam int unsigned ELEMS_PER_CYCLE = 4;  // strided and indexed addresses
  localparam int unsigned UNIT_LINES_PER_CYCLE = 2;
  localparam int unsigned UTLB_ENTRIES = 16;
  localparam int unsigned BUFFER_LINES = 32;
  localparam int unsigned READ_IDS = 48;
  localparam int unsigned WRITES_OUTSTANDING = 32;
  localparam int unsigned DETECT_ENTRIES = 32;
  localparam int unsigned LOAD_TAGS = 64;
  localparam int unsigned STORE_QUEUE = 256;
  localparam int unsigned STORE_FILTER = 48;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_ID_W = 6;

endpackage
