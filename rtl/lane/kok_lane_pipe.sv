// One integer pipe of a lane, reading, executing and writing one beat per cycle.
module kok_lane_pipe
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst,

    // The rounding mode is carried for the fixed-point ops, which this pipe
    // does not execute yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_cmd_t              cmd,           // R stage
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [FRAG_W-1:0] mask_fragment, // v0 bits of the micro-op in X0

    // source reads in R, data in X
    output logic [1:0] src_rd_valid,
    output logic [PREG_W-1:0] src_rd_preg[2],
    output logic src_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] src_data[2],

    // old destination read in X, data in W
    output logic old_rd_valid,
    output logic [PREG_W-1:0] old_rd_preg,
    output logic old_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] old_data,

    // destination write in W
    output logic                      wr_valid,
    output logic [        PREG_W-1:0] wr_preg,
    output logic                      wr_beat,
    output logic [LANE_BEAT_BITS-1:0] wr_data
);

  localparam int unsigned LANE_BYTE_BASE = LANE * LANE_REG_BYTES;
  localparam int unsigned FRAG_INDEX_W = $clog2(FRAG_W);

  // Register byte index of byte i of this lane's beat.
  function automatic logic [VL_W-1:0] reg_byte(logic beat, int unsigned i);
    return VL_W'(LANE_BYTE_BASE + i) + (beat ? VL_W'(LANE_BYTES) : '0);
  endfunction

  // R STAGE
  logic [LANE_BYTES-1:0] r_body;
  logic [LANE_BEAT_BITS-1:0] r_scalar;

  assign src_rd_valid = {cmd.valid && cmd.src2_valid, cmd.valid && cmd.src1_valid};
  assign src_rd_preg[0] = cmd.psrc1;
  assign src_rd_preg[1] = cmd.psrc2;
  assign src_rd_beat = cmd.beat;

  // Elements below vstart or at vl and above keep their old bytes.
  always_comb begin
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      logic [VL_W-1:0] element;
      element   = cmd.elem_base + (reg_byte(cmd.beat, i) >> cmd.sew);
      r_body[i] = element >= cmd.vstart && element < cmd.vl;
    end
  end

  always_comb begin
    unique case (cmd.sew)
      SEW_8:   r_scalar = {8{cmd.scalar[7:0]}};
      SEW_16:  r_scalar = {4{cmd.scalar[15:0]}};
      SEW_32:  r_scalar = {2{cmd.scalar[31:0]}};
      default: r_scalar = cmd.scalar;
    endcase
  end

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
  logic [PREG_W-1:0] x_pdst;
  logic [FRAG_W-1:0] fragment_hold;
  logic [FRAG_W-1:0] x_fragment;
  logic [LANE_BYTES-1:0] x_select;
  logic [LANE_BYTES-1:0] x_active;
  logic [LANE_BEAT_BITS-1:0] x_a;
  logic [LANE_BEAT_BITS-1:0] x_result;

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
    x_pdst <= cmd.pdst;
  end

  // The cross-lane unit presents the fragment only while the micro-op is in
  // X0, so it is kept for the second beat.
  always_ff @(posedge clk) begin
    if (x_valid && !x_beat) fragment_hold <= mask_fragment;
  end

  assign x_fragment = x_beat ? fragment_hold : mask_fragment;

  always_comb begin
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      x_select[i] = x_fragment[FRAG_INDEX_W'(reg_byte(x_beat, i)>>x_sew)];
      x_active[i] = x_body[i] && (!x_mask_valid || x_op == OP_MERGE || x_select[i]);
    end
  end

  assign x_a = x_use_scalar ? x_scalar : src_data[0];

  kok_lane_alu u_alu (
      .op    (x_op),
      .sew   (x_sew),
      .a     (x_a),
      .b     (src_data[1]),
      .select(x_select),
      .result(x_result)
  );

  assign old_rd_valid = x_valid && x_old_valid;
  assign old_rd_preg  = x_pold;
  assign old_rd_beat  = x_beat;

  // W STAGE
  logic w_valid;
  logic w_beat;
  logic w_old_valid;
  logic [LANE_BYTES-1:0] w_active;
  logic [PREG_W-1:0] w_pdst;
  logic [LANE_BEAT_BITS-1:0] w_result;

  always_ff @(posedge clk) begin
    if (rst) w_valid <= 1'b0;
    else w_valid <= x_valid;
    w_beat <= x_beat;
    w_old_valid <= x_old_valid;
    w_active <= x_active;
    w_pdst <= x_pdst;
    w_result <= x_result;
  end

  always_comb begin
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      wr_data[8*i+:8] = w_active[i] ? w_result[8*i+:8] : w_old_valid ? old_data[8*i+:8] : 8'h00;
    end
  end

  assign wr_valid = w_valid;
  assign wr_preg  = w_pdst;
  assign wr_beat  = w_beat;

endmodule
