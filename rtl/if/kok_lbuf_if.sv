// Line requests between the load-store unit and the line buffer.
interface kok_lbuf_if;

  import kok_pkg::*;

  // load line requests
  logic                   ld_valid;
  logic                   ld_ready;
  logic [LINE_ADDR_W-1:0] ld_line;
  logic [LOAD_TAG_W-1:0]  ld_tag;
  logic                   ld_indexed;  // looks up lines and may allocate
  logic [LINE_WORDS-1:0]  ld_touch;    // 32-bit words the request reads

  // load data, one line a cycle, in any order, always accepted
  logic                   rsp_valid;
  logic [LOAD_TAG_W-1:0]  rsp_tag;
  logic [LINE_BITS-1:0]   rsp_data;
  logic                   rsp_error;

  // store writes, performed in order
  logic                   st_valid;
  logic                   st_ready;
  logic [LINE_ADDR_W-1:0] st_line;
  logic [LINE_BITS-1:0]   st_data;
  logic [LINE_BYTES-1:0]  st_strb;

  // write responses, one per store write, in order
  logic                   ack_valid;
  logic                   ack_error;

  // invalidated or failed lines not yet dropped, so the unit is not idle
  logic                   drop_pending;

  modport vlsu(
      output ld_valid,
      output ld_line,
      output ld_tag,
      output ld_indexed,
      output ld_touch,
      input ld_ready,
      input rsp_valid,
      input rsp_tag,
      input rsp_data,
      input rsp_error,
      output st_valid,
      output st_line,
      output st_data,
      output st_strb,
      input st_ready,
      input ack_valid,
      input ack_error,
      input drop_pending
  );
  modport lbuf(
      input ld_valid,
      input ld_line,
      input ld_tag,
      input ld_indexed,
      input ld_touch,
      output ld_ready,
      output rsp_valid,
      output rsp_tag,
      output rsp_data,
      output rsp_error,
      input st_valid,
      input st_line,
      input st_data,
      input st_strb,
      output st_ready,
      output ack_valid,
      output ack_error,
      output drop_pending
  );

endinterface
