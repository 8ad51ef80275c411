// Renamed micro-ops entering the issue queues.
interface kok_issue_in_if;

  import kok_pkg::*;

  logic              valid;
  logic [QUEUES-1:0] queue_ready;  // never depends on valid
  ruop_t             ruop;

  modport rename(output valid, output ruop, input queue_ready);
  modport issue(input valid, input ruop, output queue_ready);

endinterface
