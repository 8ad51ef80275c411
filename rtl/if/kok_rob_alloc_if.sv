// Renamed micro-ops entering the reorder buffer.
interface kok_rob_alloc_if;

  import kok_pkg::*;

  logic                 valid;
  logic                 ready;    // never depends on valid
  logic [ROB_IDX_W-1:0] rob_idx;  // entry the next micro-op takes
  ruop_t                ruop;

  modport rename(output valid, output ruop, input ready, input rob_idx);
  modport rob(input valid, input ruop, output ready, output rob_idx);

endinterface
