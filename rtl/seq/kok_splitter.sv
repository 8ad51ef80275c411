// Micro-op splitter, one micro-op per cycle from a decoded instruction.
module kok_splitter
  import kok_pkg::*;
  import kok_seq_pkg::*;
(
    input  logic clk,
    input  logic rst,
    input  logic flush,
    input  logic in_valid,
    output logic in_ready,
    input  dec_t in_dec,
    output logic out_valid,
    input  logic out_ready,
    output uop_t out_uop,
    output logic busy
);

  function automatic logic [AREG_W-1:0] offset(reg_step_t step, logic [UOP_IDX_W-1:0] register);
    if (step.fixed) return '0;
    if (step.down) return AREG_W'(register >> step.amount);
    return AREG_W'(register) << step.amount;
  endfunction

  // INSTRUCTION REGISTER
  dec_t                 hold;
  logic                 hold_valid;
  logic [UOP_IDX_W-1:0] count;  // micro-op index
  logic [UOP_IDX_W-1:0] position;  // register within the field
  logic [UOP_IDX_W-1:0] range;  // element range within the register
  logic [UOP_IDX_W-1:0] field;
  logic [   AREG_W-1:0] field_base;  // first register of the field
  logic                 emit;
  logic                 last;
  logic                 field_end;
  logic                 range_end;

  assign emit = hold_valid && (!out_valid || out_ready);
  assign last = count == hold.last_index;
  assign field_end = position == UOP_IDX_W'((4'd1 << hold.regs_log) - 4'd1);
  assign range_end = range == hold.range_last;
  assign in_ready = !hold_valid || (emit && last);
  assign busy = hold_valid || out_valid;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      hold_valid <= 1'b0;
    end else if (in_ready) begin
      hold_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) hold <= in_dec;
  end

  always_ff @(posedge clk) begin
    if (rst || (in_valid && in_ready)) begin
      count      <= '0;
      position   <= '0;
      range      <= '0;
      field      <= '0;
      field_base <= '0;
    end else if (emit) begin
      count <= count + 1'b1;
      if (!range_end) begin
        range <= range + 1'b1;
      end else if (field_end) begin
        range      <= '0;
        position   <= '0;
        field      <= field + 1'b1;
        field_base <= field_base + (AREG_W'(1) << hold.regs_log);
      end else begin
        range    <= '0;
        position <= position + 1'b1;
      end
    end
  end

  // MICRO-OP BUILD
  uop_t            uop;
  logic [VL_W-1:0] elem_base;
  logic [VL_W-1:0] elem_end;
  logic [VL_W-1:0] range_base;
  logic [VL_W-1:0] range_stop;

  assign elem_base  = VL_W'(position) << hold.elem_shift;
  assign elem_end   = VL_W'({1'b0, position} + 1'b1) << hold.elem_shift;
  assign range_base = elem_base + (VL_W'(range) << hold.range_log);
  assign range_stop = range_base + (VL_W'(1) << hold.range_log);

  always_comb begin
    uop = hold.tmpl;
    uop.first = count == '0;
    uop.last = last;
    uop.index = count;
    uop.field = field;
    uop.dst_chain = (hold.chain && !last) || (hold.pairs && range == '0);
    uop.elem_base = hold.ranges ? range_base : elem_base;

    if (hold.tmpl.dst_valid) begin
      uop.dst = hold.tmpl.dst + offset(hold.dst_step, position) +
          (hold.dst_by_field ? field_base : '0);
    end
    if (hold.tmpl.src1_valid) begin
      uop.src1 = hold.tmpl.src1 + (hold.src1_by_elem ? AREG_W'(range_base >> hold.index_shift)
                                                     : offset(hold.src1_step, position));
    end
    if (hold.tmpl.src2_valid) begin
      uop.src2 = hold.tmpl.src2 + offset(hold.src2_step, position) +
          (hold.pairs ? AREG_W'(range) : '0);
    end
    if (hold.tmpl.src3_valid) begin
      uop.src3 = hold.tmpl.src3 + offset(hold.src3_step, position) +
          (hold.src3_by_field ? field_base : '0);
    end

    if (hold.tmpl.group_valid)
      uop.group_base = hold.tmpl.group_base + offset(hold.group_step, position);

    // A segment store micro-op covers the segments from elem_base up to its own vl.
    if (hold.ranges && range_stop < hold.tmpl.vl) uop.vl = range_stop;

    uop.old_valid = hold.tmpl.dst_valid && (hold.force_old || (hold.pairs && range != '0)
                 || hold.tmpl.vstart > elem_base || hold.tmpl.vl < elem_end);
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_valid <= 1'b0;
    end else if (emit) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) out_uop <= uop;
  end

endmodule
