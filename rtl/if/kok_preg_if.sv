// Physical register activity that holds back a released register.
interface kok_preg_if;

  import kok_pkg::*;

  logic [PHYS_REGS-1:0] issue_busy;  // read or write still due from the issue side
  logic [PHYS_REGS-1:0] vlsu_busy;   // read, write or pin held by the load-store unit

  modport issue(output issue_busy);
  modport vlsu(output vlsu_busy);
  modport rename(input issue_busy, input vlsu_busy);
  modport observer(input issue_busy, input vlsu_busy);

endinterface
