// One 64-bit barrel shifter whose elements are cut at the boundaries of SEW.
module kok_lane_shifter
  import kok_pkg::*;
(
    input  sew_e                      sew,
    input  logic [LANE_BEAT_BITS-1:0] value,
    input  logic [LANE_BEAT_BITS-1:0] amount,      // low log2(SEW) bits of each element
    input  logic                      left,
    input  logic                      arithmetic,  // right shifts only
    output logic [LANE_BEAT_BITS-1:0] result
);

  localparam int unsigned BITS = LANE_BEAT_BITS;
  localparam int unsigned BYTES = LANE_BEAT_BITS / 8;
  localparam int unsigned STAGES = $clog2(BITS);

  typedef logic [STAGES-1:0] distance_t;

  logic [STAGES-1:0] position_mask;  // SEW - 1
  distance_t byte_distance[BYTES];
  distance_t distance[BYTES];

  function automatic logic [BITS-1:0] reverse(logic [BITS-1:0] bits);
    logic [BITS-1:0] reversed;
    for (int unsigned j = 0; j < BITS; j++) reversed[j] = bits[BITS-1-j];
    return reversed;
  endfunction

  assign position_mask = STAGES'((8 << sew) - 1);

  // DISTANCE PER BYTE
  // Left shifts run through the right shifter on the reversed beat, where
  // byte i holds the bits of byte BYTES-1-i.
  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      logic [$clog2(BYTES)-1:0] base;
      base = $clog2(BYTES)'(i & ~((1 << sew) - 1));
      byte_distance[i] = amount[8*base+:STAGES] & position_mask;
    end
    for (int unsigned i = 0; i < BYTES; i++) begin
      distance[i] = left ? byte_distance[BYTES-1-i] : byte_distance[i];
    end
  end

  // RIGHT SHIFT STAGES
  always_comb begin
    logic [BITS-1:0] current;
    logic [BITS-1:0] next;
    current = left ? reverse(value) : value;
    for (int unsigned k = 0; k < STAGES; k++) begin
      for (int unsigned j = 0; j < BITS; j++) begin
        logic [STAGES-1:0] position;
        logic              in_element;
        logic              fill;
        position = STAGES'(j) & position_mask;
        in_element = (STAGES + 1)'(position) + (STAGES + 1)'(1 << k) <= (STAGES + 1)'(position_mask);
        fill = arithmetic && !left && current[STAGES'(j)|position_mask];
        if (!distance[j/8][k]) next[j] = current[j];
        else if (in_element && j + (1 << k) < BITS) next[j] = current[(j+(1<<k))%BITS];
        else next[j] = fill;
      end
      current = next;
    end
    result = left ? reverse(current) : current;
  end

endmodule
