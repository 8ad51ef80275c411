// Commit, release and map restore from the reorder buffer to rename.
interface kok_commit_if;

  import kok_pkg::*;

  logic [COMMIT_WIDTH-1:0] valid;
  commit_slot_t            slot [COMMIT_WIDTH];
  logic                    restore;       // with squash, map back to the checkpoint
  logic [CKPT_W-1:0]       restore_ckpt;

  modport rob(output valid, output slot, output restore, output restore_ckpt);
  modport rename(input valid, input slot, input restore, input restore_ckpt);

endinterface
