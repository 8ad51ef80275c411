// Divide pipe of a lane around the iterative divider, one micro-op at a time.
module kok_lane_div_pipe
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [LANE_W-1:0] lane_index,

    // The rounding mode is not used by division.
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_cmd_t              cmd,            // R stage
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [FRAG_W-1:0] mask_fragment,  // v0 bits of the micro-op in X of beat 0
    input logic                   write,          // result beat write, posted by the issue unit
    input logic                   write_beat,

    // source reads in R, data in X
    output logic [1:0] src_rd_valid,
    output logic [PREG_W-1:0] src_rd_preg[2],
    output logic src_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] src_data[2],

    // old destination read in X, data one cycle later
    output logic old_rd_valid,
    output logic [PREG_W-1:0] old_rd_preg,
    output logic old_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] old_data,

    output logic                      wr_valid,
    output logic [        PREG_W-1:0] wr_preg,
    output logic                      wr_beat,
    output logic [LANE_BEAT_BITS-1:0] wr_data
);

  // R STAGE
  logic [LANE_BYTES-1:0] r_body;
  logic [LANE_BEAT_BITS-1:0] r_scalar;

  assign src_rd_valid = {cmd.valid && cmd.src2_valid, cmd.valid && cmd.src1_valid};
  assign src_rd_preg[0] = cmd.psrc1;
  assign src_rd_preg[1] = cmd.psrc2;
  assign src_rd_beat = cmd.beat;

  assign r_body = body_bytes(lane_index, cmd);
  assign r_scalar = replicate_scalar(cmd.sew, cmd.scalar);

  // X STAGE
  logic x_valid;
  logic x_beat;
  op_e x_op;
  sew_e x_sew;
  logic x_use_scalar;
  logic x_mask_valid;
  logic x_old_valid;
  logic [LANE_BEAT_BITS-1:0] x_scalar;
  logic [LANE_BYTES-1:0] x_body;
  logic [PREG_W-1:0] x_pold;
  logic [FRAG_W-1:0] fragment_hold;
  logic [FRAG_W-1:0] x_fragment;
  logic [LANE_BEAT_BITS-1:0] x_a;

  always_ff @(posedge clk) begin
    if (rst) x_valid <= 1'b0;
    else x_valid <= cmd.valid;
    x_beat <= cmd.beat;
    x_op <= cmd.op;
    x_sew <= cmd.sew;
    x_use_scalar <= cmd.use_scalar;
    x_mask_valid <= cmd.mask_valid;
    x_old_valid <= cmd.old_valid;
    x_scalar <= r_scalar;
    x_body <= r_body;
    x_pold <= cmd.pold;
  end

  always_ff @(posedge clk) begin
    if (x_valid && !x_beat) fragment_hold <= mask_fragment;
  end

  assign x_fragment = x_beat ? fragment_hold : mask_fragment;
  assign x_a = x_use_scalar ? x_scalar : src_data[0];

  assign old_rd_valid = x_valid && x_old_valid;
  assign old_rd_preg = x_pold;
  assign old_rd_beat = x_beat;

  // OPERAND AND MERGE HOLD
  // Beat 1 waits in the hold registers until beat 0 is done. The old
  // destination and the active bytes of both beats wait for the write.
  logic [LANE_BEAT_BITS-1:0] hold_a;
  logic [LANE_BEAT_BITS-1:0] hold_b;
  op_e hold_op;
  sew_e hold_sew;
  logic hold_old_valid;
  logic [PREG_W-1:0] hold_pdst;
  logic [BEATS-1:0][LANE_BYTES-1:0] hold_active;
  logic [BEATS-1:0][LANE_BEAT_BITS-1:0] hold_old;
  logic [BEATS-1:0][LANE_BEAT_BITS-1:0] hold_result;
  logic old_pending;
  logic old_pending_beat;
  logic second_pending;  // beat 1 waits for the divider

  always_ff @(posedge clk) begin
    if (x_valid) begin
      hold_active[x_beat] <=
          active_bytes(lane_index, x_beat, x_sew, x_body, x_mask_valid, x_fragment);
    end
    if (x_valid && x_beat) begin
      hold_a <= x_a;
      hold_b <= src_data[1];
    end
    if (x_valid && !x_beat) begin
      hold_op <= x_op;
      hold_sew <= x_sew;
      hold_old_valid <= x_old_valid;
    end
    if (old_pending) hold_old[old_pending_beat] <= old_data;
  end

  always_ff @(posedge clk) begin
    if (cmd.valid && !cmd.beat) hold_pdst <= cmd.pdst;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      old_pending <= 1'b0;
      old_pending_beat <= 1'b0;
    end else begin
      old_pending <= x_valid && x_old_valid;
      old_pending_beat <= x_beat;
    end
  end

  // DIVIDER
  logic div_start;
  logic div_busy;
  logic div_done;
  logic [LANE_BEAT_BITS-1:0] div_result;
  logic done_beat;

  assign div_start = (x_valid && !x_beat) || (second_pending && div_done);

  always_ff @(posedge clk) begin
    if (rst) begin
      second_pending <= 1'b0;
      done_beat <= 1'b0;
    end else begin
      if (x_valid && !x_beat) second_pending <= 1'b1;
      else if (div_done) second_pending <= 1'b0;
      if (div_done) done_beat <= !done_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (div_done) hold_result[done_beat] <= div_result;
  end

  kok_lane_div u_div (
      .clk   (clk),
      .rst   (rst),
      .start (div_start),
      .flush (1'b0),
      .op    (x_valid ? x_op : hold_op),
      .sew   (x_valid ? x_sew : hold_sew),
      .a     (x_valid ? x_a : hold_a),
      .b     (x_valid ? src_data[1] : hold_b),
      .busy  (div_busy),
      .done  (div_done),
      .result(div_result)
  );

  // WRITE
  assign wr_data = merge_old(
      byte_bits(
          hold_active[write_beat]
      ),
      hold_result[write_beat],
      hold_old_valid,
      hold_old[write_beat]
  );

  assign wr_valid = write;
  assign wr_preg = hold_pdst;
  assign wr_beat = write_beat;

  // The issue unit starts a divide only when the previous one has written,
  // so busy is only observed by the checker.
  logic unused_busy;
  assign unused_busy = div_busy;

endmodule
