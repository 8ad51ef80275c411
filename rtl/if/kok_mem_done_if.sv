// Translation and fault reports from the load-store unit to the reorder buffer.
interface kok_mem_done_if;

  import kok_pkg::*;

  logic      valid;
  mem_done_t done;

  modport vlsu(output valid, output done);
  modport rob(input valid, input done);

endinterface
