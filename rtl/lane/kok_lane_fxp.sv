// Fixed-point unit of one lane beat, with the simple integer ops of the second pipe.
module kok_lane_fxp
  import kok_pkg::*;
(
    input logic clk,

    // X stage
    input logic                         valid,  // loads the stage register
    input op_e                          op,
    input sew_e                         sew,
    input vxrm_e                        vxrm,
    input logic  [  LANE_BEAT_BITS-1:0] a,      // vs1 or scalar
    input logic  [  LANE_BEAT_BITS-1:0] b,      // vs2
    input logic  [LANE_BEAT_BITS/8-1:0] select, // v0 bit of each byte's element

    // W stage
    output logic [  LANE_BEAT_BITS-1:0] result,
    output logic [LANE_BEAT_BITS/8-1:0] saturated  // every byte of a saturated element
);

  localparam int unsigned BITS = LANE_BEAT_BITS;
  localparam int unsigned BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned BYTE_W = $clog2(BYTES);
  localparam int unsigned DISTANCE_W = $clog2(BITS);

  typedef logic [BITS-1:0] beat_t;
  typedef logic [BYTES-1:0] bytes_t;

  // ELEMENT HELPERS
  function automatic logic [BYTE_W-1:0] top_byte(logic [BYTE_W-1:0] i, sew_e width);
    return i | BYTE_W'((1 << width) - 1);
  endfunction

  function automatic logic [BYTE_W-1:0] base_byte(logic [BYTE_W-1:0] i, sew_e width);
    return i & ~BYTE_W'((1 << width) - 1);
  endfunction

  // Each element's flag, formed at its top byte, on every byte of it.
  function automatic bytes_t spread_top(bytes_t flags, sew_e width);
    bytes_t spread;
    for (int unsigned i = 0; i < BYTES; i++) spread[i] = flags[top_byte(BYTE_W'(i), width)];
    return spread;
  endfunction

  function automatic bytes_t spread_base(bytes_t flags, sew_e width);
    bytes_t spread;
    for (int unsigned i = 0; i < BYTES; i++) spread[i] = flags[base_byte(BYTE_W'(i), width)];
    return spread;
  endfunction

  // OR of each element's bytes, on every byte of it.
  function automatic bytes_t element_any(bytes_t flags, sew_e width);
    bytes_t any;
    for (int unsigned i = 0; i < BYTES; i++) begin
      any[i] = 1'b0;
      for (int unsigned j = 0; j < BYTES; j++) begin
        if (base_byte(BYTE_W'(j), width) == base_byte(BYTE_W'(i), width)) any[i] |= flags[j];
      end
    end
    return any;
  endfunction

  // Element e of each 2*SEW slot keeps its low SEW bits and moves to slot e
  // of SEW bits.
  function automatic beat_t pack_low(beat_t x, sew_e width);
    beat_t packed_value;
    packed_value = '0;
    for (int unsigned slot = 0; slot < BYTES / 2; slot++) begin
      int unsigned source;
      source = 2 * base_byte(BYTE_W'(slot), width) + (slot & ((1 << width) - 1));
      packed_value[8*slot+:8] = x[8*(source%BYTES)+:8];
    end
    return packed_value;
  endfunction

  function automatic bytes_t pack_flags(bytes_t flags, sew_e width);
    bytes_t packed_flags;
    packed_flags = '0;
    for (int unsigned slot = 0; slot < BYTES / 2; slot++) begin
      int unsigned source;
      source = 2 * base_byte(BYTE_W'(slot), width) + (slot & ((1 << width) - 1));
      packed_flags[slot] = flags[source%BYTES];
    end
    return packed_flags;
  endfunction

  // Each element shifted right by one, for the averaging adds.
  function automatic beat_t halve(beat_t x, sew_e width, logic sign);
    beat_t halved;
    for (int unsigned j = 0; j < BITS; j++) begin
      logic top;
      top = (j | ((8 << width) - 1)) == j;
      halved[j] = top ? sign && x[j] : x[(j+1)%BITS];
    end
    return halved;
  endfunction

  // OPERATION GROUPS
  logic average;
  logic saturate_add;
  logic signed_op;
  logic subtract;
  logic rounding_shift;
  logic narrowing;
  sew_e work_sew;

  always_comb begin
    average = 1'b0;
    saturate_add = 1'b0;
    signed_op = 1'b0;
    subtract = 1'b0;
    rounding_shift = 1'b0;
    narrowing = 1'b0;
    unique case (op)
      OP_AADDU: average = 1'b1;
      OP_AADD: {average, signed_op} = 2'b11;
      OP_ASUBU: {average, subtract} = 2'b11;
      OP_ASUB: {average, signed_op, subtract} = 3'b111;
      OP_SADDU: saturate_add = 1'b1;
      OP_SADD: {saturate_add, signed_op} = 2'b11;
      OP_SSUBU: {saturate_add, subtract} = 2'b11;
      OP_SSUB: {saturate_add, signed_op, subtract} = 3'b111;
      OP_SSRL: rounding_shift = 1'b1;
      OP_SSRA: {rounding_shift, signed_op} = 2'b11;
      OP_NCLIPU: {rounding_shift, narrowing} = 2'b11;
      OP_NCLIP: {rounding_shift, narrowing, signed_op} = 3'b111;
      OP_SUB, OP_MINU, OP_MIN, OP_MAXU, OP_MAX: subtract = 1'b1;
      default: ;
    endcase
    work_sew = narrowing && sew != SEW_64 ? sew_e'(sew + 2'd1) : sew;
  end

  // ADDER
  // The averaging ops add the operands halved, with the carry out of their
  // low bits as carry in. The rounding bit, formed from the same low bits,
  // is added in W.
  beat_t  half_a;
  beat_t  half_b;
  bytes_t low_carry;
  bytes_t average_round;
  beat_t  adder_x;
  beat_t  adder_y;
  bytes_t adder_carry_in;
  beat_t  sum;
  bytes_t carry_out;

  always_comb begin
    half_a = halve(a, sew, signed_op);
    half_b = halve(b, sew, signed_op);
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic b0;
      logic a0;
      logic v1;
      b0 = b[8*i];
      a0 = a[8*i];
      low_carry[i] = subtract ? b0 || !a0 : b0 && a0;
      v1 = b[8*i+1] ^ (a[8*i+1] ^ subtract) ^ low_carry[i];
      unique case (vxrm)
        VXRM_RNU: average_round[i] = b0 ^ a0;
        VXRM_RNE: average_round[i] = (b0 ^ a0) && v1;
        VXRM_RDN: average_round[i] = 1'b0;
        default:  average_round[i] = (b0 ^ a0) && !v1;
      endcase
    end
  end

  always_comb begin
    adder_x = b;
    adder_y = subtract ? ~a : a;
    adder_carry_in = subtract ? '1 : '0;
    if (op == OP_RSUB) begin
      adder_x = a;
      adder_y = ~b;
      adder_carry_in = '1;
    end else if (average) begin
      adder_x = half_b;
      adder_y = subtract ? ~half_a : half_a;
      adder_carry_in = low_carry;
    end
  end

  kok_lane_adder u_adder (
      .sew      (sew),
      .x        (adder_x),
      .y        (adder_y),
      .carry_in (adder_carry_in),
      .sum      (sum),
      .carry_out(carry_out)
  );

  // SHIFTER
  beat_t shifted;

  kok_lane_shifter u_shifter (
      .sew       (work_sew),
      .value     (b),
      .amount    (a),
      .left      (op == OP_SLL),
      .arithmetic(op == OP_SRA || (rounding_shift && signed_op)),
      .result    (shifted)
  );

  // SHIFT ROUNDING
  // The rounding bit of a shift by d needs bit d-1 of the source, the OR of
  // the bits below it, and bit d, which is the low bit of the result.
  bytes_t round_byte;
  bytes_t sticky_byte;
  bytes_t round_any;
  bytes_t sticky_any;
  bytes_t shift_round;

  always_comb begin
    logic [DISTANCE_W-1:0] position_mask;
    position_mask = DISTANCE_W'((8 << work_sew) - 1);
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic [DISTANCE_W:0] distance;
      distance = {1'b0, a[8*base_byte(BYTE_W'(i), work_sew)+:DISTANCE_W] & position_mask};
      round_byte[i] = 1'b0;
      sticky_byte[i] = 1'b0;
      for (int unsigned k = 0; k < 8; k++) begin
        logic [DISTANCE_W:0] above;  // bit position within the element, plus one
        above = {1'b0, DISTANCE_W'(8 * i + k) & position_mask} + 1'b1;
        if (above == distance) round_byte[i] |= b[8*i+k];
        if (above < distance) sticky_byte[i] |= b[8*i+k];
      end
    end
    round_any  = element_any(round_byte, work_sew);
    sticky_any = element_any(sticky_byte, work_sew);
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic lsb;
      lsb = shifted[8*base_byte(BYTE_W'(i), work_sew)];
      unique case (vxrm)
        VXRM_RNU: shift_round[i] = round_any[i];
        VXRM_RNE: shift_round[i] = round_any[i] && (sticky_any[i] || lsb);
        VXRM_RDN: shift_round[i] = 1'b0;
        default:  shift_round[i] = !lsb && (round_any[i] || sticky_any[i]);
      endcase
    end
  end

  // SATURATION
  // Flags are formed per element at work width, on every byte of it, and
  // packed with the result for the narrowing clips. A clip saturates when
  // the shifted value is out of range already, or sits at the top of the
  // range and rounds up.
  bytes_t overflow;  // at the top byte of each element
  bytes_t clip_high_zero[3];
  bytes_t clip_high_ones[3];
  bytes_t clip_low_ones[3];
  bytes_t saturate_work;
  bytes_t negative_work;
  bytes_t saturate_x;
  bytes_t negative_x;
  beat_t saturation_value;

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic x_sign;
      logic y_sign;
      x_sign = b[8*i+7];
      y_sign = a[8*i+7] ^ subtract;
      if (signed_op) overflow[i] = x_sign == y_sign && sum[8*i+7] != x_sign;
      else overflow[i] = carry_out[i] ^ subtract;
    end
  end

  // For a signed clip, bits SEW-1 and up of the 2*SEW element must be all
  // zero or all one. For an unsigned clip, bits SEW and up must be zero.
  for (genvar w = 0; w < 3; w++) begin : g_clip
    localparam int unsigned WIDTH = 8 << w;
    localparam int unsigned ELEMENT_BYTES = 2 * WIDTH / 8;

    for (genvar e = 0; e < BYTES / ELEMENT_BYTES; e++) begin : g_element
      logic [2*WIDTH-1:0] value;
      logic high_zero;
      logic high_ones;
      logic low_ones;

      assign value = shifted[2*WIDTH*e+:2*WIDTH];
      assign high_zero = signed_op ? value[2*WIDTH-1:WIDTH-1] == '0 : value[2*WIDTH-1:WIDTH] == '0;
      assign high_ones = signed_op && value[2*WIDTH-1:WIDTH-1] == '1;
      assign low_ones = signed_op ? value[WIDTH-2:0] == '1 : value[WIDTH-1:0] == '1;
      assign clip_high_zero[w][ELEMENT_BYTES*e+:ELEMENT_BYTES] = {ELEMENT_BYTES{high_zero}};
      assign clip_high_ones[w][ELEMENT_BYTES*e+:ELEMENT_BYTES] = {ELEMENT_BYTES{high_ones}};
      assign clip_low_ones[w][ELEMENT_BYTES*e+:ELEMENT_BYTES] = {ELEMENT_BYTES{low_ones}};
    end
  end

  bytes_t clip_fits;
  bytes_t clip_at_top;

  always_comb begin
    logic [1:0] w;
    w = sew == SEW_64 ? 2'd0 : sew;
    for (int unsigned i = 0; i < BYTES; i++) begin
      negative_work[i] = b[8*top_byte(BYTE_W'(i), work_sew)+7];
    end
    clip_fits   = clip_high_zero[w] | clip_high_ones[w];
    clip_at_top = clip_high_zero[w] & clip_low_ones[w];
    if (saturate_add) saturate_work = spread_top(overflow, sew);
    else if (narrowing) saturate_work = ~clip_fits | (clip_at_top & shift_round);
    else saturate_work = '0;
    saturate_x = narrowing ? pack_flags(saturate_work, sew) : saturate_work;
    negative_x = narrowing ? pack_flags(negative_work, sew) : negative_work;
    for (int unsigned i = 0; i < BYTES; i++) begin
      if (op == OP_SSUBU) saturation_value[8*i+:8] = 8'h00;
      else if (!signed_op) saturation_value[8*i+:8] = 8'hff;
      else if (top_byte(BYTE_W'(i), sew) == BYTE_W'(i)) begin
        saturation_value[8*i+:8] = {negative_x[i], {7{!negative_x[i]}}};
      end else begin
        saturation_value[8*i+:8] = {8{!negative_x[i]}};
      end
    end
  end

  // X RESULT
  bytes_t below;  // b < a, unsigned, at the top byte of each element
  bytes_t less;  // b < a, signed
  bytes_t pick_b;
  beat_t  value_x;
  bytes_t increment_x;

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      below[i] = !carry_out[i];
      less[i]  = (b[8*i+7] != a[8*i+7]) ? b[8*i+7] : sum[8*i+7];
    end
    unique case (op)
      OP_MINU:  pick_b = spread_top(below, sew);
      OP_MIN:   pick_b = spread_top(less, sew);
      OP_MAXU:  pick_b = ~spread_top(below, sew);
      OP_MAX:   pick_b = ~spread_top(less, sew);
      OP_MERGE: pick_b = ~select;
      default:  pick_b = '0;
    endcase
  end

  always_comb begin
    increment_x = '0;
    unique case (op)
      OP_AND: value_x = b & a;
      OP_OR: value_x = b | a;
      OP_XOR: value_x = b ^ a;
      OP_SLL, OP_SRL, OP_SRA, OP_SSRL, OP_SSRA, OP_NCLIPU, OP_NCLIP: value_x = shifted;
      OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_MERGE: begin
        for (int unsigned i = 0; i < BYTES; i++) begin
          value_x[8*i+:8] = pick_b[i] ? b[8*i+:8] : a[8*i+:8];
        end
      end
      OP_MV: value_x = a;
      OP_MVNR: value_x = b;
      default: value_x = sum;
    endcase
    if (average) increment_x = average_round;
    else if (rounding_shift) increment_x = shift_round;
  end

  // STAGE REGISTER
  beat_t  w_value;
  bytes_t w_increment;
  sew_e   w_sew;
  sew_e   w_work_sew;
  logic   w_narrowing;
  bytes_t w_saturate;
  beat_t  w_saturation_value;

  always_ff @(posedge clk) begin
    if (valid) begin
      w_value <= value_x;
      w_increment <= increment_x;
      w_sew <= sew;
      w_work_sew <= work_sew;
      w_narrowing <= narrowing;
      w_saturate <= saturate_x;
      w_saturation_value <= saturation_value;
    end
  end

  // W STAGE
  beat_t  incremented;
  beat_t  rounded;
  bytes_t unused_carry;

  kok_lane_adder u_increment (
      .sew      (w_work_sew),
      .x        (w_value),
      .y        ('0),
      .carry_in (w_increment),
      .sum      (incremented),
      .carry_out(unused_carry)
  );

  assign rounded = w_narrowing ? pack_low(incremented, w_sew) : incremented;

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      result[8*i+:8] = w_saturate[i] ? w_saturation_value[8*i+:8] : rounded[8*i+:8];
    end
  end

  assign saturated = w_saturate;

endmodule
