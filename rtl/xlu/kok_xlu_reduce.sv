// Reduction engine folding one source register per micro-op into element 0.
module kok_xlu_reduce
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush,

    // Reads op, sew, vl, elem_base and mask_valid.
    input  logic cmd_valid,
    output logic cmd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  uop_t cmd_uop,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic            in_valid,
    output logic            in_ready,
    input  logic [DLEN-1:0] in_data,

    output logic            out_valid,
    input  logic            out_ready,
    output logic            out_beat,
    output logic [DLEN-1:0] out_data
);

  localparam int unsigned REG_BYTE_W = $clog2(VLENB);
  localparam int unsigned GRAIN_W = $clog2(VLENB / 8);
  localparam int unsigned WORDS = 2 * LANES;  // a widened beat fills two beats of words
  localparam int unsigned TREE_LEVELS = $clog2(WORDS);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_MASK,
    PHASE_SOURCE,
    PHASE_RUNNING,
    PHASE_OLD,
    PHASE_DRAIN
  } phase_e;

  typedef logic [WORDS-1:0][XLEN-1:0] words_t;

  function automatic logic [XLEN-1:0] element_op(op_e kind, logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                                 int unsigned bits);
    logic [XLEN-1:0] size_mask;
    logic [XLEN-1:0] sign;
    logic [XLEN-1:0] x;
    logic [XLEN-1:0] y;
    logic below;
    logic below_signed;
    size_mask = (bits == XLEN) ? '1 : (XLEN'(1) << bits) - 1'b1;
    sign = XLEN'(1) << (bits - 1);
    x = a & size_mask;
    y = b & size_mask;
    below = x < y;
    below_signed = (x ^ sign) < (y ^ sign);
    unique case (kind)
      OP_REDAND:  return x & y;
      OP_REDOR:   return x | y;
      OP_REDXOR:  return x ^ y;
      OP_REDMINU: return below ? x : y;
      OP_REDMAXU: return below ? y : x;
      OP_REDMIN:  return below_signed ? x : y;
      OP_REDMAX:  return below_signed ? y : x;
      default:    return (x + y) & size_mask;
    endcase
  endfunction

  // Every element of the word at the given width
  function automatic logic [XLEN-1:0] word_op(op_e kind, sew_e size, logic [XLEN-1:0] a,
                                              logic [XLEN-1:0] b);
    logic [XLEN-1:0] value;
    value = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (size == sew_e'(s)) begin
        for (int unsigned i = 0; i < (8 >> s); i++) begin
          value |= element_op(kind, a >> (i * (8 << s)), b >> (i * (8 << s)), 8 << s) <<
              (i * (8 << s));
        end
      end
    end
    return value;
  endfunction

  function automatic logic [XLEN-1:0] identity(op_e kind, sew_e size);
    logic [XLEN-1:0] high;
    unique case (size)
      SEW_8:   high = 64'h8080_8080_8080_8080;
      SEW_16:  high = 64'h8000_8000_8000_8000;
      SEW_32:  high = 64'h8000_0000_8000_0000;
      default: high = 64'h8000_0000_0000_0000;
    endcase
    unique case (kind)
      OP_REDAND, OP_REDMINU: return '1;
      OP_REDMIN:             return ~high;
      OP_REDMAX:             return high;
      default:               return '0;
    endcase
  endfunction

  // Elements of a 32-bit half, extended to twice their width
  function automatic logic [XLEN-1:0] widen(logic [31:0] half, sew_e size, logic sign);
    logic [XLEN-1:0] value;
    value = '0;
    unique case (size)
      SEW_8: begin
        for (int unsigned i = 0; i < 4; i++) begin
          value[16*i+:16] = {{8{sign && half[8*i+7]}}, half[8*i+:8]};
        end
      end
      SEW_16: begin
        for (int unsigned i = 0; i < 2; i++) begin
          value[32*i+:32] = {{16{sign && half[16*i+15]}}, half[16*i+:16]};
        end
      end
      default: value = {{32{sign && half[31]}}, half};
    endcase
    return value;
  endfunction

  // MICRO-OP
  phase_e phase;
  logic beat_count;
  op_e op;
  sew_e sew;
  sew_e width;
  logic widening;
  logic [VL_W-1:0] vl;
  logic [VL_W-1:0] elem_base;
  logic mask_active;
  logic in_fire;
  logic beat_last;
  logic finish;
  logic out_full;

  // Nothing is accepted or offered while in reset
  assign cmd_ready = !rst && phase == PHASE_IDLE;
  assign in_ready  = !rst && phase inside {PHASE_MASK, PHASE_SOURCE, PHASE_RUNNING, PHASE_OLD};
  assign in_fire   = in_valid && in_ready;
  assign beat_last = phase == PHASE_RUNNING || beat_count;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      phase <= PHASE_IDLE;
      beat_count <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      beat_count <= 1'b0;
      phase <= cmd_uop.mask_valid ? PHASE_MASK : PHASE_SOURCE;
    end else if (in_fire) begin
      beat_count <= !beat_last;
      if (beat_last) begin
        unique case (phase)
          PHASE_MASK:    phase <= PHASE_SOURCE;
          PHASE_SOURCE:  phase <= PHASE_RUNNING;
          PHASE_RUNNING: phase <= PHASE_OLD;
          default:       phase <= PHASE_DRAIN;
        endcase
      end
    end else if (finish) begin
      phase <= PHASE_IDLE;
    end
  end

  logic cmd_widening;

  assign cmd_widening = cmd_uop.op inside {OP_WREDSUMU, OP_WREDSUM};

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      op <= cmd_uop.op;
      sew <= cmd_uop.sew;
      widening <= cmd_widening;
      width <= cmd_widening ? sew_e'(cmd_uop.sew + 1'b1) : cmd_uop.sew;
      vl <= cmd_uop.vl;
      elem_base <= cmd_uop.elem_base;
      mask_active <= cmd_uop.mask_valid;
    end
  end

  // BEAT REGISTER
  logic beat_valid;
  phase_e beat_phase;
  logic beat_number;
  logic [DLEN-1:0] beat_data;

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
  // The running value is element 0, which lies in lane 0 of beat 0.
  logic [VLEN-1:0] mask_bits;
  logic [XLEN-1:0] running;
  logic [BEATS-1:0][DLEN-1:0] old_beats;

  always_ff @(posedge clk) begin
    if (beat_valid && beat_phase == PHASE_RUNNING) running <= beat_data[XLEN-1:0];
    if (beat_valid && beat_phase == PHASE_OLD) old_beats[beat_number] <= beat_data;
    if (beat_valid && beat_phase == PHASE_MASK) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        if (beat_number == p[3]) mask_bits[p*8+:8] <= beat_data[((p/16)*8+p%8)*8+:8];
      end
    end
  end

  // ELEMENT SELECT
  // Inactive elements are replaced by the identity of the operation. A
  // widening beat is split into its low and high halves of every lane.
  logic [VLENB-1:0] fragment;
  logic [VL_W:0] remaining;
  words_t prepared;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [VLEN-1:0] mask_shifted;  // low VLENB bits kept
  /* verilator lint_on UNUSEDSIGNAL */

  assign mask_shifted = mask_bits >> {elem_base[VL_W-1:GRAIN_W], GRAIN_W'(0)};
  assign fragment = mask_shifted[VLENB-1:0];

  always_comb begin
    remaining = (VL_W + 1)'(vl) - (VL_W + 1)'(elem_base);
    if (vl < elem_base) remaining = '0;
  end

  always_comb begin
    logic [LANES-1:0][XLEN-1:0] lanes;
    logic [XLEN-1:0] fill;
    fill = identity(op, sew);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        logic [REG_BYTE_W-1:0] position;
        logic [REG_BYTE_W-1:0] element;
        logic active;
        position = REG_BYTE_W'(l * 16 + j) | (REG_BYTE_W'(beat_number) << 3);
        element = position >> sew;
        active = (VL_W + 1)'(element) < remaining && (!mask_active || fragment[element]);
        lanes[l][8*j+:8] = active ? beat_data[(l*8+j)*8+:8] : fill[8*j+:8];
      end
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (widening) begin
        prepared[2*l]   = widen(lanes[l][31:0], sew, op == OP_WREDSUM);
        prepared[2*l+1] = widen(lanes[l][63:32], sew, op == OP_WREDSUM);
      end else begin
        prepared[2*l]   = lanes[l];
        prepared[2*l+1] = identity(op, sew);
      end
    end
  end

  // LANE TREE
  // One 64-bit operation per level and stage.
  logic   [TREE_LEVELS:0] tree_valid;
  words_t [TREE_LEVELS:0] tree;

  always_ff @(posedge clk) begin
    if (rst || flush) tree_valid <= '0;
    else tree_valid <= {tree_valid[TREE_LEVELS-1:0], beat_valid && beat_phase == PHASE_SOURCE};
    if (beat_valid && beat_phase == PHASE_SOURCE) tree[0] <= prepared;
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (w >= (WORDS >> (level + 1))) begin
          tree[level+1][w] <= '0;
        end else if (tree_valid[level]) begin
          tree[level+1][w] <= word_op(op, width, tree[level][2*w], tree[level][2*w+1]);
        end
      end
    end
  end

  // WORD FOLD
  // The elements of the last word are folded in two stages, 64 to 32 bits,
  // then 32 to 16 and 16 to 8 bits together.
  logic fold_valid;
  logic [XLEN-1:0] fold;
  logic partial_valid;
  logic [XLEN-1:0] partial;

  always_ff @(posedge clk) begin
    logic [XLEN-1:0] word;
    word = tree[TREE_LEVELS][0];
    if (rst || flush) fold_valid <= 1'b0;
    else fold_valid <= tree_valid[TREE_LEVELS];
    if (tree_valid[TREE_LEVELS]) begin
      fold <= width == SEW_64 ? word : word_op(op, width, XLEN'(word[63:32]), XLEN'(word[31:0]));
    end
  end

  always_ff @(posedge clk) begin
    logic [XLEN-1:0] word;
    word = fold;
    if (width <= SEW_16) word = XLEN'(word_op(op, width, XLEN'(word[31:16]), XLEN'(word[15:0])));
    if (width == SEW_8) word = XLEN'(word_op(op, width, XLEN'(word[15:8]), XLEN'(word[7:0])));
    if (rst || flush) partial_valid <= 1'b0;
    else partial_valid <= fold_valid;
    if (fold_valid) partial <= word;
  end

  // ACCUMULATE
  logic [1:0] partials;
  logic [XLEN-1:0] folded;

  always_ff @(posedge clk) begin
    if (rst || flush || (cmd_valid && cmd_ready)) partials <= '0;
    else if (partial_valid) partials <= partials + 1'b1;
    if (partial_valid) folded <= partials == '0 ? partial : word_op(op, width, folded, partial);
  end

  // RESULT
  // Element 0 takes the running value combined with the register's fold.
  // With vl zero nothing is written and the old destination passes through.
  logic [BEATS-1:0][DLEN-1:0] out_beats;
  logic [XLEN-1:0] result;
  logic [XLEN-1:0] keep;

  assign finish = phase == PHASE_DRAIN && !beat_valid && partials == 2'd2 && !out_full;
  assign result = word_op(op, width, running, folded);

  always_comb begin
    unique case (width)
      SEW_8:   keep = 64'hffff_ffff_ffff_ff00;
      SEW_16:  keep = 64'hffff_ffff_ffff_0000;
      SEW_32:  keep = 64'hffff_ffff_0000_0000;
      default: keep = '0;
    endcase
    if (vl == '0) keep = '1;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      out_beats[0] <= {
        old_beats[0][DLEN-1:XLEN], (old_beats[0][XLEN-1:0] & keep) | (result & ~keep)
      };
      out_beats[1] <= old_beats[1];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_full <= 1'b0;
      out_beat <= 1'b0;
    end else if (finish) begin
      out_full <= 1'b1;
      out_beat <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_full <= !out_beat;
      out_beat <= !out_beat;
    end
  end

  assign out_valid = !rst && out_full;
  assign out_data  = out_beats[out_beat];

endmodule
