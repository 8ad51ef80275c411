// Memory micro-ops in program order from the issue unit to the load-store unit.
interface kok_mem_uop_if;

  import kok_pkg::*;

  logic                 valid;
  logic                 ready;
  ruop_t                ruop;
  logic [PHYS_REGS-1:0] written;  // producer has written the register

  modport issue(output valid, output ruop, output written, input ready);
  modport vlsu(input valid, input ruop, input written, output ready);

endinterface
