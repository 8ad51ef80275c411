// Renamed micro-ops entering the issue queues.
interface kok_issue_in_if;

  import kok_pkg::*;

  logic                                   valid;  // always finds room, rename holds a credit
  ruop_t                                  ruop;
  logic  [QUEUES-1:0][QUEUE_CREDIT_W-1:0] credit;  // entries that left each queue last cycle

  modport rename(output valid, output ruop, input credit);
  modport issue(input valid, input ruop, output credit);

endinterface
