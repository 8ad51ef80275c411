// Decoded micro-ops from the sequencer to rename.
interface kok_uop_if;

  import kok_pkg::*;

  logic valid;
  logic ready;
  uop_t uop;

  modport source(output valid, output uop, input ready);
  modport sink(input valid, input uop, output ready);

endinterface
