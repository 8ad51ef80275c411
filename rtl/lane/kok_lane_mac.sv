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
  localparam int unsigned TERMS = 2 * UNITS + 2;  // product rows, addend, constant
  localparam int unsigned ROWS = FACTOR_W;  // partial products of one multiplier

  typedef logic [BITS-1:0] beat_t;
  typedef logic [SPACE-1:0] space_t;
  typedef logic [BYTES-1:0] bytes_t;
  typedef logic [PRODUCT_W-1:0] product_t;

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

  // Bits of the product space that a multiplier's rows fill at a work SEW:
  // the field of its element, or nothing where that SEW leaves it unused.
  // At SEW 8 only the low 16 bits of a product are kept.
  function automatic space_t unit_field(sew_e width, int unsigned i, int unsigned j);
    int unsigned shift;
    int unsigned bits;
    if (!unit_needed(i, j)) return '0;
    if (width == SEW_8) begin
      if (byte_element(i, j) < 0) return '0;
      return space_t'(16'hffff) << (16 * byte_element(i, j));
    end
    shift = int'(width) - 1;
    bits  = 16 << width;
    if ((i >> shift) != (j >> shift)) return '0;
    return ({SPACE{1'b1}} >> (SPACE - bits)) << ((i >> shift) * bits);
  endfunction

  function automatic int unsigned level_terms(int unsigned inputs, int unsigned level);
    int unsigned terms = inputs;
    for (int unsigned l = 0; l < level; l++) terms = 2 * (terms / 3) + terms % 3;
    return terms;
  endfunction

  function automatic int unsigned tree_levels(int unsigned inputs);
    int unsigned levels = 0;
    while (level_terms(inputs, levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned ROW_LEVELS = tree_levels(ROWS);
  localparam int unsigned LEVELS = tree_levels(TERMS);

  // Baugh-Wooley rows of a signed product. The rows sum to the product plus
  // 2^(PRODUCT_W-1), and the sum stays below 2^PRODUCT_W, so no carry is
  // lost at the top of a row.
  function automatic product_t partial_row(logic [FACTOR_W-1:0] x, logic [FACTOR_W-1:0] y,
                                           int unsigned j);
    logic [FACTOR_W-1:0] inverted;
    logic [FACTOR_W-1:0] bits;
    product_t row;
    if (j == FACTOR_W - 1) inverted = {1'b0, {(FACTOR_W - 1) {1'b1}}};
    else inverted = {1'b1, {(FACTOR_W - 1) {1'b0}}};
    bits = ({FACTOR_W{y[j]}} & x) ^ inverted;
    row  = product_t'(bits) << j;
    if (j == 0) row[FACTOR_W] = 1'b1;
    return row;
  endfunction

  function automatic product_t row_sum(product_t x, product_t y, product_t z);
    return x ^ y ^ z;
  endfunction

  function automatic product_t row_carry(product_t x, product_t y, product_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Constant term of the M2 tree. Every multiplier in a field adds
  // -2^(PRODUCT_W-1) at its weight, or 2 + 2^(PRODUCT_W-1) when both of its
  // rows are inverted for a subtracted product. vsmul adds its rounding
  // increment below bit SEW-1.
  function automatic space_t tree_constant(sew_e width, logic subtract, logic round);
    space_t constant = '0;
    int unsigned bits = 16 << width;
    int unsigned element_bits = 8 << width;
    int unsigned shift = width == SEW_8 ? 0 : int'(width) - 1;
    for (int unsigned f = 0; f < SPACE / bits; f++) begin
      space_t field;
      field = '0;
      if (width == SEW_8) begin
        if (subtract) field = space_t'(2);
      end else begin
        for (int unsigned i = 0; i < CHUNKS; i++) begin
          for (int unsigned j = 0; j < CHUNKS; j++) begin
            if (unit_needed(i, j) && (i >> shift) == f && (j >> shift) == f) begin
              int unsigned offset;
              offset = CHUNK * (i + j) - f * bits;
              if (subtract) field += space_t'(2) + (space_t'(1) << (offset + PRODUCT_W - 1));
              else field -= space_t'(1) << (offset + PRODUCT_W - 1);
            end
          end
        end
      end
      if (round) field += space_t'(1) << (element_bits - 2);
      field &= {SPACE{1'b1}} >> (SPACE - bits);
      constant |= field << (f * bits);
    end
    return constant;
  endfunction

  function automatic space_t csa_sum(space_t x, space_t y, space_t z);
    return x ^ y ^ z;
  endfunction

  function automatic space_t csa_carry(space_t x, space_t y, space_t z, space_t starts);
    return ((x & y) | (x & z) | (y & z)) << 1 & ~starts;
  endfunction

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
  // Each multiplier stops at a carry-save pair, and the M2 tree adds the
  // pairs. Leaving out the carry-propagate add lets the spread operands,
  // which arrive late in M1, reach the product registers.
  beat_t a_work;
  beat_t b_work;
  product_t product_sum[UNITS];
  product_t product_carry[UNITS];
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

        product_t row[ROW_LEVELS+1][ROWS]  /* verilator split_var */;

        for (genvar r = 0; r < ROWS; r++) begin : g_row_input
          assign row[0][r] = partial_row(factor_a, factor_b, r);
        end

        for (genvar l = 0; l < ROW_LEVELS; l++) begin : g_row_level
          localparam int unsigned IN = level_terms(ROWS, l);
          localparam int unsigned GROUPS = IN / 3;

          for (genvar g = 0; g < GROUPS; g++) begin : g_group
            assign row[l+1][2*g]   = row_sum(row[l][3*g], row[l][3*g+1], row[l][3*g+2]);
            assign row[l+1][2*g+1] = row_carry(row[l][3*g], row[l][3*g+1], row[l][3*g+2]);
          end
          for (genvar r = 0; r < IN % 3; r++) begin : g_pass
            assign row[l+1][2*GROUPS+r] = row[l][3*GROUPS+r];
          end
          for (genvar u = level_terms(ROWS, l + 1); u < ROWS; u++) begin : g_unused
            assign row[l+1][u] = '0;
          end
        end

        assign product_sum[CHUNKS*i+j]   = row[ROW_LEVELS][0];
        assign product_carry[CHUNKS*i+j] = row[ROW_LEVELS][1];
      end else begin : g_absent
        assign product_sum[CHUNKS*i+j]   = '0;
        assign product_carry[CHUNKS*i+j] = '0;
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
  product_t m2_sum[UNITS];
  product_t m2_carry[UNITS];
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
      m2_sum <= product_sum;
      m2_carry <= product_carry;
      m2_work_sew <= work_sew;
      m2_vxrm <= vxrm;
      m2_take <= take;
      m2_accumulate <= accumulate;
      m2_negate <= negate;
      m2_saturate <= both_minimum;
    end
  end

  // M2 PLACEMENT
  // Both rows of each multiplier go to its weight inside the field of its
  // element, zero-extended to the top of the field, and inverted there for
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
      localparam int unsigned UNIT = CHUNKS * i + j;
      localparam space_t FIELD[4] = '{
          unit_field(SEW_8, i, j),
          unit_field(SEW_16, i, j),
          unit_field(SEW_32, i, j),
          unit_field(SEW_64, i, j)
      };
      localparam int unsigned OFFSET[4] = '{
          byte_element(i, j) < 0 ? 0 : 16 * byte_element(i, j),
          CHUNK * (i + j),
          CHUNK * (i + j),
          CHUNK * (i + j)
      };

      space_t sum_placed  [4];
      space_t carry_placed[4];

      for (genvar w = 0; w < 4; w++) begin : g_width
        assign sum_placed[w] = ((space_t'(m2_sum[UNIT]) << OFFSET[w]) & FIELD[w])
            ^ (FIELD[w] & {SPACE{m2_negate}});
        assign carry_placed[w] = ((space_t'(m2_carry[UNIT]) << OFFSET[w]) & FIELD[w])
            ^ (FIELD[w] & {SPACE{m2_negate}});
      end

      assign term[2*UNIT]   = sum_placed[m2_work_sew];
      assign term[2*UNIT+1] = carry_placed[m2_work_sew];
    end
  end

  // Addend element e goes to the base of field e.
  always_comb begin
    int unsigned element_bits;
    element_bits  = 8 << m2_work_sew;
    term[2*UNITS] = '0;
    for (int unsigned e = 0; e < BYTES; e++) begin
      if (e < BITS / element_bits) begin
        for (int unsigned k = 0; k < BITS; k++) begin
          if (m2_accumulate && k < element_bits) begin
            term[2*UNITS][(e*field_bits+k)%SPACE] = addend[(e*element_bits+k)%BITS];
          end
        end
      end
    end
  end

  space_t plain_constant  [4];
  space_t negated_constant[4];
  space_t rounded_constant[4];

  for (genvar w = 0; w < 4; w++) begin : g_constant
    localparam space_t PLAIN = tree_constant(sew_e'(w), 1'b0, 1'b0);
    localparam space_t NEGATED = tree_constant(sew_e'(w), 1'b1, 1'b0);
    localparam space_t ROUNDED = tree_constant(sew_e'(w), 1'b0, 1'b1);

    assign plain_constant[w]   = PLAIN;
    assign negated_constant[w] = NEGATED;
    assign rounded_constant[w] = ROUNDED;
  end

  always_comb begin
    if (m2_negate) term[2*UNITS+1] = negated_constant[m2_work_sew];
    else if (m2_take == TAKE_SMUL && (m2_vxrm == VXRM_RNU || m2_vxrm == VXRM_RNE)) begin
      term[2*UNITS+1] = rounded_constant[m2_work_sew];
    end else term[2*UNITS+1] = plain_constant[m2_work_sew];
  end

  // M2 CARRY-SAVE TREE
  // Carries that would cross into the next field are dropped at every
  // level.
  space_t tree[LEVELS+1][TERMS]  /* verilator split_var */;

  for (genvar t = 0; t < TERMS; t++) begin : g_tree_input
    assign tree[0][t] = term[t];
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = level_terms(TERMS, l);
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
    for (genvar u = level_terms(TERMS, l + 1); u < TERMS; u++) begin : g_unused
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
