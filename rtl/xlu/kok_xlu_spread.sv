// Spread stage of the operand network, placing narrow source elements in their element slots.
module kok_xlu_spread
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,

    kok_lane_if.spread lanes,

    input logic [LANES*SLICE_BITS-1:0] slices_a,  // narrow vs1, every lane
    input logic [LANES*SLICE_BITS-1:0] slices_b,  // narrow vs2, every lane
    output logic [SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] operand_a,  // beat in X or M1
    output logic [SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] operand_b,

    // narrowing pack, per integer pipe
    input logic [INT_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] narrow_results,
    output logic [INT_PIPES-1:0][LANES-1:0][BEATS-1:0][LANE_BEAT_BITS-1:0] narrow_packed
);

  localparam int unsigned OPERANDS = 2;
  localparam int unsigned OPERAND_A = 0;
  localparam int unsigned OPERAND_B = 1;

  // READ STAGE
  logic [OPERANDS-1:0] read_valid;
  logic                read_a_early;
  logic [1:0]          read_pipe;
  logic [1:0]          read_factor_log;
  logic [2:0]          read_part;
  sew_e                read_sew;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= '0;
    end else begin
      read_valid[OPERAND_A] <= lanes.spread_cmd.valid && lanes.spread_cmd.a_valid;
      read_valid[OPERAND_B] <= lanes.spread_cmd.valid && lanes.spread_cmd.b_valid;
    end
    read_a_early    <= lanes.spread_cmd.a_early;
    read_pipe       <= lanes.spread_cmd.pipe;
    read_factor_log <= lanes.spread_cmd.factor_log;
    read_part       <= lanes.spread_cmd.part;
    read_sew        <= lanes.spread_cmd.sew;
  end

  // SPREAD
  // With F element slots per source element, lane l receives the 16/F bytes
  // of the source register from part * VLENB / F + 16l / F on. They always
  // lie in one beat of one lane, so each lane picks among 14 fixed chunks.
  logic [LANES*SLICE_BITS-1:0] slices[OPERANDS];
  logic [LANES-1:0][SLICE_BITS-1:0] spread[OPERANDS];

  assign slices[OPERAND_A] = slices_a;
  assign slices[OPERAND_B] = slices_b;

  for (genvar o = 0; o < OPERANDS; o++) begin : g_operand
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic [  LANE_BEAT_BITS-1:0] half;
      logic [LANE_BEAT_BITS/2-1:0] quarter;
      logic [LANE_BEAT_BITS/4-1:0] eighth;

      always_comb begin
        half = '0;
        quarter = '0;
        eighth = '0;
        for (int unsigned q = 0; q < 2; q++) begin
          if (read_part[0] == q[0]) begin
            half = slices[o][8*((q*VLENB+LANE_REG_BYTES*l)>>1)+:LANE_BEAT_BITS];
          end
        end
        for (int unsigned q = 0; q < 4; q++) begin
          if (read_part[1:0] == q[1:0]) begin
            quarter = slices[o][8*((q*VLENB+LANE_REG_BYTES*l)>>2)+:LANE_BEAT_BITS/2];
          end
        end
        for (int unsigned q = 0; q < 8; q++) begin
          if (read_part == q[2:0]) begin
            eighth = slices[o][8*((q*VLENB+LANE_REG_BYTES*l)>>3)+:LANE_BEAT_BITS/4];
          end
        end
      end

      // Byte t of slot e takes narrow byte t of source element e. The upper
      // bytes of each slot are zero, and the datapath ignores them.
      always_comb begin
        spread[o][l] = '0;
        for (int unsigned d = 0; d < LANE_REG_BYTES; d++) begin
          for (int unsigned s = 1; s < 4; s++) begin
            for (int unsigned f = 1; f <= s; f++) begin
              int unsigned narrow;
              int unsigned index;
              narrow = (1 << s) >> f;
              index  = (d >> s) * narrow + d % (1 << s);
              if (read_sew == sew_e'(s) && read_factor_log == 2'(f) && d % (1 << s) < narrow) begin
                unique case (f)
                  1: spread[o][l][8*d+:8] = half[8*index+:8];
                  2: spread[o][l][8*d+:8] = quarter[8*index+:8];
                  default: spread[o][l][8*d+:8] = eighth[8*index+:8];
                endcase
              end
            end
          end
        end
      end
    end
  end

  // EARLY OPERAND
  // A micro-op that starts two cycles late reads vs1 a cycle before vs2, so
  // its spread vs1 waits here for one cycle.
  logic early_valid;
  logic [1:0] early_pipe;
  logic [LANES-1:0][SLICE_BITS-1:0] early_a;

  always_ff @(posedge clk) begin
    if (rst) early_valid <= 1'b0;
    else early_valid <= read_valid[OPERAND_A] && read_a_early;
    early_pipe <= read_pipe;
    if (read_valid[OPERAND_A] && read_a_early) early_a <= spread[OPERAND_A];
  end

  // OPERAND HOLD
  // Both operands of a micro-op are loaded in the cycle of its first wide
  // read. Each pipe starts a micro-op at most every other cycle, so one
  // register per operand and pipe holds both beats until beat 1 leaves X
  // (M1 in the multiply pipe).
  logic [SPREAD_PIPES-1:0] load_a;
  logic [SPREAD_PIPES-1:0] load_a_early;
  logic [SPREAD_PIPES-1:0] load_b;
  logic [SPREAD_PIPES-1:0] hold_valid;
  logic [SPREAD_PIPES-1:0] hold_beat;
  logic [SPREAD_PIPES-1:0] hold_has_a;
  logic [SPREAD_PIPES-1:0] hold_has_b;
  logic [LANES-1:0][SLICE_BITS-1:0] hold_a[SPREAD_PIPES];
  logic [LANES-1:0][SLICE_BITS-1:0] hold_b[SPREAD_PIPES];

  always_comb begin
    for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
      load_a_early[p] = early_valid && early_pipe == 2'(p);
      load_a[p] = load_a_early[p] || (read_valid[OPERAND_A] && !read_a_early
          && read_pipe == 2'(p));
      load_b[p] = read_valid[OPERAND_B] && read_pipe == 2'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_valid <= '0;
      hold_beat  <= '0;
      hold_has_a <= '0;
      hold_has_b <= '0;
    end else begin
      for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
        if (load_a[p] || load_b[p]) begin
          hold_valid[p] <= 1'b1;
          hold_beat[p]  <= 1'b0;
          hold_has_a[p] <= load_a[p];
          hold_has_b[p] <= load_b[p];
        end else if (hold_valid[p] && !hold_beat[p]) begin
          hold_beat[p] <= 1'b1;
        end else begin
          hold_valid[p] <= 1'b0;
          hold_beat[p]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
      if (load_a[p]) hold_a[p] <= load_a_early[p] ? early_a : spread[OPERAND_A];
      if (load_b[p]) hold_b[p] <= spread[OPERAND_B];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < SPREAD_PIPES; p++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        operand_a[p][l] = hold_beat[p] ? hold_a[p][l][LANE_BEAT_BITS+:LANE_BEAT_BITS]
                                       : hold_a[p][l][0+:LANE_BEAT_BITS];
        operand_b[p][l] = hold_beat[p] ? hold_b[p][l][LANE_BEAT_BITS+:LANE_BEAT_BITS]
                                       : hold_b[p][l][0+:LANE_BEAT_BITS];
      end
    end
  end

  // PACK
  // Each lane holds the results of its own wide elements, half the bytes of
  // its beats. Beat b of destination lane l takes both beats of lane
  // 2 (l mod LANES/2) + b, which is part l / (LANES/2) of the destination.
  for (genvar p = 0; p < INT_PIPES; p++) begin : g_pack_pipe
    for (genvar l = 0; l < LANES; l++) begin : g_pack_lane
      for (genvar b = 0; b < BEATS; b++) begin : g_pack_beat
        assign narrow_packed[p][l][b] = narrow_results[p][2*(l%(LANES/2))+b];
      end
    end
  end

endmodule
