// Handshake and micro-op sequence assertions for the sequencer.
module kok_sequencer_check
  import kok_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   dispatch_ready,
    input logic                   queue_push,
    input logic [$clog2(2+1)-1:0] queue_count,
    input logic                   uop_valid,
    input logic                   uop_ready,
    input uop_t                   uop,
    input logic                   squash,
    input logic                   trap_hold,
    input logic                   trap_taken,
    input logic                   init_done,
    input logic                   seq_idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  logic                 accepted;
  logic                 inside_insn;  // accepted micro-ops, last one not yet seen
  logic [UOP_IDX_W-1:0] next_index;
  logic                 after_illegal;

  assign accepted = uop_valid && uop_ready;

  always_ff @(posedge clk) begin
    if (rst || squash) begin
      inside_insn   <= 1'b0;
      next_index    <= '0;
      after_illegal <= 1'b0;
    end else begin
      if (accepted) begin
        inside_insn <= !uop.last;
        next_index  <= uop.index + 1'b1;
      end
      if (trap_taken) after_illegal <= 1'b0;
      else if (accepted && uop.illegal) after_illegal <= 1'b1;
    end
  end

  // DISPATCH PORT
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !dispatch_ready);

  a_ready_needs_init :
  assert property (!init_done |-> !dispatch_ready);

  a_ready_low_in_trap_hold :
  assert property (trap_hold |-> !dispatch_ready);

  a_push_needs_ready :
  assert property (queue_push |-> dispatch_ready);

  a_ready_low_after_illegal :
  assert property (after_illegal |-> !dispatch_ready);

  // MICRO-OP HANDSHAKE
  a_valid_held :
  assert property (uop_valid && !uop_ready |=> squash || uop_valid);

  a_payload_stable :
  assert property (uop_valid && !uop_ready ##1 !squash |-> $stable(uop));

  a_nothing_in_squash :
  assert property (squash |-> !uop_valid);

  a_idle_means_empty :
  assert property (seq_idle |-> !uop_valid && queue_count == '0);

  // MICRO-OP SEQUENCE
  a_first_starts :
  assert property (accepted && !inside_insn |-> uop.first && uop.index == '0);

  a_index_follows :
  assert property (accepted && inside_insn |-> !uop.first && uop.index == next_index);

  a_illegal_alone :
  assert property (accepted && uop.illegal |-> uop.first && uop.last && uop.unit == UNIT_NONE);

  a_nothing_after_illegal :
  assert property (after_illegal |-> !uop_valid);

  a_chain_not_last :
  assert property (accepted && uop.dst_chain |-> !uop.last);

  // SOURCE GROUPS AND STORE RANGES
  int unsigned range_parts;  // element parts of a segment store micro-op

  always_comb begin
    range_parts = 0;
    if (uop.vl > uop.elem_base)
      range_parts = (int'(uop.vl) - int'(uop.elem_base)) * (int'(uop.fields) + 1);
    if (uop.dst_eew != SEW_8) range_parts = 2 * range_parts;
  end

  a_group_inside :
  assert property (accepted && uop.group_valid |->
      uop.group_count != '0 && int'(uop.group_count) <= MAX_UOPS
      && int'(uop.group_base) + int'(uop.group_count) <= ARCH_REGS);

  a_store_range_fits :
  assert property (accepted && uop.store && uop.fields != '0 |-> range_parts <= STORE_QUEUE / 2);

endmodule

bind kok_sequencer kok_sequencer_check u_sequencer_check (
    .clk           (clk),
    .rst           (rst),
    .dispatch_ready(dispatch_ready),
    .queue_push    (queue_push),
    .queue_count   (queue_count),
    .uop_valid     (uop_out.valid),
    .uop_ready     (uop_out.ready),
    .uop           (uop_out.uop),
    .squash        (ctrl.squash),
    .trap_hold     (ctrl.trap_hold),
    .trap_taken    (ctrl.trap_taken),
    .init_done     (ctrl.init_done),
    .seq_idle      (ctrl.seq_idle)
);
