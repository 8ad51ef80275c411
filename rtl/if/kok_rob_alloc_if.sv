// Renamed micro-ops entering the reorder buffer.
interface kok_rob_alloc_if;

  import kok_pkg::*;

  logic                     valid;  // always finds room, rename holds a credit
  logic  [   ROB_IDX_W-1:0] rob_idx;  // tail entry
  logic  [ROB_CREDIT_W-1:0] credit;  // entries freed last cycle
  ruop_t                    ruop;

  modport rename(output valid, output ruop, input rob_idx, input credit);
  modport rob(input valid, input ruop, output rob_idx, output credit);

endinterface
