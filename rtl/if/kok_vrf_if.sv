// Register file port of the load-store unit.
interface kok_vrf_if;

  import kok_pkg::*;

  // read, data VRF_READ_LATENCY cycles after acceptance
  logic                  rd_valid;
  logic                  rd_ready;
  logic [PREG_W-1:0]     rd_preg;
  logic                  rd_beat;
  logic                  rd_data_valid;
  logic [DLEN-1:0]       rd_data;

  // write, lands in the bank the cycle after acceptance
  logic                  wr_valid;
  logic                  wr_ready;
  logic [PREG_W-1:0]     wr_preg;
  logic                  wr_beat;
  logic [DLEN-1:0]       wr_data;
  logic [DLEN_BYTES-1:0] wr_strb;

  // register complete, no write to it follows
  logic                  done_valid;
  logic [PREG_W-1:0]     done_preg;

  modport vlsu(
      output rd_valid,
      output rd_preg,
      output rd_beat,
      input rd_ready,
      input rd_data_valid,
      input rd_data,
      output wr_valid,
      output wr_preg,
      output wr_beat,
      output wr_data,
      output wr_strb,
      input wr_ready,
      output done_valid,
      output done_preg
  );
  modport vrf(
      input rd_valid,
      input rd_preg,
      input rd_beat,
      output rd_ready,
      output rd_data_valid,
      output rd_data,
      input wr_valid,
      input wr_preg,
      input wr_beat,
      input wr_data,
      input wr_strb,
      output wr_ready,
      input done_valid,
      input done_preg
  );

endinterface
