// Handshake assertions of one valid/ready channel of a cross-lane engine.
module kok_xlu_stream_check #(
    parameter int unsigned WIDTH        = 1,
    parameter bit          ENGINE_READY = 1'b0,  // the engine drives ready
    parameter bit          ENGINE_VALID = 1'b0,  // the engine drives valid
    parameter bit          NEVER_WAITS  = 1'b0   // a transfer is never offered against a low ready
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // RESET
  if (ENGINE_READY) begin : g_ready_quiet
    a_no_ready_in_reset :
    assert property (@(posedge clk) rst |-> !ready);
  end

  if (ENGINE_VALID) begin : g_valid_quiet
    a_no_valid_in_reset :
    assert property (@(posedge clk) rst |-> !valid);
  end

  // TRANSFER
  a_held :
  assert property (@(posedge clk) disable iff (rst || flush)
      valid && !ready |=> valid && $stable(
      payload
  ));

  // A beat offered to an engine outside its input phases would be lost.
  if (NEVER_WAITS) begin : g_never_waits
    a_taken :
    assert property (@(posedge clk) disable iff (rst || flush) valid |-> ready);
  end

endmodule

// COMMAND, OPERAND AND RESULT CHANNELS OF EVERY ENGINE
bind kok_xlu_perm kok_xlu_stream_check #(
    .WIDTH       ($bits(uop_t)),
    .ENGINE_READY(1'b1)
) u_cmd_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (cmd_valid),
    .ready  (cmd_ready),
    .payload(cmd_uop)
);

bind kok_xlu_perm kok_xlu_stream_check #(
    .WIDTH       (DLEN),
    .ENGINE_READY(1'b1),
    .NEVER_WAITS (1'b1)
) u_in_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (in_valid),
    .ready  (in_ready),
    .payload(in_data)
);

bind kok_xlu_perm kok_xlu_stream_check #(
    .WIDTH       (DLEN + 1),
    .ENGINE_VALID(1'b1)
) u_out_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload({out_beat, out_data})
);

bind kok_xlu_reduce kok_xlu_stream_check #(
    .WIDTH       ($bits(uop_t)),
    .ENGINE_READY(1'b1)
) u_cmd_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (cmd_valid),
    .ready  (cmd_ready),
    .payload(cmd_uop)
);

bind kok_xlu_reduce kok_xlu_stream_check #(
    .WIDTH       (DLEN),
    .ENGINE_READY(1'b1),
    .NEVER_WAITS (1'b1)
) u_in_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (in_valid),
    .ready  (in_ready),
    .payload(in_data)
);

bind kok_xlu_reduce kok_xlu_stream_check #(
    .WIDTH       (DLEN + 1),
    .ENGINE_VALID(1'b1)
) u_out_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload({out_beat, out_data})
);

bind kok_xlu_maskops kok_xlu_stream_check #(
    .WIDTH       ($bits(uop_t) + ROB_IDX_W),
    .ENGINE_READY(1'b1)
) u_cmd_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (cmd_valid),
    .ready  (cmd_ready),
    .payload({cmd_uop, cmd_rob_idx})
);

bind kok_xlu_maskops kok_xlu_stream_check #(
    .WIDTH       (DLEN),
    .ENGINE_READY(1'b1),
    .NEVER_WAITS (1'b1)
) u_in_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (in_valid),
    .ready  (in_ready),
    .payload(in_data)
);

bind kok_xlu_maskops kok_xlu_stream_check #(
    .WIDTH       (DLEN + 1),
    .ENGINE_VALID(1'b1)
) u_out_stream_check (
    .clk    (clk),
    .rst    (rst),
    .flush  (flush),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload({out_beat, out_data})
);
