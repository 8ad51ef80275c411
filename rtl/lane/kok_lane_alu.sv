// Element-wise integer datapath of one lane beat at every SEW.
module kok_lane_alu
  import kok_pkg::*;
  import kok_exec_pkg::*;
(
    input  op_e                       op,
    input  sew_e                      sew,
    input  logic [LANE_BEAT_BITS-1:0] a,       // vs1 or scalar
    input  logic [LANE_BEAT_BITS-1:0] b,       // vs2
    input  logic [    LANE_BYTES-1:0] select,  // v0 bit of each byte's element
    output logic [LANE_BEAT_BITS-1:0] result
);

  logic [LANE_BEAT_BITS-1:0] by_width[4];

  for (genvar w = 0; w < 4; w++) begin : g_width
    localparam int unsigned EW = 8 << w;
    localparam int unsigned SHIFT_W = 3 + w;

    for (genvar e = 0; e < LANE_BEAT_BITS / EW; e++) begin : g_elem
      logic [EW-1:0] ea;
      logic [EW-1:0] eb;
      logic [EW-1:0] lhs;
      logic [EW-1:0] rhs;
      logic          carry_in;
      logic [EW-1:0] sum;
      logic          carry_out;
      logic          b_below_a;
      logic          b_less_a;
      logic [EW-1:0] value;

      assign ea = a[e*EW+:EW];
      assign eb = b[e*EW+:EW];

      // ADDER OPERANDS
      // Compares use b - a, so min and max share the adder with subtract.
      always_comb begin
        unique case (op)
          OP_ADD: begin
            lhs = eb;
            rhs = ea;
            carry_in = 1'b0;
          end
          OP_RSUB: begin
            lhs = ea;
            rhs = ~eb;
            carry_in = 1'b1;
          end
          default: begin
            lhs = eb;
            rhs = ~ea;
            carry_in = 1'b1;
          end
        endcase
      end

      assign {carry_out, sum} = {1'b0, lhs} + {1'b0, rhs} + (EW + 1)'(carry_in);
      assign b_below_a = !carry_out;
      assign b_less_a = (eb[EW-1] != ea[EW-1]) ? eb[EW-1] : sum[EW-1];

      // RESULT
      always_comb begin
        unique case (op)
          OP_ADD, OP_SUB, OP_RSUB: value = sum;
          OP_AND: value = ea & eb;
          OP_OR: value = ea | eb;
          OP_XOR: value = ea ^ eb;
          OP_SLL: value = eb << ea[SHIFT_W-1:0];
          OP_SRL: value = eb >> ea[SHIFT_W-1:0];
          OP_SRA: value = EW'($signed(eb) >>> ea[SHIFT_W-1:0]);
          OP_MINU: value = b_below_a ? eb : ea;
          OP_MIN: value = b_less_a ? eb : ea;
          OP_MAXU: value = b_below_a ? ea : eb;
          OP_MAX: value = b_less_a ? ea : eb;
          OP_MERGE: value = select[e*EW/8] ? ea : eb;
          OP_MV: value = ea;
          default: value = '0;
        endcase
      end

      assign by_width[w][e*EW+:EW] = value;
    end
  end

  assign result = by_width[sew];

endmodule
