// One integer pipe of a lane, reading, executing and writing one beat per cycle.
module kok_lane_pipe
  import kok_pkg::*;
  import kok_exec_pkg::*;
#(
    parameter int unsigned PIPE = PIPE_ALU
) (
    input logic clk,
    input logic rst,
    input logic [LANE_W-1:0] lane_index,

    input pipe_cmd_t              cmd,           // R stage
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
    output logic [LANE_BEAT_BITS-1:0] wr_data,

    output logic saturated,  // an active element of the micro-op whose last beat left W saturated

    // mask result packing, ALU pipe only
    output logic [    LANE_BYTES-1:0] pack_value,      // compare or carry bit per element, after X
    output logic [    LANE_BYTES-1:0] pack_take,       // element active
    input  logic [        FRAG_W-1:0] fragment_value,  // packed bits, in P2 of beat 0
    input  logic [        FRAG_W-1:0] fragment_take,
    output logic                      pack_rd_valid,   // old destination read in P1
    output logic [        PREG_W-1:0] pack_rd_preg,
    output logic                      pack_rd_beat,
    input  logic [LANE_BEAT_BITS-1:0] pack_old_data,
    output logic                      pack_wr_valid,   // destination write in P2
    output logic [        PREG_W-1:0] pack_wr_preg,
    output logic                      pack_wr_beat,
    output logic [LANE_BEAT_BITS-1:0] pack_wr_data,

    // narrowing results, both beats of the last micro-op, and the destination beats packed from them
    output logic [LANE_BEAT_BITS-1:0] narrow_result,
    input  logic [LANE_BEAT_BITS-1:0] narrow_packed[BEATS]
);

  localparam int unsigned FRAG_INDEX_W = $clog2(FRAG_W);
  localparam int unsigned BEAT_BIT_W = $clog2(LANE_BEAT_BITS);
  localparam int unsigned BYTE_INDEX_W = $clog2(LANE_BYTES);

  // Bits at or above position, clamped to the beat.
  function automatic logic [LANE_BEAT_BITS-1:0] bits_from(logic signed [VL_W+1:0] position);
    if (position <= 0) return '1;
    if (position >= $signed((VL_W + 2)'(LANE_BEAT_BITS))) return '0;
    return '1 << BEAT_BIT_W'(position);
  endfunction

  localparam int unsigned FRAG_POS_W = VL_W + 2;
  localparam int unsigned NARROW_BYTES = LANE_BYTES / 2;  // results of one beat

  logic [FRAG_POS_W-1:0] lane_bit_base;
  logic                  upper_lane;  // destination half written by part 1

  assign upper_lane = 32'(lane_index) >= LANES / 2;
  assign lane_bit_base = FRAG_POS_W'(lane_index) * FRAG_POS_W'(LANE_REG_BYTES * 8);

  function automatic logic mask_logic_op(op_e op);
    return op inside {OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR};
  endfunction

  // R STAGE
  logic [LANE_BYTES-1:0] r_body;
  logic [LANE_BYTES-1:0] r_first;  // byte of element 0
  logic [LANE_BEAT_BITS-1:0] r_index;  // element index of every element, for vid
  logic [LANE_BEAT_BITS-1:0] r_bit_body;  // mask register bits in [vstart, vl)
  logic signed [VL_W+1:0] r_bit_base;
  logic [LANE_BEAT_BITS-1:0] r_scalar;

  assign src_rd_valid = {cmd.valid && cmd.src2_valid, cmd.valid && cmd.src1_valid};
  assign src_rd_preg[0] = cmd.psrc1;
  assign src_rd_preg[1] = cmd.psrc2;
  assign src_rd_beat = cmd.beat;

  // Elements below vstart or at vl and above keep their old bytes.
  assign r_body = body_bytes(lane_index, cmd);

  always_comb begin
    logic [LANE_BYTES-1:0][VL_W-1:0] element;
    element = lane_elements(lane_index, cmd.beat, cmd.sew, cmd.elem_base);
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      r_first[i] = element[i] == '0;
      r_index[8*i+:8] = 8'(element[i] >> (8 * (i & ((1 << cmd.sew) - 1))));
    end
  end

  // Mask logical ops count vstart and vl in bits of the register.
  assign r_bit_base = (VL_W + 2)'(lane_reg_byte(lane_index, cmd.beat, 0)) <<< 3;
  assign r_bit_body = bits_from(
      $signed({2'b00, cmd.vstart}) - r_bit_base
  ) & ~bits_from(
      $signed({2'b00, cmd.vl}) - r_bit_base
  );

  assign r_scalar = replicate_scalar(cmd.data_sew, cmd.scalar);

  // Destination byte of each narrowing result of the beat. Part 1 reads the
  // upper wide register, whose results fill the upper half.
  function automatic logic [VL_W-1:0] narrow_byte(logic part, logic beat, int unsigned k);
    return (part ? VL_W'(VLENB / 2) : '0) + VL_W'(lane_index) * VL_W'(NARROW_BYTES * BEATS) + VL_W'(k) +
        (beat ? VL_W'(NARROW_BYTES) : '0);
  endfunction

  logic [NARROW_BYTES-1:0] r_narrow_body;

  always_comb begin
    for (int unsigned k = 0; k < NARROW_BYTES; k++) begin
      logic [VL_W-1:0] element;
      element = cmd.elem_base + (narrow_byte(cmd.part, cmd.beat, k) >> cmd.sew);
      r_narrow_body[k] = element >= cmd.vstart && element < cmd.vl;
    end
  end

  // X STAGE
  logic x_valid;
  logic x_beat;
  op_e x_op;
  sew_e x_sew;
  sew_e x_data_sew;
  vxrm_e x_vxrm;
  logic x_use_scalar;
  logic x_mask_valid;
  logic x_old_valid;
  logic [LANE_BEAT_BITS-1:0] x_scalar;
  logic [LANE_BYTES-1:0] x_body;
  logic [LANE_BYTES-1:0] x_first;
  logic [LANE_BEAT_BITS-1:0] x_index;
  logic [LANE_BEAT_BITS-1:0] x_bit_body;
  logic [PREG_W-1:0] x_pold;
  logic [PREG_W-1:0] x_pdst;
  logic [FRAG_W-1:0] fragment_hold;
  logic [FRAG_W-1:0] x_fragment;
  logic [LANE_BYTES-1:0] x_select;
  logic [LANE_BYTES-1:0] x_active;
  logic [LANE_BEAT_BITS-1:0] x_active_bits;
  logic [LANE_BEAT_BITS-1:0] x_a;
  logic x_pack;
  logic x_narrow;
  logic x_late;
  logic x_part;
  logic [NARROW_BYTES-1:0] x_narrow_body;
  logic [NARROW_BYTES-1:0] x_narrow_active;
  logic [VL_W-1:0] x_elem_base;

  always_ff @(posedge clk) begin
    if (rst) x_valid <= 1'b0;
    else x_valid <= cmd.valid;
    x_beat <= cmd.beat;
    x_op <= cmd.op;
    x_sew <= cmd.sew;
    x_data_sew <= cmd.data_sew;
    x_vxrm <= cmd.vxrm;
    x_use_scalar <= cmd.use_scalar;
    x_mask_valid <= cmd.mask_valid;
    x_old_valid <= cmd.old_valid;
    x_scalar <= r_scalar;
    x_body <= r_body;
    x_first <= r_first;
    x_index <= r_index;
    x_bit_body <= r_bit_body;
    x_pold <= cmd.pold;
    x_pdst <= cmd.pdst;
    x_elem_base <= cmd.elem_base;
    x_part <= cmd.part;
    x_narrow_body <= r_narrow_body;
  end

  assign x_pack   = mask_result_op(x_op);
  assign x_narrow = narrowing_op(x_op);
  assign x_late   = x_pack || x_narrow;

  // The cross-lane unit presents the fragment only while the micro-op is in
  // X0, so it is kept for the second beat.
  always_ff @(posedge clk) begin
    if (x_valid && !x_beat) fragment_hold <= mask_fragment;
  end

  assign x_fragment = x_beat ? fragment_hold : mask_fragment;

  // Merge and the carry ops read v0 as an operand, so every body element is
  // written. vmv.s.x writes element 0 only.
  assign x_select   = fragment_bytes(lane_index, x_beat, x_sew, x_fragment);

  always_comb begin
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      x_active[i] = x_body[i] && (!x_mask_valid
          || x_op inside {OP_MERGE, OP_ADC, OP_SBC, OP_MADC, OP_MSBC}
          || x_select[i]) && (x_op != OP_MV_S_X || x_first[i]);
    end
  end

  assign x_active_bits = mask_logic_op(x_op) ? x_bit_body : byte_bits(x_active);

  // Saturation of a narrowing beat counts the elements its results land in,
  // which sit in another lane of the destination.
  always_comb begin
    for (int unsigned k = 0; k < NARROW_BYTES; k++) begin
      x_narrow_active[k] = x_narrow_body[k] &&
          (!x_mask_valid || x_fragment[$clog2(FRAG_W)'(narrow_byte(x_part, x_beat, k)>>x_sew)]);
    end
  end

  assign x_a = x_use_scalar ? x_scalar : src_data[0];

  // Mask and narrowing results read and write their destination two cycles
  // after W.
  assign old_rd_valid = x_valid && x_old_valid && !x_late;
  assign old_rd_preg = x_pold;
  assign old_rd_beat = x_beat;

  // W STAGE
  logic w_valid;
  logic w_beat;
  logic w_old_valid;
  logic [LANE_BEAT_BITS-1:0] w_active_bits;
  logic [LANE_BYTES-1:0] w_active;
  logic [PREG_W-1:0] w_pdst;
  logic [LANE_BEAT_BITS-1:0] w_result;
  logic [LANE_BYTES-1:0] w_saturated;
  logic w_pack;
  logic w_narrow;
  logic w_part;
  logic [LANE_BYTES-1:0] w_saturation_active;
  logic [PREG_W-1:0] w_pold;
  logic [VL_W-1:0] w_elem_base;

  always_ff @(posedge clk) begin
    if (rst) w_valid <= 1'b0;
    else w_valid <= x_valid;
    w_pack <= x_pack;
    w_narrow <= x_narrow;
    w_part <= x_part;
    w_saturation_active <= x_narrow ? LANE_BYTES'(x_narrow_active) : x_active;
    w_pold <= x_pold;
    w_elem_base <= x_elem_base;
    w_beat <= x_beat;
    w_old_valid <= x_old_valid;
    w_active_bits <= x_active_bits;
    w_active <= x_active;
    w_pdst <= x_pdst;
  end

  // DATAPATH
  if (PIPE == PIPE_ALU) begin : g_alu
    logic [LANE_BEAT_BITS-1:0] x_result;
    logic [LANE_BEAT_BITS-1:0] alu_result;

    logic [LANE_BYTES-1:0] mask_bits;

    kok_lane_alu u_alu (
        .op       (x_op),
        .sew      (x_data_sew),
        .a        (x_a),
        .b        (src_data[1]),
        .select   (x_select),
        .masked   (x_mask_valid),
        .result   (alu_result),
        .mask_bits(mask_bits)
    );

    assign x_result = x_op == OP_ID ? x_index : alu_result;

    always_ff @(posedge clk) begin
      w_result <= x_result;
    end

    // One flag per element of the beat, in element order.
    always_ff @(posedge clk) begin
      for (int unsigned e = 0; e < LANE_BYTES; e++) begin
        pack_value[e] <= x_valid && x_pack && mask_bits[e];
        pack_take[e]  <= x_valid && x_pack && (e < (LANE_BYTES >> x_sew))
            && x_active[BYTE_INDEX_W'(e << x_sew)];
      end
    end

    assign w_saturated = '0;

    // The rounding mode only matters to the fixed-point pipe.
    logic unused_vxrm;
    assign unused_vxrm = ^x_vxrm;
  end else begin : g_fxp
    kok_lane_fxp u_fxp (
        .clk      (clk),
        .valid    (x_valid),
        .op       (x_op),
        .sew      (x_data_sew),
        .vxrm     (x_vxrm),
        .a        (x_a),
        .b        (src_data[1]),
        .select   (x_select),
        .result   (w_result),
        .saturated(w_saturated)
    );

    logic unused_index;
    assign unused_index = ^x_index;
    assign pack_value = '0;
    assign pack_take = '0;
  end

  assign wr_data  = merge_old(w_active_bits, w_result, w_old_valid, old_data);

  assign wr_valid = w_valid && !w_pack && !w_narrow;
  assign wr_preg  = w_pdst;
  assign wr_beat  = w_beat;

  // NARROWING RESULT
  // The results of both beats are kept until beat 1 is in P2, where the
  // lanes of the destination half take them through the operand network.
  logic [LANE_BEAT_BITS/2-1:0] narrow_low;

  always_ff @(posedge clk) begin
    if (w_valid && w_narrow && !w_beat) narrow_low <= w_result[LANE_BEAT_BITS/2-1:0];
    if (w_valid && w_narrow && w_beat) begin
      narrow_result <= {w_result[LANE_BEAT_BITS/2-1:0], narrow_low};
    end
  end

  // MASK RESULT
  // The cross-lane unit packs the flags of every lane into the micro-op's
  // fragment, which arrives in P2 of beat 0 and is kept for beat 1. The
  // fragment's bits replace the destination bits from elem_base on.
  logic p1_valid;
  logic p1_beat;
  logic p1_old_valid;
  logic [PREG_W-1:0] p1_pold;
  logic [PREG_W-1:0] p1_pdst;
  logic [VL_W-1:0] p1_elem_base;
  logic p2_valid;
  logic p2_beat;
  logic p2_old_valid;
  logic [PREG_W-1:0] p2_pdst;
  logic [VL_W-1:0] p2_elem_base;
  logic [FRAG_W-1:0] value_hold;
  logic [FRAG_W-1:0] take_hold;
  logic [FRAG_W-1:0] p2_value;
  logic [FRAG_W-1:0] p2_take;
  logic p1_narrow;
  logic p1_part;
  logic [LANE_BYTES-1:0] p1_active;
  logic p2_narrow;
  logic p2_part;
  logic [LANE_BYTES-1:0] p2_active;
  logic [LANE_BEAT_BITS-1:0] p2_narrow_data;
  logic [LANE_BEAT_BITS-1:0] p2_fragment_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= w_valid && (w_pack || w_narrow);
      p2_valid <= p1_valid;
    end
    p1_beat <= w_beat;
    p1_old_valid <= w_old_valid;
    p1_pold <= w_pold;
    p1_pdst <= w_pdst;
    p1_elem_base <= w_elem_base;
    p1_narrow <= w_narrow;
    p1_part <= w_part;
    p1_active <= w_active;
    p2_narrow <= p1_narrow;
    p2_part <= p1_part;
    p2_active <= p1_active;
    p2_beat <= p1_beat;
    p2_old_valid <= p1_old_valid;
    p2_pdst <= p1_pdst;
    p2_elem_base <= p1_elem_base;
    if (p2_valid && !p2_beat) begin
      value_hold <= fragment_value;
      take_hold  <= fragment_take;
    end
  end

  assign p2_value = p2_beat ? value_hold : fragment_value;
  assign p2_take = p2_beat ? take_hold : fragment_take;

  assign pack_rd_valid = p1_valid && p1_old_valid;
  assign pack_rd_preg = p1_pold;
  assign pack_rd_beat = p1_beat;

  always_comb begin
    for (int unsigned i = 0; i < LANE_BEAT_BITS; i++) begin
      logic signed [FRAG_POS_W-1:0] position;
      position = $signed(lane_bit_base + FRAG_POS_W'(i + (p2_beat ? LANE_BEAT_BITS : 0))) -
          $signed(FRAG_POS_W'(p2_elem_base));
      if (position >= 0 && position < $signed(
              FRAG_POS_W'(FRAG_W)
          ) && p2_take[FRAG_INDEX_W'(position)]) begin
        p2_fragment_data[i] = p2_value[FRAG_INDEX_W'(position)];
      end else begin
        p2_fragment_data[i] = p2_old_valid && pack_old_data[i];
      end
    end
  end

  // A narrowing micro-op writes the whole register and keeps the old bytes
  // of the half that the other part fills.
  assign p2_narrow_data = merge_old(
      byte_bits(
          p2_part == upper_lane ? p2_active : '0
      ),
      narrow_packed[p2_beat],
      p2_old_valid,
      pack_old_data
  );

  assign pack_wr_data = p2_narrow ? p2_narrow_data : p2_fragment_data;

  assign pack_wr_valid = p2_valid;
  assign pack_wr_preg = p2_pdst;
  assign pack_wr_beat = p2_beat;

  // SATURATION
  kok_lane_saturation u_saturation (
      .clk      (clk),
      .rst      (rst),
      .valid    (w_valid),
      .beat     (w_beat),
      .flags    (w_saturated),
      .active   (w_saturation_active),
      .saturated(saturated)
  );

endmodule
