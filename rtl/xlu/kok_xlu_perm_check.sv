// Beat count and result ownership assertions of the permutation engine.
module kok_xlu_perm_check
  import kok_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input logic            flush,
    input logic            cmd_valid,
    input logic            cmd_ready,
    input uop_t            cmd_uop,
    input logic            in_valid,
    input logic            in_ready,
    input logic            out_valid,
    input logic            out_ready,
    input logic            out_beat
);

  localparam int unsigned COUNT_W = 6;

  // Beats of one micro-op, from the stream table of the cross-lane unit
  function automatic logic [COUNT_W-1:0] expected_beats(uop_t uop);
    int unsigned beats = 2 + 2 * uop.group_count;
    if (uop.mask_valid && uop.op != OP_COMPRESS) beats += 2;
    if ((uop.op == OP_RGATHER && !uop.use_scalar) || uop.op == OP_COMPRESS) beats += 2;
    if (uop.op == OP_RGATHEREI16) beats += (uop.sew == SEW_8 && !uop.lmul[2]) ? 4 : 2;
    return COUNT_W'(beats);
  endfunction

  logic [COUNT_W-1:0] taken;
  logic [COUNT_W-1:0] expected;
  logic [1:0] pending;  // accepted micro-ops without their second result beat

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      taken <= '0;
      expected <= expected_beats(cmd_uop);
    end else if (in_valid && in_ready) begin
      taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) pending <= '0;
    else pending <= pending + 2'(cmd_valid && cmd_ready) - 2'(out_valid && out_ready && out_beat);
  end

  a_permitted_op :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid |-> cmd_uop.op inside {OP_RGATHER, OP_RGATHEREI16, OP_SLIDEUP, OP_SLIDEDOWN,
                                       OP_SLIDE1UP, OP_SLIDE1DOWN, OP_COMPRESS});

  a_group_count :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid |-> cmd_uop.group_count != '0 && 32'(cmd_uop.group_count) <= MAX_UOPS);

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

endmodule

bind kok_xlu_perm kok_xlu_perm_check u_perm_check (
    .clk      (clk),
    .rst      (rst),
    .flush    (flush),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_uop  (cmd_uop),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_beat (out_beat)
);
