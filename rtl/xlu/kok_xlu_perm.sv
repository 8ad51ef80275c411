// Streaming engine for register gathers, slides and compress.
module kok_xlu_perm
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush,

    // Reads op, sew, lmul, vl, vstart, elem_base, use_scalar, scalar,
    // mask_valid and group_count.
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
  localparam int unsigned GROUP_BYTE_W = REG_BYTE_W + $clog2(MAX_UOPS);
  localparam int unsigned BEAT_NUM_W = $clog2(MAX_UOPS * BEATS);
  localparam int unsigned BEAT_POS_W = $clog2(DLEN_BYTES);
  localparam int unsigned GRAIN_W = $clog2(VLENB / 8);  // elem_base step at SEW 64
  localparam int unsigned INDEX_BYTES = 2 * VLENB;  // two registers for ei16 at SEW 8
  localparam int unsigned COUNT_W = REG_BYTE_W + 1;
  localparam int unsigned SEWS = 4;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_MASK,
    PHASE_INDEX,
    PHASE_OLD,
    PHASE_SOURCE,
    PHASE_DRAIN
  } phase_e;

  typedef enum logic [1:0] {
    TAKE_OLD,
    TAKE_ZERO,
    TAKE_SCALAR,
    TAKE_SOURCE
  } take_e;

  typedef struct packed {
    take_e           take;
    logic [VL_W-1:0] src;   // source element in the group
  } slot_t;

  typedef logic [VLENB-1:0][7:0] reg_bytes_t;

  // Register byte p travels in beat p[3], lane p/16, byte p mod 8.
  function automatic logic [BEAT_POS_W-1:0] beat_pos(int unsigned p);
    return BEAT_POS_W'((p / 16) * 8 + p % 8);
  endfunction

  function automatic logic [7:0] beat_byte(logic [DLEN-1:0] beat, logic [BEAT_POS_W-1:0] pos);
    return beat[pos*8+:8];
  endfunction

  // Byte of register byte p within its element. A mask, because a remainder
  // by a variable power of two synthesizes as a divider.
  function automatic logic [2:0] element_byte(int unsigned p, sew_e size);
    return 3'(p) & ~(3'b111 << size);
  endfunction

  function automatic logic [VL_W-1:0] vlmax_of(sew_e size, lmul_e lmul);
    int unsigned elements = VLENB >> size;
    if (lmul[2]) elements = elements >> (4 - lmul[1:0]);
    else elements = elements << lmul[1:0];
    return VL_W'(elements);
  endfunction

  function automatic slot_t plan_slot(
      op_e kind, logic [XLEN-1:0] index, logic [VL_W:0] elem, logic [XLEN-1:0] amount,
      logic [VL_W-1:0] limit, logic [VL_W-1:0] start, logic [VL_W-1:0] elements, logic masked_off);
    slot_t slot;
    logic offset_big;
    logic [VL_W:0] offset;
    logic [VL_W+1:0] sum;
    offset_big = |amount[XLEN-1:VL_W];
    offset = {1'b0, amount[VL_W-1:0]};
    sum = (VL_W + 2)'(elem) + (VL_W + 2)'(offset);
    slot.take = TAKE_SOURCE;
    slot.src = index[VL_W-1:0];
    unique case (kind)
      OP_SLIDEUP: begin
        if (offset_big || elem < offset) slot.take = TAKE_OLD;
        slot.src = VL_W'(elem - offset);
      end
      OP_SLIDEDOWN: begin
        if (offset_big || sum >= (VL_W + 2)'(elements)) slot.take = TAKE_ZERO;
        slot.src = VL_W'(sum);
      end
      OP_SLIDE1UP: begin
        if (elem == '0) slot.take = TAKE_SCALAR;
        slot.src = VL_W'(elem - 1'b1);
      end
      OP_SLIDE1DOWN: begin
        if (elem == (VL_W + 1)'(limit) - 1'b1) slot.take = TAKE_SCALAR;
        slot.src = VL_W'(elem + 1'b1);
      end
      default: begin
        if (|index[XLEN-1:VL_W] || index[VL_W-1:0] >= elements) slot.take = TAKE_ZERO;
      end
    endcase
    if (elem < (VL_W + 1)'(start) || elem >= (VL_W + 1)'(limit) || masked_off) slot.take = TAKE_OLD;
    return slot;
  endfunction

  // MICRO-OP
  phase_e phase;
  logic [BEAT_NUM_W-1:0] beat_count;
  op_e op;
  sew_e sew;
  logic [VL_W-1:0] vl;
  logic [VL_W-1:0] vstart;
  logic [VL_W-1:0] elem_base;
  logic [VL_W-1:0] vlmax;
  logic [XLEN-1:0] scalar;
  logic from_scalar;
  logic compress;
  logic [2:0] index_beats;
  logic [BEAT_NUM_W:0] source_beats;
  logic [BEAT_NUM_W:0] phase_beats;
  logic [2:0] cmd_index_beats;
  logic in_fire;
  logic beat_last;
  logic pipe_empty;
  logic out_full;
  logic merge;

  always_comb begin
    cmd_index_beats = 3'd0;
    if (cmd_uop.op == OP_RGATHER && !cmd_uop.use_scalar) cmd_index_beats = 3'd2;
    if (cmd_uop.op == OP_COMPRESS) cmd_index_beats = 3'd2;
    if (cmd_uop.op == OP_RGATHEREI16) begin
      cmd_index_beats = (cmd_uop.sew == SEW_8 && !cmd_uop.lmul[2]) ? 3'd4 : 3'd2;
    end
  end

  // Nothing is accepted or offered while in reset
  assign cmd_ready = !rst && phase == PHASE_IDLE;
  assign in_ready  = !rst && phase inside {PHASE_MASK, PHASE_INDEX, PHASE_OLD, PHASE_SOURCE};
  assign in_fire   = in_valid && in_ready;

  always_comb begin
    unique case (phase)
      PHASE_MASK:  phase_beats = (BEAT_NUM_W + 1)'(BEATS);
      PHASE_INDEX: phase_beats = (BEAT_NUM_W + 1)'(index_beats);
      PHASE_OLD:   phase_beats = (BEAT_NUM_W + 1)'(BEATS);
      default:     phase_beats = source_beats;
    endcase
  end

  assign beat_last = (BEAT_NUM_W + 1)'(beat_count) == phase_beats - 1'b1;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      phase <= PHASE_IDLE;
      beat_count <= '0;
    end else if (cmd_valid && cmd_ready) begin
      beat_count <= '0;
      if (cmd_uop.mask_valid && cmd_uop.op != OP_COMPRESS) phase <= PHASE_MASK;
      else if (cmd_index_beats != 3'd0) phase <= PHASE_INDEX;
      else phase <= PHASE_OLD;
    end else if (in_fire) begin
      beat_count <= beat_last ? '0 : beat_count + 1'b1;
      if (beat_last) begin
        unique case (phase)
          PHASE_MASK:  phase <= index_beats != 3'd0 ? PHASE_INDEX : PHASE_OLD;
          PHASE_INDEX: phase <= PHASE_OLD;
          PHASE_OLD:   phase <= PHASE_SOURCE;
          default:     phase <= PHASE_DRAIN;
        endcase
      end
    end else if (merge) begin
      phase <= PHASE_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      op <= cmd_uop.op;
      sew <= cmd_uop.sew;
      vl <= cmd_uop.vl;
      vstart <= cmd_uop.vstart;
      elem_base <= cmd_uop.elem_base;
      vlmax <= vlmax_of(cmd_uop.sew, cmd_uop.lmul);
      scalar <= cmd_uop.scalar;
      from_scalar <= cmd_uop.use_scalar;
      compress <= cmd_uop.op == OP_COMPRESS;
      index_beats <= cmd_index_beats;
      source_beats <= (BEAT_NUM_W + 1)'(cmd_uop.group_count) << 1;
    end
  end

  // BEAT REGISTER
  logic beat_valid;
  phase_e beat_phase;
  logic [BEAT_NUM_W-1:0] beat_number;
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
  logic [VLEN-1:0] mask_bits;
  logic [INDEX_BYTES-1:0][7:0] index_bytes;
  reg_bytes_t old_bytes;

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < VLENB; p++) begin
      if (beat_valid && beat_phase != PHASE_SOURCE && beat_number[0] == p[3]) begin
        if (beat_phase == PHASE_MASK) mask_bits[p*8+:8] <= beat_byte(beat_data, beat_pos(p));
        if (beat_phase == PHASE_OLD) old_bytes[p] <= beat_byte(beat_data, beat_pos(p));
        if (beat_phase == PHASE_INDEX) begin
          if (beat_number[1]) index_bytes[VLENB+p] <= beat_byte(beat_data, beat_pos(p));
          else index_bytes[p] <= beat_byte(beat_data, beat_pos(p));
        end
      end
    end
  end

  // SLOT PLAN
  // The plan inputs settle one cycle after the last mask or index beat, and
  // the two old-destination beats cover both plan stages before the first
  // source beat is captured.
  logic [VLENB-1:0] fragment;
  logic [INDEX_BYTES-1:0][7:0] ei16_bytes;
  slot_t [SEWS-1:0][VLENB-1:0] slots;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [VLEN-1:0] mask_shifted;  // low VLENB bits kept
  /* verilator lint_on UNUSEDSIGNAL */

  assign mask_shifted = mask_bits >> {elem_base[VL_W-1:GRAIN_W], GRAIN_W'(0)};
  assign fragment = mask_shifted[VLENB-1:0];

  // At SEW 32 and 64 a destination register uses half or a quarter of its
  // index register, picked by elem_base.
  always_comb begin
    logic [1:0] quarter;
    quarter = elem_base[GRAIN_W+:2];
    ei16_bytes = index_bytes;
    if (sew == SEW_32) ei16_bytes = index_bytes >> (quarter[1] * VLENB * 4);
    if (sew == SEW_64) ei16_bytes = index_bytes >> (quarter * VLENB * 2);
  end

  logic mask_active;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) mask_active <= cmd_uop.mask_valid && cmd_uop.op != OP_COMPRESS;
  end

  // The plan stages load only while the old destination streams in, and one
  // cycle after, so they hold still while source beats are captured.
  logic slot_load;
  logic byte_load;

  assign slot_load = phase == PHASE_OLD;

  always_ff @(posedge clk) begin
    if (rst || flush) byte_load <= 1'b0;
    else byte_load <= slot_load;
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      for (int unsigned s = 0; s < SEWS; s++) begin
        for (int unsigned i = 0; i < VLENB; i++) begin
          logic [XLEN-1:0] index;
          logic [  VL_W:0] elem;
          if (i < (VLENB >> s)) begin
            unique case (s)
              0:       index = XLEN'(index_bytes[i]);
              1:       index = XLEN'(index_bytes[2*i+:2]);
              2:       index = XLEN'(index_bytes[4*i+:4]);
              default: index = XLEN'(index_bytes[8*i+:8]);
            endcase
            if (op == OP_RGATHEREI16) index = XLEN'(ei16_bytes[2*i+:2]);
            if (from_scalar) index = scalar;
            elem = (VL_W + 1)'(elem_base) + (VL_W + 1)'(i);
            slots[s][i] <= plan_slot(
                op, index, elem, scalar, vl, vstart, vlmax, mask_active && !fragment[i]
            );
          end else begin
            slots[s][i] <= '{take: TAKE_OLD, src: '0};
          end
        end
      end
    end
  end

  // BYTE PLAN
  take_e [VLENB-1:0] plan_take;
  logic [VLENB-1:0][BEAT_NUM_W-1:0] plan_beat;
  logic [VLENB-1:0][BEAT_POS_W-1:0] plan_pos;

  for (genvar p = 0; p < VLENB; p++) begin : g_plan
    slot_t slot;
    logic [GROUP_BYTE_W-1:0] group_byte;

    always_comb begin
      unique case (sew)
        SEW_8:   slot = slots[0][p];
        SEW_16:  slot = slots[1][p/2];
        SEW_32:  slot = slots[2][p/4];
        default: slot = slots[3][p/8];
      endcase
      group_byte = GROUP_BYTE_W'((GROUP_BYTE_W + 3)'(slot.src) << sew);
      group_byte = group_byte | GROUP_BYTE_W'(element_byte(p, sew));
    end

    always_ff @(posedge clk) begin
      if (byte_load) begin
        plan_take[p] <= slot.take;
        plan_beat[p] <= {group_byte[GROUP_BYTE_W-1:REG_BYTE_W], group_byte[3]};
        plan_pos[p]  <= {group_byte[REG_BYTE_W-1:4], group_byte[2:0]};
      end
    end
  end

  // GATHER CAPTURE
  reg_bytes_t captured;
  logic [VLENB-1:0] written;  // compress only
  logic source_beat;

  assign source_beat = beat_valid && beat_phase == PHASE_SOURCE;

  // COMPRESS
  // A source register is compressed after both of its beats have arrived.
  // Each byte moves down by the number of inactive bytes below it, one bit
  // of that count per network stage from the least significant, which never
  // lets two bytes meet. The packed bytes are then rotated into place
  // behind the elements of earlier source registers.
  logic [DLEN-1:0] hold_beat;
  logic pack_valid;
  reg_bytes_t pack_bytes;
  logic [VLENB-1:0] pack_active;
  logic shift_valid;
  reg_bytes_t shift_bytes;
  logic [VLENB-1:0] shift_active;
  logic [VLENB-1:0][COUNT_W-1:0] shift_amount;
  logic [VL_W-1:0] shift_base;
  logic place_valid;
  reg_bytes_t place_bytes;
  logic [VLENB-1:0] place_active;
  logic [VL_W-1:0] place_base;
  logic [VL_W-1:0] packed_count;  // active elements of earlier source registers

  always_ff @(posedge clk) begin
    if (source_beat && !beat_number[0]) hold_beat <= beat_data;
  end

  // Active bytes of source register k: vs1 bits k*n onwards, below vl
  logic [VLENB-1:0] window;
  logic [VL_W:0] window_base;
  logic [VL_W:0] remaining;
  logic [VLENB-1:0] byte_active;

  always_comb begin
    logic [2:0] source_register;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [VLEN-1:0] shifted;  // low VLENB bits kept
    /* verilator lint_on UNUSEDSIGNAL */
    source_register = beat_number[BEAT_NUM_W-1:1];
    window_base = (VL_W + 1)'({source_register, GRAIN_W'(0)}) << (3 - sew);
    shifted = index_bytes[VLENB-1:0] >> window_base;
    window = shifted[VLENB-1:0];
    remaining = (VL_W + 1)'(vl) - window_base;
    if ((VL_W + 1)'(vl) < window_base) remaining = '0;
    for (int unsigned p = 0; p < VLENB; p++) begin
      logic [REG_BYTE_W-1:0] element;
      element = REG_BYTE_W'(p >> sew);
      byte_active[p] = window[element] && (VL_W + 1)'(element) < remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) pack_valid <= 1'b0;
    else pack_valid <= source_beat && compress && beat_number[0];
    if (source_beat && compress && beat_number[0]) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        pack_bytes[p] <= p[3] ? beat_byte(beat_data, beat_pos(p)) :
            beat_byte(hold_beat, beat_pos(p));
      end
      pack_active <= byte_active;
    end
  end

  // Inactive bytes below each byte, by a log-depth prefix count
  logic [VLENB-1:0][COUNT_W-1:0] below_inactive;
  logic [COUNT_W-1:0] active_bytes;

  always_comb begin
    logic [VLENB-1:0][COUNT_W-1:0] level;
    for (int unsigned p = 0; p < VLENB; p++) level[p] = COUNT_W'(!pack_active[p]);
    for (int unsigned d = 1; d < VLENB; d = d * 2) begin
      logic [VLENB-1:0][COUNT_W-1:0] sum;
      for (int unsigned p = 0; p < VLENB; p++) sum[p] = p >= d ? level[p] + level[p-d] : level[p];
      level = sum;
    end
    below_inactive[0] = '0;
    for (int unsigned p = 1; p < VLENB; p++) below_inactive[p] = level[p-1];
    active_bytes = COUNT_W'(VLENB) - level[VLENB-1];
  end

  always_ff @(posedge clk) begin
    if (rst || flush) shift_valid <= 1'b0;
    else shift_valid <= pack_valid;
    if (pack_valid) begin
      shift_bytes  <= pack_bytes;
      shift_active <= pack_active;
      shift_amount <= below_inactive;
      shift_base   <= packed_count;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) packed_count <= '0;
    else if (pack_valid) packed_count <= packed_count + VL_W'(active_bytes >> sew);
  end

  // Compress network
  reg_bytes_t packed_bytes;
  logic [VLENB-1:0] packed_active;

  always_comb begin
    reg_bytes_t bytes;
    logic [VLENB-1:0] active;
    logic [VLENB-1:0][COUNT_W-1:0] amount;
    bytes  = shift_bytes;
    active = shift_active;
    amount = shift_amount;
    for (int unsigned t = 0; t < REG_BYTE_W; t++) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        int unsigned from;
        from = p + (1 << t);
        if (from < VLENB && active[from] && amount[from][t]) begin
          bytes[p]  = bytes[from];
          active[p] = 1'b1;
          amount[p] = amount[from];
        end else if (!(active[p] && !amount[p][t])) begin
          active[p] = 1'b0;
        end
      end
    end
    packed_bytes  = bytes;
    packed_active = active;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) place_valid <= 1'b0;
    else place_valid <= shift_valid;
    if (shift_valid) begin
      place_bytes  <= packed_bytes;
      place_active <= packed_active;
      place_base   <= shift_base;
    end
  end

  // Rotation into the destination register
  logic [GROUP_BYTE_W+3:0] base_byte;
  logic [REG_BYTE_W-1:0] rotation;
  logic [GROUP_BYTE_W+3-REG_BYTE_W:0] base_register;
  logic [GROUP_BYTE_W+3-REG_BYTE_W:0] dest_register;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUP_BYTE_W+3:0] dest_byte;  // register number kept
  logic [2*VLENB-1:0][7:0] doubled_bytes;  // low half kept
  logic [2*VLENB-1:0] doubled_active;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_bytes_t rotated_bytes;
  logic [VLENB-1:0] rotated_active;

  assign base_byte = (GROUP_BYTE_W + 4)'(place_base) << sew;
  assign rotation = base_byte[REG_BYTE_W-1:0];
  assign base_register = base_byte[GROUP_BYTE_W+3:REG_BYTE_W];
  assign dest_byte = (GROUP_BYTE_W + 4)'(elem_base) << sew;
  assign dest_register = dest_byte[GROUP_BYTE_W+3:REG_BYTE_W];

  assign doubled_bytes = {place_bytes, place_bytes} >> ((VLENB - int'(rotation)) * 8);
  assign doubled_active = {place_active, place_active} >> (VLENB - int'(rotation));
  assign rotated_bytes = doubled_bytes[VLENB-1:0];
  assign rotated_active = doubled_active[VLENB-1:0];

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      written <= '0;
    end else if (place_valid || source_beat) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        logic hit;
        hit = rotated_active[p] &&
            (p < rotation ? base_register + 1'b1 == dest_register : base_register == dest_register);
        if (place_valid && hit) begin
          written[p]  <= 1'b1;
          captured[p] <= rotated_bytes[p];
        end else if (source_beat && !compress && plan_take[p] == TAKE_SOURCE &&
                     plan_beat[p] == beat_number) begin
          captured[p] <= beat_byte(beat_data, plan_pos[p]);
        end
      end
    end
  end

  // MERGE AND OUTPUT
  reg_bytes_t out_bytes;

  assign pipe_empty = !beat_valid && !pack_valid && !shift_valid && !place_valid;
  assign merge = phase == PHASE_DRAIN && pipe_empty && !out_full;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_full <= 1'b0;
      out_beat <= 1'b0;
    end else if (merge) begin
      out_full <= 1'b1;
      out_beat <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_full <= !out_beat;
      out_beat <= !out_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (merge) begin
      for (int unsigned p = 0; p < VLENB; p++) begin
        logic [7:0] scalar_byte;
        scalar_byte = scalar[element_byte(p, sew)*8+:8];
        if (compress) begin
          out_bytes[p] <= written[p] ? captured[p] : old_bytes[p];
        end else begin
          unique case (plan_take[p])
            TAKE_OLD:    out_bytes[p] <= old_bytes[p];
            TAKE_ZERO:   out_bytes[p] <= 8'd0;
            TAKE_SCALAR: out_bytes[p] <= scalar_byte;
            default:     out_bytes[p] <= captured[p];
          endcase
        end
      end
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
