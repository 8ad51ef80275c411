// Iterative divider of one lane beat, one element at a time with a latency fixed by SEW.
module kok_lane_div
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                      start,  // accepted while not busy
    input logic                      flush,  // drops the beat in progress
    input op_e                       op,
    input sew_e                      sew,
    input logic [LANE_BEAT_BITS-1:0] a,      // vs1 or scalar, the divisor
    input logic [LANE_BEAT_BITS-1:0] b,      // vs2, the dividend

    output logic                      busy,
    output logic                      done,   // one cycle, result valid
    output logic [LANE_BEAT_BITS-1:0] result
);

  localparam int unsigned BITS = LANE_BEAT_BITS;
  localparam int unsigned COUNT_W = $clog2(BITS);
  localparam int unsigned ELEMENT_W = $clog2(BITS / 8);

  typedef logic [BITS-1:0] beat_t;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_SETUP,    // magnitudes of the next element
    DIV_ITERATE,  // one quotient bit per cycle
    DIV_FINISH    // signs restored, element stored
  } div_state_e;

  // Low size bits of x, sign-extended or zero-extended to the beat.
  function automatic beat_t element_value(beat_t x, sew_e size, logic sign);
    beat_t value;
    for (int unsigned j = 0; j < BITS; j++) begin
      value[j] = j < (8 << size) ? x[j] : sign && x[(8<<size)-1];
    end
    return value;
  endfunction

  // Shifts the beat down by one element of size, filling the top with
  // fill's low element.
  function automatic beat_t shift_element(beat_t x, beat_t fill, sew_e size);
    unique case (size)
      SEW_8:   return {fill[7:0], x[BITS-1:8]};
      SEW_16:  return {fill[15:0], x[BITS-1:16]};
      SEW_32:  return {fill[31:0], x[BITS-1:32]};
      default: return fill;
    endcase
  endfunction

  // CONTROL
  div_state_e state;
  logic [COUNT_W-1:0] iteration;
  logic [ELEMENT_W-1:0] element;
  logic last_iteration;
  logic last_element;
  sew_e element_sew;
  logic signed_op;
  logic remainder_op;

  assign last_iteration = iteration == COUNT_W'((8 << element_sew) - 1);
  assign last_element   = element == ELEMENT_W'((BITS >> (3 + element_sew)) - 1);

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      state <= DIV_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        DIV_IDLE: if (start) state <= DIV_SETUP;
        DIV_SETUP: state <= DIV_ITERATE;
        DIV_ITERATE: if (last_iteration) state <= DIV_FINISH;
        DIV_FINISH: begin
          state <= last_element ? DIV_IDLE : DIV_SETUP;
          done  <= last_element;
        end
        default: state <= DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == DIV_IDLE && start) begin
      element_sew <= sew;
      signed_op <= op == OP_DIV || op == OP_REM;
      remainder_op <= op == OP_REMU || op == OP_REM;
      element <= '0;
    end else if (state == DIV_FINISH) begin
      element <= element + 1'b1;
    end
    iteration <= state == DIV_ITERATE ? iteration + 1'b1 : '0;
  end

  assign busy = state != DIV_IDLE;

  // OPERANDS
  // Both operand beats move down by one element as each element finishes,
  // so the element in work is always the lowest.
  beat_t dividends;
  beat_t divisors;

  always_ff @(posedge clk) begin
    if (state == DIV_IDLE && start) begin
      dividends <= b;
      divisors  <= a;
    end else if (state == DIV_FINISH) begin
      dividends <= shift_element(dividends, '0, element_sew);
      divisors  <= shift_element(divisors, '0, element_sew);
    end
  end

  // ELEMENT SETUP
  // The loop divides magnitudes. The dividend is aligned to the top of the
  // shift register, whose low end collects the quotient bits.
  beat_t dividend;
  beat_t divisor;
  logic  dividend_negative;
  logic  divisor_negative;
  beat_t quotient_shift;  // dividend bits out at the top, quotient bits in
  beat_t divisor_magnitude;
  beat_t partial;  // below the divisor
  logic  negate_quotient;
  logic  negate_remainder;
  logic  divide_by_zero;

  assign dividend = element_value(dividends, element_sew, signed_op);
  assign divisor = element_value(divisors, element_sew, signed_op);
  assign dividend_negative = signed_op && dividend[BITS-1];
  assign divisor_negative = signed_op && divisor[BITS-1];

  // SHARED ADDER
  // One adder negates the dividend in setup, subtracts the divisor in each
  // iteration and negates the result in finish. A second one negates the
  // divisor in setup.
  beat_t chosen;
  logic negate_chosen;
  beat_t main_x;
  beat_t main_y;
  beat_t main_sum;
  beat_t divisor_negated;
  logic [BITS/8-1:0] main_carry;
  logic [BITS/8-1:0] unused_carry;

  assign chosen = remainder_op ? partial : quotient_shift;
  assign negate_chosen = remainder_op ? negate_remainder : negate_quotient;

  always_comb begin
    unique case (state)
      DIV_SETUP: begin
        main_x = ~dividend;
        main_y = '0;
      end
      DIV_ITERATE: begin
        main_x = {partial[BITS-2:0], quotient_shift[BITS-1]};
        main_y = ~divisor_magnitude;
      end
      default: begin
        main_x = ~chosen;
        main_y = '0;
      end
    endcase
  end

  kok_lane_adder u_main_add (
      .sew      (SEW_64),
      .x        (main_x),
      .y        (main_y),
      .carry_in ('1),
      .sum      (main_sum),
      .carry_out(main_carry)
  );

  kok_lane_adder u_divisor_negate (
      .sew      (SEW_64),
      .x        (~divisor),
      .y        ('0),
      .carry_in ('1),
      .sum      (divisor_negated),
      .carry_out(unused_carry)
  );

  // ITERATION
  // After k iterations the partial remainder holds at most k dividend bits,
  // so shifted left it still fits 64 bits and the carry alone decides.
  logic fits;

  assign fits = main_carry[BITS/8-1];

  always_ff @(posedge clk) begin
    if (state == DIV_SETUP) begin
      quotient_shift <= (dividend_negative ? main_sum : dividend) << (BITS - (8 << element_sew));
      divisor_magnitude <= divisor_negative ? divisor_negated : divisor;
      partial <= '0;
      negate_quotient <= dividend_negative ^ divisor_negative;
      negate_remainder <= dividend_negative;
      divide_by_zero <= divisor == '0;
    end else if (state == DIV_ITERATE) begin
      quotient_shift <= {quotient_shift[BITS-2:0], fits};
      partial <= fits ? main_sum : {partial[BITS-2:0], quotient_shift[BITS-1]};
    end
  end

  // ELEMENT FINISH
  // Division by zero returns all ones whatever the signs. The signed
  // overflow case needs no exception, because the magnitude of the quotient
  // is the most negative value itself.
  beat_t element_result;

  always_comb begin
    if (!remainder_op && divide_by_zero) element_result = '1;
    else if (negate_chosen) element_result = main_sum;
    else element_result = chosen;
  end

  always_ff @(posedge clk) begin
    if (state == DIV_FINISH) result <= shift_element(result, element_result, element_sew);
  end

endmodule
