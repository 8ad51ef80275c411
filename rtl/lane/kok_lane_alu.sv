// Integer ALU of one lane beat at every SEW, with one adder and one shifter.
module kok_lane_alu
  import kok_pkg::*;
(
    input  op_e                         op,
    input  sew_e                        sew,
    input  logic [  LANE_BEAT_BITS-1:0] a,         // vs1 or scalar
    input  logic [  LANE_BEAT_BITS-1:0] b,         // vs2
    input  logic [LANE_BEAT_BITS/8-1:0] select,    // v0 bit of each byte's element
    input  logic                        masked,    // vm = 0, select is the carry or borrow in
    output logic [  LANE_BEAT_BITS-1:0] result,
    output logic [LANE_BEAT_BITS/8-1:0] mask_bits  // one per element, in element order
);

  localparam int unsigned ALU_BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned BYTE_W = $clog2(ALU_BYTES);

  // ELEMENT HELPERS
  function automatic logic [BYTE_W-1:0] top_byte(logic [BYTE_W-1:0] i, sew_e width);
    return i | BYTE_W'((1 << width) - 1);
  endfunction

  // Each element of width takes the low bits of its own lower part, of
  // width minus shrink, and extends them.
  function automatic logic [LANE_BEAT_BITS-1:0] extend(logic [LANE_BEAT_BITS-1:0] x, sew_e width,
                                                       int unsigned shrink, logic sign);
    logic [LANE_BEAT_BITS-1:0] extended;
    for (int unsigned i = 0; i < ALU_BYTES; i++) begin
      int unsigned element_bytes;
      int unsigned source_bytes;
      int unsigned offset;
      int unsigned source_top;
      element_bytes = 1 << width;
      source_bytes = element_bytes >> shrink;
      offset = i & (element_bytes - 1);
      source_top = (i & ~(element_bytes - 1)) + source_bytes - 1;
      if (offset < source_bytes) extended[8*i+:8] = x[8*i+:8];
      else extended[8*i+:8] = {8{sign && x[8*(source_top%ALU_BYTES)+7]}};
    end
    return extended;
  endfunction

  // Element e of each 2*SEW slot keeps its low SEW bits and moves to slot e
  // of SEW bits, so the results fill the low half of the beat.
  function automatic logic [LANE_BEAT_BITS-1:0] pack_low(logic [LANE_BEAT_BITS-1:0] x, sew_e width);
    logic [LANE_BEAT_BITS-1:0] packed_value;
    packed_value = '0;
    for (int unsigned i = 0; i < ALU_BYTES / 2; i++) begin
      int unsigned element_bytes;
      int unsigned source;
      element_bytes = 1 << width;
      source = 2 * (i & ~(element_bytes - 1)) + (i & (element_bytes - 1));
      packed_value[8*i+:8] = x[8*(source%ALU_BYTES)+:8];
    end
    return packed_value;
  endfunction

  // OPERATION GROUPS
  logic widening;
  logic widening_b;  // vs2 is narrow as well
  logic signed_widening;
  logic narrowing;
  logic subtract;
  logic reverse_subtract;
  logic carry_op;
  logic borrow_op;
  sew_e work_sew;

  always_comb begin
    widening = 1'b0;
    widening_b = 1'b0;
    signed_widening = 1'b0;
    narrowing = 1'b0;
    subtract = 1'b0;
    reverse_subtract = 1'b0;
    carry_op = 1'b0;
    borrow_op = 1'b0;
    unique case (op)
      OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB: begin
        widening   = 1'b1;
        widening_b = 1'b1;
      end
      OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W: widening = 1'b1;
      OP_NSRL, OP_NSRA: narrowing = 1'b1;
      OP_ADC, OP_MADC: carry_op = 1'b1;
      OP_SBC, OP_MSBC: borrow_op = 1'b1;
      OP_RSUB: reverse_subtract = 1'b1;
      default: ;
    endcase
    unique case (op)
      OP_WADD, OP_WSUB, OP_WADD_W, OP_WSUB_W: signed_widening = 1'b1;
      default: ;
    endcase
    unique case (op)
      OP_SUB, OP_WSUBU, OP_WSUB, OP_WSUBU_W, OP_WSUB_W,
      OP_MINU, OP_MIN, OP_MAXU, OP_MAX,
      OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT:
      subtract = 1'b1;
      default: ;
    endcase
    work_sew = (widening || narrowing) && sew != SEW_64 ? sew_e'(sew + 2'd1) : sew;
  end

  // OPERANDS
  logic [LANE_BEAT_BITS-1:0] operand_a;
  logic [LANE_BEAT_BITS-1:0] operand_b;

  assign operand_a = widening ? extend(a, work_sew, 1, signed_widening) : a;
  assign operand_b = widening_b ? extend(b, work_sew, 1, signed_widening) : b;

  // ADDER
  // Compares and min/max take b - a from the same adder as subtract.
  logic [LANE_BEAT_BITS-1:0] adder_x;
  logic [LANE_BEAT_BITS-1:0] adder_y;
  logic [ALU_BYTES-1:0] adder_carry_in;
  logic [LANE_BEAT_BITS-1:0] sum;
  logic [ALU_BYTES-1:0] carry_out;

  always_comb begin
    adder_x = operand_b;
    adder_y = operand_a;
    adder_carry_in = '0;
    if (reverse_subtract) begin
      adder_x = operand_a;
      adder_y = ~operand_b;
      adder_carry_in = '1;
    end else if (subtract) begin
      adder_y = ~operand_a;
      adder_carry_in = '1;
    end else if (carry_op) begin
      adder_carry_in = masked ? select : '0;
    end else if (borrow_op) begin
      adder_y = ~operand_a;
      adder_carry_in = masked ? ~select : '1;
    end
  end

  // The carry ops take their carry from v0, which reaches X late.
  kok_lane_adder #(
      .LATE_CARRY(1'b1)
  ) u_adder (
      .sew      (work_sew),
      .x        (adder_x),
      .y        (adder_y),
      .carry_in (adder_carry_in),
      .sum      (sum),
      .carry_out(carry_out)
  );

  // SHIFTER
  logic [LANE_BEAT_BITS-1:0] shifted;

  kok_lane_shifter u_shifter (
      .sew       (work_sew),
      .value     (operand_b),
      .amount    (operand_a),
      .left      (op == OP_SLL),
      .arithmetic(op == OP_SRA || op == OP_NSRA),
      .result    (shifted)
  );

  // ELEMENT FLAGS
  // Each flag is formed at the top byte of its element.
  logic [ALU_BYTES-1:0] byte_equal;
  logic [ALU_BYTES-1:0] equal;
  logic [ALU_BYTES-1:0] below;  // b < a, unsigned
  logic [ALU_BYTES-1:0] less;  // b < a, signed
  logic [ALU_BYTES-1:0] flag;
  logic [ALU_BYTES-1:0] b_first;  // b below a for min and max, on every byte

  always_comb begin
    for (int unsigned i = 0; i < ALU_BYTES; i++) begin
      byte_equal[i] = a[8*i+:8] == b[8*i+:8];
    end
    for (int unsigned i = 0; i < ALU_BYTES; i++) begin
      equal[i] = 1'b1;
      for (int unsigned j = 0; j < ALU_BYTES; j++) begin
        if ((j | ((1 << sew) - 1)) == (i | ((1 << sew) - 1))) equal[i] &= byte_equal[j];
      end
      below[i] = !carry_out[i];
      less[i]  = (b[8*i+7] != a[8*i+7]) ? b[8*i+7] : sum[8*i+7];
      unique case (op)
        OP_MSEQ:  flag[i] = equal[i];
        OP_MSNE:  flag[i] = !equal[i];
        OP_MSLTU: flag[i] = below[i];
        OP_MSLT:  flag[i] = less[i];
        OP_MSLEU: flag[i] = below[i] || equal[i];
        OP_MSLE:  flag[i] = less[i] || equal[i];
        OP_MSGTU: flag[i] = !below[i] && !equal[i];
        OP_MSGT:  flag[i] = !less[i] && !equal[i];
        OP_MADC:  flag[i] = carry_out[i];
        OP_MSBC:  flag[i] = !carry_out[i];
        default:  flag[i] = below[i];
      endcase
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < ALU_BYTES; i++) begin
      logic [BYTE_W-1:0] top;
      top = top_byte(BYTE_W'(i), sew);
      b_first[i] = op == OP_MIN || op == OP_MAX ? less[top] : below[top];
    end
  end

  always_comb begin
    mask_bits = '0;
    for (int unsigned e = 0; e < ALU_BYTES; e++) begin
      if (e < (ALU_BYTES >> sew)) mask_bits[e] = flag[((e+1)<<sew)-1];
    end
  end

  // RESULT
  always_comb begin
    unique case (op)
      OP_ADD, OP_SUB, OP_RSUB, OP_ADC, OP_SBC,
      OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W:
      result = sum;
      OP_AND, OP_MAND: result = b & a;
      OP_OR, OP_MOR: result = b | a;
      OP_XOR, OP_MXOR: result = b ^ a;
      OP_MNAND: result = ~(b & a);
      OP_MANDN: result = b & ~a;
      OP_MNOR: result = ~(b | a);
      OP_MORN: result = b | ~a;
      OP_MXNOR: result = ~(b ^ a);
      OP_SLL, OP_SRL, OP_SRA: result = shifted;
      OP_NSRL, OP_NSRA: result = pack_low(shifted, sew);
      OP_ZEXT2: result = extend(b, sew, 1, 1'b0);
      OP_ZEXT4: result = extend(b, sew, 2, 1'b0);
      OP_ZEXT8: result = extend(b, sew, 3, 1'b0);
      OP_SEXT2: result = extend(b, sew, 1, 1'b1);
      OP_SEXT4: result = extend(b, sew, 2, 1'b1);
      OP_SEXT8: result = extend(b, sew, 3, 1'b1);
      OP_MINU, OP_MIN: begin
        for (int unsigned i = 0; i < ALU_BYTES; i++) begin
          result[8*i+:8] = b_first[i] ? b[8*i+:8] : a[8*i+:8];
        end
      end
      OP_MAXU, OP_MAX: begin
        for (int unsigned i = 0; i < ALU_BYTES; i++) begin
          result[8*i+:8] = b_first[i] ? a[8*i+:8] : b[8*i+:8];
        end
      end
      OP_MERGE: begin
        for (int unsigned i = 0; i < ALU_BYTES; i++) begin
          result[8*i+:8] = select[i] ? a[8*i+:8] : b[8*i+:8];
        end
      end
      OP_MV, OP_MV_S_X: result = a;
      OP_MVNR: result = b;
      default: result = '0;
    endcase
  end

endmodule
