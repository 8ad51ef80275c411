// Beat count and result ownership assertions of the mask engine.
module kok_xlu_maskops_check
  import kok_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input logic            flush,
    input logic            cmd_valid,
    input logic            cmd_ready,
    // Only the op and the mask flag decide the beat count.
    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t            cmd_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            in_valid,
    input logic            in_ready,
    input logic            out_valid,
    input logic            out_ready,
    input logic            out_beat,
    input logic            done_valid
);

  localparam int unsigned COUNT_W = 3;

  logic [COUNT_W-1:0] taken;
  logic [COUNT_W-1:0] expected;
  logic [1:0] pending;  // register micro-ops without their second result beat
  logic scalar_pending;

  function automatic logic is_scalar(op_e op);
    return op inside {OP_CPOP, OP_FIRST};
  endfunction

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      taken <= '0;
      expected <= COUNT_W'(2 + (cmd_uop.mask_valid ? 2 : 0) + (is_scalar(cmd_uop.op) ? 0 : 2));
    end else if (in_valid && in_ready) begin
      taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pending <= '0;
      scalar_pending <= 1'b0;
    end else begin
      pending <= pending + 2'(cmd_valid && cmd_ready && !is_scalar(
          cmd_uop.op
      )) - 2'(out_valid && out_ready && out_beat);
      if (cmd_valid && cmd_ready && is_scalar(cmd_uop.op)) scalar_pending <= 1'b1;
      else if (done_valid) scalar_pending <= 1'b0;
    end
  end

  a_permitted_op :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid |-> cmd_uop.op inside {OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA});

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !done_valid);

  a_beat_count :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_ready && in_valid ##1 !in_ready |-> taken == expected);

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (rst || flush) in_ready |-> taken < expected);

  a_beat_order :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && out_ready && !out_beat |=> out_valid && out_beat);

  a_result_owned :
  assert property (@(posedge clk) disable iff (rst || flush) out_valid |-> pending != '0);

  a_at_most_two :
  assert property (@(posedge clk) disable iff (rst || flush) pending <= 2'd2);

  // Exactly one scalar per vcpop.m or vfirst.m, and none for register ops
  a_done_owned :
  assert property (@(posedge clk) disable iff (rst || flush) done_valid |-> scalar_pending);

  a_done_single :
  assert property (@(posedge clk) disable iff (rst || flush) done_valid |=> !done_valid);

endmodule

bind kok_xlu_maskops kok_xlu_maskops_check u_maskops_check (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd_uop   (cmd_uop),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_beat  (out_beat),
    .done_valid(done_valid)
);
