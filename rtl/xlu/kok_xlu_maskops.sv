// Mask population, first-set, set-before-first family and iota.
module kok_xlu_maskops
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush,

    // Reads op, sew, vl, elem_base and mask_valid.
    input  logic                 cmd_valid,
    output logic                 cmd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  uop_t                 cmd_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ROB_IDX_W-1:0] cmd_rob_idx,

    input  logic            in_valid,
    output logic            in_ready,
    input  logic [DLEN-1:0] in_data,

    output logic            out_valid,
    input  logic            out_ready,
    output logic            out_beat,
    output logic [DLEN-1:0] out_data,

    output logic                 done_valid,
    output logic [ROB_IDX_W-1:0] done_rob_idx,
    output logic [     XLEN-1:0] done_scalar
);

  localparam int unsigned REG_BYTE_W = $clog2(VLENB);
  localparam int unsigned GRAIN_W = $clog2(VLENB / 8);
  localparam int unsigned INDEX_W = $clog2(VLEN);
  localparam int unsigned CHUNKS = VLEN / 64;
  localparam int unsigned CHUNK_COUNT_W = 7;
  localparam int unsigned COUNT_W = REG_BYTE_W + 1;
  localparam int unsigned STAGES = 3;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_MASK,
    PHASE_SOURCE,
    PHASE_OLD,
    PHASE_DRAIN,
    PHASE_COMPUTE
  } phase_e;

  typedef logic [VLENB-1:0][7:0] reg_bytes_t;
  typedef logic [INDEX_W-1:0][VLEN-1:0] patterns_t;

  // Register byte p travels in beat p[3], lane p/16, byte p mod 8.
  function automatic int unsigned beat_pos(int unsigned p);
    return (p / 16) * 8 + p % 8;
  endfunction

  // Byte of register byte p within its element. A mask, because a remainder
  // by a variable power of two synthesizes as a divider.
  function automatic logic [2:0] element_byte(int unsigned p, sew_e size);
    return 3'(p) & ~(3'b111 << size);
  endfunction

  // Thermometer of the positions below limit, which may equal VLEN
  function automatic logic [VLEN-1:0] below(logic [VL_W-1:0] limit);
    return limit[VL_W-1] ? '1 : ~({VLEN{1'b1}} << limit[VL_W-2:0]);
  endfunction

  // Pattern k marks the positions whose index has bit k set
  function automatic patterns_t index_patterns();
    patterns_t patterns;
    for (int unsigned k = 0; k < INDEX_W; k++) begin
      for (int unsigned i = 0; i < VLEN; i++) patterns[k][i] = i[k];
    end
    return patterns;
  endfunction

  localparam patterns_t INDEX_PATTERN = index_patterns();

  // Adder tree over the 64 bits of one chunk
  function automatic logic [CHUNK_COUNT_W-1:0] popcount64(logic [63:0] bits);
    logic [63:0][CHUNK_COUNT_W-1:0] count;
    for (int unsigned i = 0; i < 64; i++) count[i] = CHUNK_COUNT_W'(bits[i]);
    for (int unsigned d = 1; d < 64; d = d * 2) begin
      for (int unsigned i = 0; i + d < 64; i += 2 * d) count[i] = count[i] + count[i+d];
    end
    return count[0];
  endfunction

  // MICRO-OP
  phase_e phase;
  logic beat_count;
  op_e op;
  sew_e sew;
  logic [VL_W-1:0] vl;
  logic [VL_W-1:0] elem_base;
  logic mask_active;
  logic writes_register;
  logic [ROB_IDX_W-1:0] rob_idx;
  logic in_fire;
  logic [STAGES-1:0] stage;
  logic out_full;
  logic beat_valid;
  phase_e beat_phase;
  logic beat_number;
  logic [DLEN-1:0] beat_data;

  // Nothing is accepted or offered while in reset
  assign cmd_ready = !rst && phase == PHASE_IDLE;
  assign in_ready  = !rst && phase inside {PHASE_MASK, PHASE_SOURCE, PHASE_OLD};
  assign in_fire   = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      phase <= PHASE_IDLE;
      beat_count <= 1'b0;
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b0};
      if (cmd_valid && cmd_ready) begin
        beat_count <= 1'b0;
        phase <= cmd_uop.mask_valid ? PHASE_MASK : PHASE_SOURCE;
      end else if (in_fire) begin
        beat_count <= !beat_count;
        if (beat_count) begin
          unique case (phase)
            PHASE_MASK:   phase <= PHASE_SOURCE;
            PHASE_SOURCE: phase <= writes_register ? PHASE_OLD : PHASE_DRAIN;
            default:      phase <= PHASE_DRAIN;
          endcase
        end
      end else if (phase == PHASE_DRAIN && !beat_valid && !out_full) begin
        phase <= PHASE_COMPUTE;
        stage <= STAGES'(1);
      end else if (stage[STAGES-1]) begin
        phase <= PHASE_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      op <= cmd_uop.op;
      sew <= cmd_uop.sew;
      vl <= cmd_uop.vl;
      elem_base <= cmd_uop.elem_base;
      mask_active <= cmd_uop.mask_valid;
      writes_register <= !(cmd_uop.op inside {OP_CPOP, OP_FIRST});
      rob_idx <= cmd_rob_idx;
    end
  end

  // BEAT REGISTER

  always_ff @(posedge clk) begin
    if (rst || flush) beat_valid <= 1'b0;
    else beat_valid <= in_fire;
    if (in_fire) begin
      beat_phase  <= phase;
      beat_number <= beat_count;
      beat_data   <= in_data;
    end
  end

  // OPERAND CAPTURE
  logic [VLEN-1:0] mask_bits;
  logic [VLEN-1:0] source_bits;
  reg_bytes_t old_bytes;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        if (beat_number == p[3]) begin
          if (beat_phase == PHASE_MASK) mask_bits[p*8+:8] <= beat_data[beat_pos(p)*8+:8];
          if (beat_phase == PHASE_SOURCE) source_bits[p*8+:8] <= beat_data[beat_pos(p)*8+:8];
          if (beat_phase == PHASE_OLD) old_bytes[p] <= beat_data[beat_pos(p)*8+:8];
        end
      end
    end
  end

  // STAGE 1
  // Active bits, prefix OR for the set-before-first family, chunk counts and
  // the window of this destination register for iota.
  logic [VLEN-1:0] active;
  logic [VLEN-1:0] set_bits;
  logic [VLEN-1:0] inclusive_or;
  logic [VLEN-1:0] before_first;  // vmsbf
  logic [VLEN-1:0] up_to_first;  // vmsif
  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] total_chunks;
  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] base_chunks;
  logic [VLENB-1:0] window_set;
  logic [VLENB-1:0] window_active;
  logic [VL_W-1:0] window_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VLEN-1:0] set_shifted;  // low VLENB bits kept
  logic [VLEN-1:0] active_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign window_shift = {elem_base[VL_W-1:GRAIN_W], GRAIN_W'(0)};
  assign set_shifted = set_bits >> window_shift;
  assign active_shifted = active >> window_shift;

  always_comb begin
    logic [VLEN-1:0] level;
    active = below(vl) & (mask_active ? mask_bits : '1);
    set_bits = source_bits & active;
    level = set_bits;
    for (int unsigned d = 1; d < VLEN; d = d * 2) level = level | (level << d);
    inclusive_or = level;
  end

  always_ff @(posedge clk) begin
    logic [VLEN-1:0] base_bits;
    if (stage[0]) begin
      base_bits = set_bits & below(elem_base);
      before_first <= ~inclusive_or;
      up_to_first  <= ~(inclusive_or << 1);
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        total_chunks[c] <= popcount64(set_bits[c*64+:64]);
        base_chunks[c]  <= popcount64(base_bits[c*64+:64]);
      end
      window_set <= set_shifted[VLENB-1:0];
      window_active <= active_shifted[VLENB-1:0];
    end
  end

  // STAGE 2
  logic [VLEN-1:0] first_bit;
  logic [VL_W-1:0] total_sum;
  logic [VL_W-1:0] base_sum;
  logic [INDEX_W-1:0] first_index;
  logic [VLENB-1:0][COUNT_W-1:0] window_below;
  logic [VL_W-1:0] total;
  logic [VL_W-1:0] base;
  logic found;
  logic [INDEX_W-1:0] first;
  logic [VLENB-1:0][COUNT_W-1:0] iota_local;
  logic [VLEN-1:0] mask_result;

  assign first_bit = up_to_first & ~before_first;

  always_comb begin
    logic [CHUNKS-1:0][VL_W-1:0] total_tree;
    logic [CHUNKS-1:0][VL_W-1:0] base_tree;
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      total_tree[c] = VL_W'(total_chunks[c]);
      base_tree[c]  = VL_W'(base_chunks[c]);
    end
    for (int unsigned d = 1; d < CHUNKS; d = d * 2) begin
      for (int unsigned c = 0; c + d < CHUNKS; c += 2 * d) begin
        total_tree[c] = total_tree[c] + total_tree[c+d];
        base_tree[c]  = base_tree[c] + base_tree[c+d];
      end
    end
    total_sum = total_tree[0];
    base_sum  = base_tree[0];
    for (int unsigned k = 0; k < INDEX_W; k++) first_index[k] = |(first_bit & INDEX_PATTERN[k]);
  end

  // Set bits of the window below each position, by a log-depth prefix count
  always_comb begin
    logic [VLENB-1:0][COUNT_W-1:0] level;
    for (int unsigned p = 0; p < VLENB; p++) level[p] = COUNT_W'(window_set[p]);
    for (int unsigned d = 1; d < VLENB; d = d * 2) begin
      logic [VLENB-1:0][COUNT_W-1:0] sum;
      for (int unsigned p = 0; p < VLENB; p++) sum[p] = p >= d ? level[p] + level[p-d] : level[p];
      level = sum;
    end
    window_below[0] = '0;
    for (int unsigned p = 1; p < VLENB; p++) window_below[p] = level[p-1];
  end

  always_ff @(posedge clk) begin
    logic [VLEN-1:0] produced;
    if (stage[1]) begin
      unique case (op)
        OP_MSBF: produced = before_first;
        OP_MSIF: produced = up_to_first;
        default: produced = first_bit;
      endcase
      total <= total_sum;
      base <= base_sum;
      found <= |first_bit;
      first <= first_index;
      iota_local <= window_below;
      mask_result <= (produced & active) | (VLEN'(old_bytes) & ~active);
    end
  end

  // STAGE 3
  reg_bytes_t out_bytes;
  logic finish;
  logic scalar_valid;

  assign finish = stage[STAGES-1];

  always_ff @(posedge clk) begin
    if (finish && writes_register) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        logic [VL_W-1:0] value;
        logic [REG_BYTE_W-1:0] slot;
        logic [2:0] byte_index;
        logic [XLEN-1:0] wide;
        slot = REG_BYTE_W'(p >> sew);
        byte_index = element_byte(p, sew);
        value = base + VL_W'(iota_local[slot]);
        wide = XLEN'(value);
        if (op != OP_IOTA) out_bytes[p] <= mask_result[p*8+:8];
        else if (window_active[slot]) out_bytes[p] <= wide[byte_index*8+:8];
        else out_bytes[p] <= old_bytes[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) scalar_valid <= 1'b0;
    else scalar_valid <= finish && !writes_register;
    done_rob_idx <= rob_idx;
    if (op == OP_CPOP) done_scalar <= XLEN'(total);
    else done_scalar <= found ? XLEN'(first) : '1;
  end

  assign done_valid = !rst && !flush && scalar_valid;

  // OUTPUT
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_full <= 1'b0;
      out_beat <= 1'b0;
    end else if (finish && writes_register) begin
      out_full <= 1'b1;
      out_beat <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_full <= !out_beat;
      out_beat <= !out_beat;
    end
  end

  assign out_valid = !rst && out_full;

  always_comb begin
    for (int unsigned p = 0; p < VLENB; p += 16) begin
      for (int unsigned j = 0; j < 8; j++) begin
        out_data[beat_pos(p+j)*8+:8] = out_beat ? out_bytes[p+j+8] : out_bytes[p+j];
      end
    end
  end

endmodule
