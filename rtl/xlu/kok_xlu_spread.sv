// Spread stage of the operand network, placing narrow source elements in their element slots.
module kok_xlu_spread
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input logic clk,
    input logic rst,

    kok_lane_if.xlu lanes,

    input logic [LANES*SLICE_BITS-1:0] slices,  // narrow source, every lane
    output logic [INT_PIPES-1:0] operand_valid,  // per pipe, beat in X
    output logic [INT_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] operand_b
);

  // READ STAGE
  logic       read_valid;
  logic       read_pipe;
  logic [1:0] read_factor_log;
  logic [2:0] read_part;
  sew_e       read_sew;

  always_ff @(posedge clk) begin
    if (rst) read_valid <= 1'b0;
    else read_valid <= lanes.spread_cmd.valid && lanes.spread_cmd.b_valid;
    read_pipe       <= lanes.spread_cmd.pipe;
    read_factor_log <= lanes.spread_cmd.factor_log;
    read_part       <= lanes.spread_cmd.part;
    read_sew        <= lanes.spread_cmd.sew;
  end

  // SPREAD
  // With F element slots per source element, lane l receives the 16/F bytes
  // of the source register from part * VLENB / F + 16l / F on. They always
  // lie in one beat of one lane, so each lane picks among 14 fixed chunks.
  logic [LANES-1:0][SLICE_BITS-1:0] spread;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [  LANE_BEAT_BITS-1:0] half;
    logic [LANE_BEAT_BITS/2-1:0] quarter;
    logic [LANE_BEAT_BITS/4-1:0] eighth;

    always_comb begin
      half = '0;
      quarter = '0;
      eighth = '0;
      for (int unsigned q = 0; q < 2; q++) begin
        if (read_part[0] == q[0]) half = slices[8*((q*VLENB+LANE_REG_BYTES*l)>>1)+:LANE_BEAT_BITS];
      end
      for (int unsigned q = 0; q < 4; q++) begin
        if (read_part[1:0] == q[1:0]) begin
          quarter = slices[8*((q*VLENB+LANE_REG_BYTES*l)>>2)+:LANE_BEAT_BITS/2];
        end
      end
      for (int unsigned q = 0; q < 8; q++) begin
        if (read_part == q[2:0])
          eighth = slices[8*((q*VLENB+LANE_REG_BYTES*l)>>3)+:LANE_BEAT_BITS/4];
      end
    end

    // Byte t of slot e takes narrow byte t of source element e. The upper
    // bytes of each slot are zero, and the datapath ignores them.
    always_comb begin
      spread[l] = '0;
      for (int unsigned d = 0; d < LANE_REG_BYTES; d++) begin
        for (int unsigned s = 1; s < 4; s++) begin
          for (int unsigned f = 1; f <= s; f++) begin
            int unsigned narrow;
            int unsigned index;
            narrow = (1 << s) >> f;
            index  = (d >> s) * narrow + d % (1 << s);
            if (read_sew == sew_e'(s) && read_factor_log == 2'(f) && d % (1 << s) < narrow) begin
              unique case (f)
                1: spread[l][8*d+:8] = half[8*index+:8];
                2: spread[l][8*d+:8] = quarter[8*index+:8];
                default: spread[l][8*d+:8] = eighth[8*index+:8];
              endcase
            end
          end
        end
      end
    end
  end

  // OPERAND HOLD
  // Each pipe starts a micro-op at most every other cycle, so one register
  // per pipe holds both beats until beat 1 leaves X.
  logic [INT_PIPES-1:0] hold_valid;
  logic [INT_PIPES-1:0] hold_beat;
  logic [LANES-1:0][SLICE_BITS-1:0] hold_b[INT_PIPES];

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_valid <= '0;
      hold_beat  <= '0;
    end else begin
      for (int unsigned p = 0; p < INT_PIPES; p++) begin
        if (read_valid && read_pipe == 1'(p)) begin
          hold_valid[p] <= 1'b1;
          hold_beat[p]  <= 1'b0;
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
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      if (read_valid && read_pipe == 1'(p)) hold_b[p] <= spread;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < INT_PIPES; p++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        operand_b[p][l] = hold_beat[p] ? hold_b[p][l][LANE_BEAT_BITS+:LANE_BEAT_BITS]
                                       : hold_b[p][l][0+:LANE_BEAT_BITS];
      end
    end
  end

  assign operand_valid = hold_valid;

endmodule
