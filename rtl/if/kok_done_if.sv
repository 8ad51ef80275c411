// Execution completions reported to the reorder buffer.
interface kok_done_if;

  import kok_pkg::*;

  logic       valid;
  exec_done_t done;

  modport source(output valid, output done);
  modport rob(input valid, input done);

endinterface
