// Timing assertions of the spread stage against the integer pipe commands.
module kok_xlu_spread_check
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    /* verilator lint_off UNUSEDSIGNAL */
    input spread_cmd_t                 spread_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input pipe_cmd_t                   pipe_cmd     [INT_PIPES],
    input logic        [INT_PIPES-1:0] operand_valid
);

  logic [INT_PIPES-1:0] read_for;  // narrow read for the pipe
  logic [INT_PIPES-1:0] spread_start;  // first read of a spread micro-op
  logic [INT_PIPES-1:0] spread_in_r;
  logic [INT_PIPES-1:0] bank_read;

  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      read_for[p] = spread_cmd.valid && spread_cmd.pipe == 1'(p);
      spread_in_r[p] = pipe_cmd[p].valid && spread_op(pipe_cmd[p].op);
      spread_start[p] = spread_in_r[p] && !pipe_cmd[p].beat;
      bank_read[p] = pipe_cmd[p].src2_valid;
    end
  end

  for (genvar p = 0; p < INT_PIPES; p++) begin : g_pipe
    // The narrow read comes exactly one cycle before the pipe's first read.
    a_read_leads_pipe :
    assert property (@(posedge clk) disable iff (rst) read_for[p] |=> spread_start[p]);

    a_pipe_follows_read :
    assert property (@(posedge clk) disable iff (rst) spread_start[p] |-> $past(read_for[p]));

    // A spread micro-op never reads vs2 from the banks itself.
    a_no_bank_read :
    assert property (@(posedge clk) disable iff (rst) spread_in_r[p] |-> !bank_read[p]);

    // The operand is offered exactly while the micro-op's beats are in X.
    a_operand_in_x :
    assert property (@(posedge clk) disable iff (rst) operand_valid[p] == $past(spread_in_r[p]));
  end

  a_legal_shape :
  assert property (@(posedge clk) disable iff (rst)
      spread_cmd.valid |-> spread_cmd.b_valid && spread_cmd.factor_log != 2'd0
      && 2'(spread_cmd.sew) >= spread_cmd.factor_log);

endmodule

bind kok_xlu_spread kok_xlu_spread_check u_spread_check (
    .clk          (clk),
    .rst          (rst),
    .spread_cmd   (lanes.spread_cmd),
    .pipe_cmd     (lanes.pipe_cmd),
    .operand_valid(operand_valid)
);
