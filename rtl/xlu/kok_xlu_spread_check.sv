// Timing assertions of the spread stage against the integer pipe commands.
module kok_xlu_spread_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    /* verilator lint_off UNUSEDSIGNAL */
    input spread_cmd_t                    spread_cmd,
    input pipe_cmd_t                      pipe_cmd       [INT_PIPES],
    input pipe_cmd_t                      mac_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [SPREAD_PIPES-1:0] operand_a_valid,
    input logic        [SPREAD_PIPES-1:0] operand_b_valid
);

  pipe_cmd_t cmds[SPREAD_PIPES];
  logic [SPREAD_PIPES-1:0] read_for;  // narrow read for the pipe's next first read
  logic [SPREAD_PIPES-1:0] early_for;  // early vs1 read, two cycles ahead
  logic [SPREAD_PIPES-1:0] spread_start;  // first read of a spread micro-op
  logic [SPREAD_PIPES-1:0] a_in_r;
  logic [SPREAD_PIPES-1:0] b_in_r;

  // A property that samples the previous cycle is off in the first cycle
  // after a reset, because that sample was taken before the reset edge
  // cleared anything.
  logic reset_before;

  always_ff @(posedge clk) reset_before <= rst;

  assign cmds[PIPE_ALU] = pipe_cmd[PIPE_ALU];
  assign cmds[PIPE_FXP] = pipe_cmd[PIPE_FXP];
  assign cmds[PIPE_MAC] = mac_cmd;

  always_comb begin
    for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
      read_for[p] = spread_cmd.valid && spread_cmd.pipe == 2'(p) && !spread_cmd.a_early;
      early_for[p] = spread_cmd.valid && spread_cmd.pipe == 2'(p) && spread_cmd.a_early;
      a_in_r[p] = cmds[p].valid && spread_a_op(cmds[p].op, cmds[p].use_scalar);
      b_in_r[p] = cmds[p].valid && spread_b_op(cmds[p].op);
      spread_start[p] = (a_in_r[p] || b_in_r[p]) && !cmds[p].beat;
    end
  end

  for (genvar p = 0; p < SPREAD_PIPES; p++) begin : g_pipe
    // Every narrow read comes exactly one cycle before the pipe's first
    // read, or two cycles for an early vs1 read.
    a_read_leads_pipe :
    assert property (@(posedge clk) disable iff (rst) read_for[p] |=> spread_start[p]);

    a_early_leads_pipe :
    assert property (@(posedge clk) disable iff (rst) early_for[p] |=> !spread_start[p] ##1
        spread_start[p]);

    a_pipe_follows_read :
    assert property (@(posedge clk) disable iff (rst || reset_before) spread_start[p] |-> $past(
        read_for[p]
    ));

    // A spread operand is never also read from the banks by the pipe.
    a_no_bank_read_a :
    assert property (@(posedge clk) disable iff (rst) a_in_r[p] |-> !cmds[p].src1_valid);

    a_no_bank_read_b :
    assert property (@(posedge clk) disable iff (rst) b_in_r[p] |-> !cmds[p].src2_valid);

    // Each operand is offered exactly while the micro-op's beats are in X
    // or M1, which is when the lanes select it.
    a_operand_a_in_x :
    assert property (@(posedge clk) disable iff (rst || reset_before) operand_a_valid[p] == $past(
        a_in_r[p]
    ));

    a_operand_b_in_x :
    assert property (@(posedge clk) disable iff (rst || reset_before) operand_b_valid[p] == $past(
        b_in_r[p]
    ));
  end

  a_legal_shape :
  assert property (@(posedge clk) disable iff (rst)
      spread_cmd.valid |-> (spread_cmd.a_valid || spread_cmd.b_valid)
      && spread_cmd.factor_log != 2'd0 && 2'(spread_cmd.sew) >= spread_cmd.factor_log);

  a_early_alone :
  assert property (@(posedge clk) disable iff (rst)
      spread_cmd.valid && spread_cmd.a_early |-> spread_cmd.a_valid && !spread_cmd.b_valid);

endmodule

bind kok_xlu_spread kok_xlu_spread_check u_spread_check (
    .clk            (clk),
    .rst            (rst),
    .spread_cmd     (lanes.spread_cmd),
    .pipe_cmd       (lanes.pipe_cmd),
    .mac_cmd        (lanes.mac_cmd),
    .operand_a_valid(hold_valid & hold_has_a),
    .operand_b_valid(hold_valid & hold_has_b)
);
