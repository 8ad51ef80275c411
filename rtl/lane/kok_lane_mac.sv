// Three-stage multiply-accumulate unit of one lane beat, built from 16x16 partial products.
module kok_lane_mac
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    // M1
    input logic                       valid,
    input op_e                        op,
    input sew_e                       sew,
    input vxrm_e                      vxrm,
    input logic  [LANE_BEAT_BITS-1:0] a,      // vs1 or scalar
    input logic  [LANE_BEAT_BITS-1:0] b,      // vs2, or old vd for vmadd and vnmsub

    // M2
    input logic [LANE_BEAT_BITS-1:0] addend,  // old vd, or vs2 for vmadd and vnmsub

    // M3
    output logic [  LANE_BEAT_BITS-1:0] result,
    output logic [LANE_BEAT_BITS/8-1:0] saturated  // every byte of a saturated element
);

  localparam int unsigned BITS = LANE_BEAT_BITS;
  localparam int unsigned BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned BYTE_W = $clog2(BYTES);
  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNKS = BITS / CHUNK;
  localparam int unsigned UNITS = CHUNKS * CHUNKS;
  localparam int unsigned FACTOR_W = CHUNK + 1;  // chunk with its sign
  localparam int unsigned PRODUCT_W = 2 * FACTOR_W;
  localparam int unsigned SPACE = 2 * BITS;  // product space, element e of width W at 2We
  localparam int unsigned TERMS = UNITS + 2;  // partial products, addend, constant

  typedef logic [BITS-1:0] beat_t;
  typedef logic [SPACE-1:0] space_t;
  typedef logic [BYTES-1:0] bytes_t;

  typedef enum logic [1:0] {
    TAKE_LOW,
    TAKE_HIGH,
    TAKE_SMUL
  } take_e;

  // HELPERS
  function automatic beat_t extend(beat_t x, sew_e width, logic sign);
    beat_t extended;
    for (int unsigned i = 0; i < BYTES; i++) begin
      int unsigned element_bytes;
      int unsigned offset;
      int unsigned source_top;
      element_bytes = 1 << width;
      offset = i & (element_bytes - 1);
      source_top = (i & ~(element_bytes - 1)) + element_bytes / 2 - 1;
      if (offset < element_bytes / 2) extended[8*i+:8] = x[8*i+:8];
      else extended[8*i+:8] = {8{sign && x[8*(source_top%BYTES)+7]}};
    end
    return extended;
  endfunction

  // At SEW 8 a multiplier takes one byte element: the diagonal multipliers
  // the even elements and their neighbours the odd ones.
  function automatic int byte_element(int unsigned i, int unsigned j);
    if (j == i) return 2 * i;
    if (j == (i ^ 1)) return 2 * i + 1;
    return -1;
  endfunction

  // A multiplier is built only where some SEW reads its product: inside a
  // 32-bit element, or in the low 64 bits of the product at SEW 64, which
  // is all that vmul and the widening ops keep there.
  function automatic logic unit_needed(int unsigned i, int unsigned j);
    return (CHUNK * i) / 32 == (CHUNK * j) / 32 || CHUNK * (i + j) < BITS;
  endfunction

  function automatic int unsigned needed_units();
    int unsigned count = 0;
    for (int unsigned i = 0; i < CHUNKS; i++) begin
      for (int unsigned j = 0; j < CHUNKS; j++) count += int'(unit_needed(i, j));
    end
    return count;
  endfunction

  // Terms per product field, for the negation constant.
  function automatic int unsigned field_terms(sew_e width);
    unique case (width)
      SEW_8, SEW_16: return 1;
      SEW_32: return 4;
      default: return needed_units();
    endcase
  endfunction

  function automatic space_t csa_sum(space_t x, space_t y, space_t z);
    return x ^ y ^ z;
  endfunction

  function automatic space_t csa_carry(space_t x, space_t y, space_t z, space_t starts);
    return ((x & y) | (x & z) | (y & z)) << 1 & ~starts;
  endfunction

  function automatic int unsigned level_terms(int unsigned level);
    int unsigned terms = TERMS;
    for (int unsigned l = 0; l < level; l++) terms = 2 * (terms / 3) + terms % 3;
    return terms;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 0;
    while (level_terms(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // M1 DECODE
  // The work width is 2*SEW for widening ops, whose narrow sources are
  // extended in place, so they multiply like vmul at the wider SEW.
  logic  a_signed;
  logic  b_signed;
  logic  widening;
  logic  accumulate;
  logic  negate;
  take_e take;
  sew_e  work_sew;

  always_comb begin
    a_signed = 1'b0;
    b_signed = 1'b0;
    widening = 1'b0;
    negate = 1'b0;
    take = TAKE_LOW;
    accumulate = op inside {OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB, OP_WMACCU, OP_WMACC,
                            OP_WMACCSU, OP_WMACCUS};
    unique case (op)
      OP_MULH: {a_signed, b_signed, take} = {2'b11, TAKE_HIGH};
      OP_MULHU: take = TAKE_HIGH;
      OP_MULHSU: {b_signed, take} = {1'b1, TAKE_HIGH};
      OP_NMSAC, OP_NMSUB: negate = 1'b1;
      OP_WMUL, OP_WMACC: {a_signed, b_signed, widening} = 3'b111;
      OP_WMULU, OP_WMACCU: widening = 1'b1;
      OP_WMULSU, OP_WMACCUS: {b_signed, widening} = 2'b11;
      OP_WMACCSU: {a_signed, widening} = 2'b11;
      OP_SMUL: {a_signed, b_signed, take} = {2'b11, TAKE_SMUL};
      default: ;
    endcase
    work_sew = widening && sew != SEW_64 ? sew_e'(sew + 2'd1) : sew;
  end

  // M1 MULTIPLIERS
  beat_t a_work;
  beat_t b_work;
  logic [PRODUCT_W-1:0] product[UNITS];
  bytes_t both_minimum;

  assign a_work = widening ? extend(a, work_sew, a_signed) : a;
  assign b_work = widening ? extend(b, work_sew, b_signed) : b;

  for (genvar i = 0; i < CHUNKS; i++) begin : g_row
    for (genvar j = 0; j < CHUNKS; j++) begin : g_unit
      localparam int ELEMENT8 = byte_element(i, j);

      if (unit_needed(i, j)) begin : g_multiplier
        logic [FACTOR_W-1:0] factor_a;
        logic [FACTOR_W-1:0] factor_b;

        always_comb begin
          logic top_a;
          logic top_b;
          top_a = (((i + 1) * CHUNK) & ((8 << work_sew) - 1)) == 0;
          top_b = (((j + 1) * CHUNK) & ((8 << work_sew) - 1)) == 0;
          factor_a = {a_signed && top_a && a_work[CHUNK*i+CHUNK-1], a_work[CHUNK*i+:CHUNK]};
          factor_b = {b_signed && top_b && b_work[CHUNK*j+CHUNK-1], b_work[CHUNK*j+:CHUNK]};
          if (work_sew == SEW_8) begin
            if (ELEMENT8 >= 0) begin
              factor_a = FACTOR_W'($signed({a_signed && a[8*ELEMENT8+7], a[8*ELEMENT8+:8]}));
              factor_b = FACTOR_W'($signed({b_signed && b[8*ELEMENT8+7], b[8*ELEMENT8+:8]}));
            end else begin
              factor_a = '0;
              factor_b = '0;
            end
          end
        end

        assign product[CHUNKS*i+j] = PRODUCT_W'($signed(factor_a) * $signed(factor_b));
      end else begin : g_absent
        assign product[CHUNKS*i+j] = '0;
      end
    end
  end

  // vsmul overflows only for the most negative value squared.
  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic [BYTE_W-1:0] top;
      logic a_minimum;
      logic b_minimum;
      top = BYTE_W'(i) | BYTE_W'((1 << sew) - 1);
      a_minimum = 1'b1;
      b_minimum = 1'b1;
      for (int unsigned j = 0; j < BYTES; j++) begin
        if ((BYTE_W'(j) | BYTE_W'((1 << sew) - 1)) == top) begin
          a_minimum &= a[8*j+:8] == (BYTE_W'(j) == top ? 8'h80 : 8'h00);
          b_minimum &= b[8*j+:8] == (BYTE_W'(j) == top ? 8'h80 : 8'h00);
        end
      end
      both_minimum[i] = take == TAKE_SMUL && a_minimum && b_minimum;
    end
  end

  // M1 TO M2
  logic m2_valid;
  logic [PRODUCT_W-1:0] m2_product[UNITS];
  sew_e m2_work_sew;
  vxrm_e m2_vxrm;
  take_e m2_take;
  logic m2_accumulate;
  logic m2_negate;
  bytes_t m2_saturate;

  always_ff @(posedge clk) begin
    if (rst) m2_valid <= 1'b0;
    else m2_valid <= valid;
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      m2_product <= product;
      m2_work_sew <= work_sew;
      m2_vxrm <= vxrm;
      m2_take <= take;
      m2_accumulate <= accumulate;
      m2_negate <= negate;
      m2_saturate <= both_minimum;
    end
  end

  // M2 PLACEMENT
  // Each partial product goes to its weight inside the field of its
  // element, sign-extended to the top of the field, and inverted there for
  // a subtracted product.
  space_t term[TERMS];
  space_t field_start;
  int unsigned field_bits;

  assign field_bits = 16 << m2_work_sew;

  always_comb begin
    for (int unsigned p = 0; p < SPACE; p++) field_start[p] = (p & (field_bits - 1)) == 0;
  end

  for (genvar i = 0; i < CHUNKS; i++) begin : g_place_row
    for (genvar j = 0; j < CHUNKS; j++) begin : g_place
      localparam int ELEMENT8 = byte_element(i, j);
      localparam int unsigned OFFSET = CHUNK * (i + j);

      always_comb begin
        logic [1:0] element_shift;  // log2 of chunks per element
        logic enabled;
        int unsigned field_low;
        int unsigned field_high;
        element_shift = m2_work_sew == SEW_8 ? 2'd0 : 2'(m2_work_sew - 2'd1);
        enabled = unit_needed(i, j) && (i >> element_shift) == (j >> element_shift);
        field_low = (i >> element_shift) * field_bits;
        field_high = field_low + field_bits;
        term[CHUNKS*i+j] = '0;
        if (m2_work_sew == SEW_8) begin
          if (ELEMENT8 >= 0) begin
            term[CHUNKS*i+j][16*ELEMENT8+:16] = m2_product[CHUNKS*i+j][15:0] ^ {16{m2_negate}};
          end
        end else begin
          for (int unsigned p = 0; p < SPACE; p++) begin
            if (enabled && p >= field_low && p < field_high) begin
              if (int'(p) - int'(OFFSET) < 0) term[CHUNKS*i+j][p] = m2_negate;
              else if (int'(p) - int'(OFFSET) < PRODUCT_W) begin
                term[CHUNKS*i+j][p] = m2_product[CHUNKS*i+j][(p-OFFSET)%PRODUCT_W] ^ m2_negate;
              end else begin
                term[CHUNKS*i+j][p] = m2_product[CHUNKS*i+j][PRODUCT_W-1] ^ m2_negate;
              end
            end
          end
        end
      end
    end
  end

  // Addend element e goes to the base of field e. The constant is the
  // count of inverted terms for a subtracted product, or the rounding
  // increment below bit SEW-1 for vsmul.
  always_comb begin
    int unsigned element_bits;
    element_bits  = 8 << m2_work_sew;
    term[UNITS]   = '0;
    term[UNITS+1] = '0;
    for (int unsigned e = 0; e < BYTES; e++) begin
      if (e < BITS / element_bits) begin
        for (int unsigned k = 0; k < BITS; k++) begin
          if (m2_accumulate && k < element_bits) begin
            term[UNITS][(e*field_bits+k)%SPACE] = addend[(e*element_bits+k)%BITS];
          end
        end
        if (m2_negate) begin
          term[UNITS+1] |= space_t'(field_terms(m2_work_sew)) << (e * field_bits);
        end else if (m2_take == TAKE_SMUL && (m2_vxrm == VXRM_RNU || m2_vxrm == VXRM_RNE)) begin
          term[UNITS+1] |= space_t'(1) << (e * field_bits + element_bits - 2);
        end
      end
    end
  end

  // M2 CARRY-SAVE TREE
  // Carries that would cross into the next field are dropped at every
  // level.
  space_t tree[LEVELS+1][TERMS]  /* verilator split_var */;

  for (genvar t = 0; t < TERMS; t++) begin : g_tree_input
    assign tree[0][t] = term[t];
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = level_terms(l);
    localparam int unsigned GROUPS = IN / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign tree[l+1][2*g] = csa_sum(tree[l][3*g], tree[l][3*g+1], tree[l][3*g+2]);
      assign tree[l+1][2*g+1] = csa_carry(
          tree[l][3*g], tree[l][3*g+1], tree[l][3*g+2], field_start
      );
    end
    for (genvar r = 0; r < IN % 3; r++) begin : g_pass
      assign tree[l+1][2*GROUPS+r] = tree[l][3*GROUPS+r];
    end
    for (genvar u = level_terms(l + 1); u < TERMS; u++) begin : g_unused
      assign tree[l+1][u] = '0;
    end
  end

  // M2 TO M3
  space_t m3_sum;
  space_t m3_carry;
  sew_e   m3_work_sew;
  vxrm_e  m3_vxrm;
  take_e  m3_take;
  bytes_t m3_saturate;

  always_ff @(posedge clk) begin
    if (m2_valid) begin
      m3_sum <= tree[LEVELS][0];
      m3_carry <= tree[LEVELS][1];
      m3_work_sew <= m2_work_sew;
      m3_vxrm <= m2_vxrm;
      m3_take <= m2_take;
      m3_saturate <= m2_saturate;
    end
  end

  // M3 FINAL ADD
  // A field is at most 64 bits wide when its upper half is read, so the two
  // halves of the product space are added apart.
  space_t total;
  sew_e   field_sew;
  bytes_t no_carry;
  bytes_t unused_low_carry;
  bytes_t unused_high_carry;

  assign field_sew = m3_work_sew == SEW_64 ? SEW_64 : sew_e'(m3_work_sew + 2'd1);
  assign no_carry  = '0;

  kok_lane_adder u_low_add (
      .sew      (field_sew),
      .x        (m3_sum[BITS-1:0]),
      .y        (m3_carry[BITS-1:0]),
      .carry_in (no_carry),
      .sum      (total[BITS-1:0]),
      .carry_out(unused_low_carry)
  );

  kok_lane_adder u_high_add (
      .sew      (field_sew),
      .x        (m3_sum[SPACE-1:BITS]),
      .y        (m3_carry[SPACE-1:BITS]),
      .carry_in (no_carry),
      .sum      (total[SPACE-1:BITS]),
      .carry_out(unused_high_carry)
  );

  // M3 SELECT
  // vsmul takes bits SEW-1 and up. Round-to-even clears the low bit on an
  // exact tie, and round-to-odd sets it when any lower bit is set.
  beat_t taken[4];

  for (genvar w = 0; w < 4; w++) begin : g_take
    localparam int unsigned WIDTH = 8 << w;

    for (genvar e = 0; e < BITS / WIDTH; e++) begin : g_element
      logic [2*WIDTH-1:0] field;
      logic [WIDTH-1:0] smul;
      logic low_zero;

      assign field = total[2*WIDTH*e+:2*WIDTH];
      assign low_zero = field[WIDTH-2:0] == '0;

      always_comb begin
        smul = field[WIDTH-1+:WIDTH];
        if (m3_vxrm == VXRM_RNE && low_zero) smul[0] = 1'b0;
        if (m3_vxrm == VXRM_ROD && !low_zero) smul[0] = 1'b1;
        unique case (m3_take)
          TAKE_HIGH: taken[w][WIDTH*e+:WIDTH] = field[WIDTH+:WIDTH];
          TAKE_SMUL: taken[w][WIDTH*e+:WIDTH] = smul;
          default:   taken[w][WIDTH*e+:WIDTH] = field[WIDTH-1:0];
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic top;
      top = (BYTE_W'(i) | BYTE_W'((1 << m3_work_sew) - 1)) == BYTE_W'(i);
      if (m3_saturate[i]) result[8*i+:8] = top ? 8'h7f : 8'hff;
      else result[8*i+:8] = taken[m3_work_sew][8*i+:8];
    end
  end

  assign saturated = m3_saturate;

endmodule
