// One 64-bit adder whose carry chain is cut at the element boundaries of SEW.
module kok_lane_adder
  import kok_pkg::*;
#(
    parameter bit LATE_CARRY = 1'b0  // carry_in is late and the same on every byte of an element
) (
    input  sew_e                        sew,
    input  logic [  LANE_BEAT_BITS-1:0] x,
    input  logic [  LANE_BEAT_BITS-1:0] y,
    input  logic [LANE_BEAT_BITS/8-1:0] carry_in,  // read at the lowest byte of each element
    output logic [  LANE_BEAT_BITS-1:0] sum,
    output logic [LANE_BEAT_BITS/8-1:0] carry_out  // valid at the top byte of each element
);

  localparam int unsigned BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned SLOT = 9;  // a spacer bit below every byte
  localparam int unsigned WIDE = BYTES * SLOT + 1;

  // A spacer of (1, 0) passes the carry from the byte below. A spacer of
  // (c, c) stops it and starts the element with carry c, and its sum bit is
  // the carry out of the element below.
  logic [ WIDE-1:0] wide_x;
  logic [ WIDE-1:0] wide_y;
  logic [ WIDE-1:0] wide_sum;
  logic [BYTES-1:0] element_start;

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      element_start[i] = (i & ((1 << sew) - 1)) == 0;
      wide_x[SLOT*i] = element_start[i] ? (LATE_CARRY ? 1'b0 : carry_in[i]) : 1'b1;
      wide_y[SLOT*i] = element_start[i] ? (LATE_CARRY ? 1'b0 : carry_in[i]) : 1'b0;
      wide_x[SLOT*i+1+:8] = x[8*i+:8];
      wide_y[SLOT*i+1+:8] = y[8*i+:8];
    end
    wide_x[WIDE-1] = 1'b0;
    wide_y[WIDE-1] = 1'b0;
  end

  // CARRY PREFIX
  // The carry network is written out as Kogge-Stone, so its depth stays at
  // log2(WIDE) levels whatever synthesis does with a 73-bit add.
  localparam int unsigned LEVELS = $clog2(WIDE);

  logic [WIDE-1:0] generate_bit;
  logic [WIDE-1:0] propagate_bit;
  logic [WIDE-1:0] group_generate [LEVELS+1];
  logic [WIDE-1:0] group_propagate[LEVELS+1];
  logic [WIDE-2:0] carry;  // out of each prefix position

  assign generate_bit = wide_x & wide_y;
  assign propagate_bit = wide_x ^ wide_y;
  assign group_generate[0] = generate_bit;
  assign group_propagate[0] = propagate_bit;

  for (genvar k = 0; k < LEVELS; k++) begin : g_prefix
    localparam int unsigned SPAN = 1 << k;

    for (genvar i = 0; i < WIDE; i++) begin : g_bit
      if (i >= SPAN) begin : g_combine
        assign group_generate[k+1][i] = group_generate[k][i] |
            (group_propagate[k][i] & group_generate[k][i-SPAN]);
        assign group_propagate[k+1][i] = group_propagate[k][i] & group_propagate[k][i-SPAN];
      end else begin : g_keep
        assign group_generate[k+1][i]  = group_generate[k][i];
        assign group_propagate[k+1][i] = group_propagate[k][i];
      end
    end
  end

  // LATE CARRY
  // A late carry_in skips the prefix network. A second generate network
  // starts every element with a carry of one, and each element then picks
  // between the two carries by its own carry_in.
  if (LATE_CARRY) begin : g_late
    logic [WIDE-1:0] generate_one;
    logic [WIDE-1:0] carry_one[LEVELS+1];
    logic [WIDE-2:0] carry_select;

    always_comb begin
      generate_one = generate_bit;
      for (int unsigned i = 0; i < BYTES; i++) begin
        if (element_start[i]) generate_one[SLOT*i] = 1'b1;
        carry_select[SLOT*i+:SLOT] = {SLOT{carry_in[i]}};
      end
    end

    assign carry_one[0] = generate_one;

    for (genvar k = 0; k < LEVELS; k++) begin : g_prefix_one
      localparam int unsigned SPAN = 1 << k;

      for (genvar i = 0; i < WIDE; i++) begin : g_bit
        if (i >= SPAN) begin : g_combine
          assign carry_one[k+1][i] = carry_one[k][i] |
              (group_propagate[k][i] & carry_one[k][i-SPAN]);
        end else begin : g_keep
          assign carry_one[k+1][i] = carry_one[k][i];
        end
      end
    end

    assign carry = carry_select & carry_one[LEVELS][WIDE-2:0]
        | ~carry_select & group_generate[LEVELS][WIDE-2:0];
  end else begin : g_early
    assign carry = group_generate[LEVELS][WIDE-2:0];
  end

  assign wide_sum = propagate_bit ^ {carry, 1'b0};

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      sum[8*i+:8]  = wide_sum[SLOT*i+1+:8];
      carry_out[i] = wide_sum[SLOT*(i+1)];
    end
  end

endmodule
