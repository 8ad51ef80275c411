// Squash, trap and idle signals shared by every unit.
interface kok_ctrl_if;

  import kok_pkg::*;

  logic       squash;       // drop every uncommitted micro-op
  logic       trap_hold;    // a trap is being taken, accept no instruction
  logic       trap_taken;   // trap response accepted by the core
  logic [1:0] commit_mem;   // memory micro-ops committed this cycle, in order
  logic [COMMIT_WIDTH-1:0] commit_valid;  // micro-ops leaving the reorder buffer
  logic [ROB_IDX_W-1:0] commit_rob_idx[COMMIT_WIDTH];
  logic       init_done;    // register file zeroed after reset
  logic       seq_idle;
  logic       vlsu_idle;    // no store undrained, no load read outstanding

  modport rob(
      output squash,
      output trap_hold,
      output trap_taken,
      output commit_mem,
      output commit_valid,
      output commit_rob_idx,
      input init_done,
      input seq_idle,
      input vlsu_idle
  );
  modport seq(input squash, input trap_hold, input trap_taken, input init_done, output seq_idle);
  modport rename(input squash, input init_done);
  modport issue(input squash, input commit_valid, input commit_rob_idx, output init_done);
  modport vlsu(
      input squash,
      input commit_mem,
      input commit_valid,
      input commit_rob_idx,
      output vlsu_idle
  );
  modport observer(
      input squash,
      input trap_hold,
      input trap_taken,
      input commit_mem,
      input commit_valid,
      input commit_rob_idx,
      input init_done,
      input seq_idle,
      input vlsu_idle
  );

endinterface
