// Multiply-accumulate pipe of a lane, I R M1 M2 M3 W, one beat per cycle.
module kok_lane_mac_pipe
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [LANE_W-1:0] lane_index,

    input pipe_cmd_t              cmd,           // R stage
    input logic      [FRAG_W-1:0] mask_fragment, // v0 bits of the micro-op in M1 of beat 0

    // multiplicand reads in R, data in M1
    output logic [1:0] src_rd_valid,
    output logic [PREG_W-1:0] src_rd_preg[2],
    output logic src_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] src_data[2],

    // addend read in M1, data in M2
    output logic addend_rd_valid,
    output logic [PREG_W-1:0] addend_rd_preg,
    output logic addend_rd_beat,
    input logic [LANE_BEAT_BITS-1:0] addend_data,

    // destination write in W
    output logic                      wr_valid,
    output logic [        PREG_W-1:0] wr_preg,
    output logic                      wr_beat,
    output logic [LANE_BEAT_BITS-1:0] wr_data,

    output logic saturated  // an active element of the micro-op whose last beat left W saturated
);

  // R STAGE
  logic [LANE_BYTES-1:0] r_body;
  logic [LANE_BEAT_BITS-1:0] r_scalar;
  logic r_swap;

  assign r_swap = multiplies_old(cmd.op);
  assign src_rd_valid = {
    cmd.valid && (r_swap ? cmd.old_valid : cmd.src2_valid), cmd.valid && cmd.src1_valid
  };
  assign src_rd_preg[0] = cmd.psrc1;
  assign src_rd_preg[1] = r_swap ? cmd.pold : cmd.psrc2;
  assign src_rd_beat = cmd.beat;

  assign r_body = body_bytes(lane_index, cmd);
  assign r_scalar = replicate_scalar(cmd.data_sew, cmd.scalar);

  // M1 STAGE
  logic m1_valid;
  logic m1_beat;
  op_e m1_op;
  sew_e m1_sew;
  sew_e m1_data_sew;
  vxrm_e m1_vxrm;
  logic m1_use_scalar;
  logic m1_mask_valid;
  logic m1_old_valid;
  logic m1_swap;
  logic m1_src2_valid;
  logic [LANE_BEAT_BITS-1:0] m1_scalar;
  logic [LANE_BYTES-1:0] m1_body;
  logic [PREG_W-1:0] m1_psrc2;
  logic [PREG_W-1:0] m1_pold;
  logic [PREG_W-1:0] m1_pdst;
  logic [FRAG_W-1:0] fragment_hold;
  logic [FRAG_W-1:0] m1_fragment;
  logic [LANE_BYTES-1:0] m1_active;

  always_ff @(posedge clk) begin
    if (rst) m1_valid <= 1'b0;
    else m1_valid <= cmd.valid;
    m1_beat <= cmd.beat;
    m1_op <= cmd.op;
    m1_sew <= cmd.sew;
    m1_data_sew <= cmd.data_sew;
    m1_vxrm <= cmd.vxrm;
    m1_use_scalar <= cmd.use_scalar;
    m1_mask_valid <= cmd.mask_valid;
    m1_old_valid <= cmd.old_valid;
    m1_swap <= r_swap;
    m1_src2_valid <= cmd.src2_valid;
    m1_scalar <= r_scalar;
    m1_body <= r_body;
    m1_psrc2 <= cmd.psrc2;
    m1_pold <= cmd.pold;
    m1_pdst <= cmd.pdst;
  end

  always_ff @(posedge clk) begin
    if (m1_valid && !m1_beat) fragment_hold <= mask_fragment;
  end

  assign m1_fragment = m1_beat ? fragment_hold : mask_fragment;

  assign m1_active = active_bytes(lane_index, m1_beat, m1_sew, m1_body, m1_mask_valid, m1_fragment);

  assign addend_rd_valid = m1_valid && (m1_swap ? m1_src2_valid : m1_old_valid);
  assign addend_rd_preg = m1_swap ? m1_psrc2 : m1_pold;
  assign addend_rd_beat = m1_beat;

  logic [LANE_BEAT_BITS-1:0] mac_result;
  logic [LANE_BYTES-1:0] mac_saturated;

  kok_lane_mac u_mac (
      .clk      (clk),
      .rst      (rst),
      .valid    (m1_valid),
      .op       (m1_op),
      .sew      (m1_data_sew),
      .vxrm     (m1_vxrm),
      .a        (m1_use_scalar ? m1_scalar : src_data[0]),
      .b        (src_data[1]),
      .addend   (addend_data),
      .result   (mac_result),
      .saturated(mac_saturated)
  );

  // M2 STAGE
  // The old destination for the merge is the addend, or operand b for vmadd
  // and vnmsub, and travels with the beat.
  logic m2_valid;
  logic m2_beat;
  logic m2_old_valid;
  logic m2_swap;
  logic [LANE_BYTES-1:0] m2_active;
  logic [PREG_W-1:0] m2_pdst;
  logic [LANE_BEAT_BITS-1:0] m2_b;
  logic [LANE_BEAT_BITS-1:0] m2_old;

  always_ff @(posedge clk) begin
    if (rst) m2_valid <= 1'b0;
    else m2_valid <= m1_valid;
    m2_beat <= m1_beat;
    m2_old_valid <= m1_old_valid;
    m2_swap <= m1_swap;
    m2_active <= m1_active;
    m2_pdst <= m1_pdst;
    m2_b <= src_data[1];
  end

  assign m2_old = m2_swap ? m2_b : addend_data;

  // M3 STAGE
  logic m3_valid;
  logic m3_beat;
  logic m3_old_valid;
  logic [LANE_BYTES-1:0] m3_active;
  logic [PREG_W-1:0] m3_pdst;
  logic [LANE_BEAT_BITS-1:0] m3_old;

  always_ff @(posedge clk) begin
    if (rst) m3_valid <= 1'b0;
    else m3_valid <= m2_valid;
    m3_beat <= m2_beat;
    m3_old_valid <= m2_old_valid;
    m3_active <= m2_active;
    m3_pdst <= m2_pdst;
    m3_old <= m2_old;
  end

  // W STAGE
  logic w_valid;
  logic w_beat;
  logic w_old_valid;
  logic [LANE_BYTES-1:0] w_active;
  logic [PREG_W-1:0] w_pdst;
  logic [LANE_BEAT_BITS-1:0] w_old;
  logic [LANE_BEAT_BITS-1:0] w_result;
  logic [LANE_BYTES-1:0] w_saturated;

  always_ff @(posedge clk) begin
    if (rst) w_valid <= 1'b0;
    else w_valid <= m3_valid;
    w_beat <= m3_beat;
    w_old_valid <= m3_old_valid;
    w_active <= m3_active;
    w_pdst <= m3_pdst;
    w_old <= m3_old;
    w_result <= mac_result;
    w_saturated <= mac_saturated;
  end

  assign wr_data  = merge_old(byte_bits(w_active), w_result, w_old_valid, w_old);

  assign wr_valid = w_valid;
  assign wr_preg  = w_pdst;
  assign wr_beat  = w_beat;

  // SATURATION
  kok_lane_saturation u_saturation (
      .clk      (clk),
      .rst      (rst),
      .valid    (w_valid),
      .beat     (w_beat),
      .flags    (w_saturated),
      .active   (w_active),
      .saturated(saturated)
  );

endmodule
