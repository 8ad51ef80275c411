// Testbench of the lane ALU, fixed-point, multiply and divide units against the reference package.
module kok_lanedp_tb;

  import kok_pkg::*;
  import lane_ref_pkg::*;

  localparam int unsigned CORNERS = 8;
  localparam int unsigned PAIRS = CORNERS * CORNERS;
  localparam int unsigned RANDOM_BEATS = 48;  // per op, SEW and rounding mode
  localparam int unsigned DIVIDE_RANDOM_BEATS = 12;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned DIVIDE_TIMEOUT = 200;

  typedef struct {
    op_e         op;
    sew_e        sew;
    vxrm_e       vxrm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] addend;
    logic [7:0]  select;
    logic        masked;
    beat_t       expected;
  } job_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst;
  always #5 clk = !clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // UNITS
  op_e alu_op;
  sew_e alu_sew;
  logic [63:0] alu_a;
  logic [63:0] alu_b;
  logic [7:0] alu_select;
  logic alu_masked;
  logic [63:0] alu_result;
  logic [7:0] alu_mask_bits;

  kok_lane_alu u_alu (
      .op       (alu_op),
      .sew      (alu_sew),
      .a        (alu_a),
      .b        (alu_b),
      .select   (alu_select),
      .masked   (alu_masked),
      .result   (alu_result),
      .mask_bits(alu_mask_bits)
  );

  logic fxp_valid;
  op_e fxp_op;
  sew_e fxp_sew;
  vxrm_e fxp_vxrm;
  logic [63:0] fxp_a;
  logic [63:0] fxp_b;
  logic [7:0] fxp_select;
  logic [63:0] fxp_result;
  logic [7:0] fxp_saturated;

  kok_lane_fxp u_fxp (
      .clk      (clk),
      .valid    (fxp_valid),
      .op       (fxp_op),
      .sew      (fxp_sew),
      .vxrm     (fxp_vxrm),
      .a        (fxp_a),
      .b        (fxp_b),
      .select   (fxp_select),
      .result   (fxp_result),
      .saturated(fxp_saturated)
  );

  logic mac_valid;
  op_e mac_op;
  sew_e mac_sew;
  vxrm_e mac_vxrm;
  logic [63:0] mac_a;
  logic [63:0] mac_b;
  logic [63:0] mac_addend;
  logic [63:0] mac_result;
  logic [7:0] mac_saturated;

  kok_lane_mac u_mac (
      .clk      (clk),
      .rst      (rst),
      .valid    (mac_valid),
      .op       (mac_op),
      .sew      (mac_sew),
      .vxrm     (mac_vxrm),
      .a        (mac_a),
      .b        (mac_b),
      .addend   (mac_addend),
      .result   (mac_result),
      .saturated(mac_saturated)
  );

  logic div_start;
  logic div_flush;
  op_e div_op;
  sew_e div_sew;
  logic [63:0] div_a;
  logic [63:0] div_b;
  logic div_busy;
  logic div_done;
  logic [63:0] div_result;

  kok_lane_div u_div (
      .clk   (clk),
      .rst   (rst),
      .start (div_start),
      .flush (div_flush),
      .op    (div_op),
      .sew   (div_sew),
      .a     (div_a),
      .b     (div_b),
      .busy  (div_busy),
      .done  (div_done),
      .result(div_result)
  );

  // STIMULUS
  // Corner values of a field: zero, one, two, all ones, the signed extremes
  // and their neighbour, and one random value.
  function automatic logic [63:0] corner(int unsigned index, int unsigned width);
    logic [63:0] ones;
    logic [63:0] minimum;
    ones = width >= 64 ? '1 : (64'd1 << width) - 1;
    minimum = 64'd1 << (width - 1);
    unique case (index % CORNERS)
      0: return '0;
      1: return 64'd1;
      2: return ones;
      3: return minimum;
      4: return minimum - 1;
      5: return minimum + 1;
      6: return 64'd2;
      default: return {$urandom, $urandom} & ones;
    endcase
  endfunction

  function automatic logic [63:0] random_field(int unsigned width);
    logic [63:0] ones;
    ones = width >= 64 ? '1 : (64'd1 << width) - 1;
    if ($urandom_range(3) == 0) return corner($urandom_range(CORNERS - 1), width);
    return {$urandom, $urandom} & ones;
  endfunction

  // A field of width bits in the low part of each slot, random bits above.
  function automatic logic [63:0] place(logic [63:0] beat, int unsigned slot, int unsigned element,
                                        logic [63:0] field, int unsigned width);
    logic [63:0] slot_mask;
    logic [63:0] field_mask;
    logic [63:0] value;
    slot_mask = slot >= 64 ? '1 : (64'd1 << slot) - 1;
    field_mask = width >= 64 ? '1 : (64'd1 << width) - 1;
    value = ({$urandom, $urandom} & slot_mask & ~field_mask) | (field & field_mask);
    return (beat & ~(slot_mask << (slot * element))) | (value << (slot * element));
  endfunction

  function automatic logic is_multiply_add(op_e op);
    return op inside {OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB, OP_WMACCU, OP_WMACC, OP_WMACCSU,
                      OP_WMACCUS};
  endfunction

  // Directed beat k covers corner pairs k*elements onwards. Random beats
  // draw every field apart.
  function automatic job_t make_job(op_e op, sew_e sew, vxrm_e vxrm, int unsigned k,
                                    logic directed);
    job_t job;
    int unsigned w;
    int unsigned slot;
    int unsigned a_width;
    int unsigned b_width;
    int unsigned addend_width;
    w = 8 << sew;
    slot = (is_widening(op) || is_narrowing(op)) ? 2 * w : w;
    a_width = w;
    b_width = (wide_vs2(op) || is_narrowing(op)) ? 2 * w : w;
    if (op inside {OP_ZEXT2, OP_SEXT2}) b_width = w / 2;
    if (op inside {OP_ZEXT4, OP_SEXT4}) b_width = w / 4;
    if (op inside {OP_ZEXT8, OP_SEXT8}) b_width = w / 8;
    addend_width = is_widening(op) ? 2 * w : w;
    if (multiplies_vd(op)) b_width = w;
    job.op = op;
    job.sew = sew;
    job.vxrm = vxrm;
    job.a = {$urandom, $urandom};
    job.b = {$urandom, $urandom};
    job.addend = {$urandom, $urandom};
    job.select = '0;
    job.masked = 1'($urandom_range(1));
    for (int unsigned e = 0; e < 64 / slot; e++) begin
      int unsigned pair;
      logic        v0;
      pair = k * (64 / slot) + e;
      if (directed) begin
        job.a = place(job.a, slot, e, corner(pair % CORNERS, a_width), a_width);
        job.b = place(job.b, slot, e, corner((pair / CORNERS) % CORNERS, b_width), b_width);
        job.addend =
            place(job.addend, slot, e, corner(pair / PAIRS + e, addend_width), addend_width);
      end else begin
        job.a = place(job.a, slot, e, random_field(a_width), a_width);
        job.b = place(job.b, slot, e, random_field(b_width), b_width);
        job.addend = place(job.addend, slot, e, random_field(addend_width), addend_width);
      end
      v0 = 1'($urandom_range(1));
      for (int unsigned i = 0; i < slot / 8; i++) job.select[e*slot/8+i] = v0;
    end
    job.expected = ref_beat(op, sew, job.a, job.b, job.select, job.masked, vxrm, job.addend);
    return job;
  endfunction

  // CHECKING
  task automatic check(string unit, job_t job, logic [63:0] result, logic [7:0] mask_bits,
                       logic [7:0] saturated);
    logic match;
    // Mask ops are judged on their mask bits alone, and other ops on their
    // result and saturation bytes.
    if (is_mask_result(job.op)) match = mask_bits === job.expected.mask_bits;
    else match = result === job.expected.result && saturated === job.expected.saturated;
    if (match) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("FAIL %s %s sew %0d vxrm %0d a %h b %h addend %h select %b masked %b", unit,
                 job.op.name(), 8 << job.sew, job.vxrm, job.a, job.b, job.addend, job.select,
                 job.masked);
        $display("     got result %h mask %b saturated %b, expected %h mask %b saturated %b",
                 result, mask_bits, saturated, job.expected.result, job.expected.mask_bits,
                 job.expected.saturated);
      end
    end
  endtask

  // OPERATION LISTS
  function automatic logic legal(op_e op, sew_e sew);
    if ((is_widening(op) || is_narrowing(op)) && sew == SEW_64) return 1'b0;
    if (op inside {OP_MULH, OP_MULHU, OP_MULHSU, OP_SMUL} && sew == SEW_64) return 1'b0;
    if (op inside {OP_ZEXT2, OP_SEXT2} && sew == SEW_8) return 1'b0;
    if (op inside {OP_ZEXT4, OP_SEXT4} && sew < SEW_32) return 1'b0;
    if (op inside {OP_ZEXT8, OP_SEXT8} && sew != SEW_64) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic uses_vxrm(op_e op);
    return op inside {OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB, OP_SSRL, OP_SSRA, OP_NCLIPU, OP_NCLIP,
                      OP_SMUL};
  endfunction

  op_e shared_ops[$] = '{
      OP_ADD,
      OP_SUB,
      OP_RSUB,
      OP_AND,
      OP_OR,
      OP_XOR,
      OP_SLL,
      OP_SRL,
      OP_SRA,
      OP_MINU,
      OP_MIN,
      OP_MAXU,
      OP_MAX,
      OP_MERGE,
      OP_MV
  };
  op_e alu_ops[$] = '{
      OP_ADC,
      OP_SBC,
      OP_MADC,
      OP_MSBC,
      OP_MSEQ,
      OP_MSNE,
      OP_MSLTU,
      OP_MSLT,
      OP_MSLEU,
      OP_MSLE,
      OP_MSGTU,
      OP_MSGT,
      OP_MAND,
      OP_MNAND,
      OP_MANDN,
      OP_MXOR,
      OP_MOR,
      OP_MNOR,
      OP_MORN,
      OP_MXNOR,
      OP_MV_S_X,
      OP_WADDU,
      OP_WADD,
      OP_WSUBU,
      OP_WSUB,
      OP_WADDU_W,
      OP_WADD_W,
      OP_WSUBU_W,
      OP_WSUB_W,
      OP_ZEXT2,
      OP_ZEXT4,
      OP_ZEXT8,
      OP_SEXT2,
      OP_SEXT4,
      OP_SEXT8,
      OP_NSRL,
      OP_NSRA
  };
  op_e fxp_ops[$] = '{
      OP_SADDU,
      OP_SADD,
      OP_SSUBU,
      OP_SSUB,
      OP_AADDU,
      OP_AADD,
      OP_ASUBU,
      OP_ASUB,
      OP_SSRL,
      OP_SSRA,
      OP_NCLIPU,
      OP_NCLIP
  };
  op_e mac_ops[$] = '{
      OP_MUL,
      OP_MULH,
      OP_MULHU,
      OP_MULHSU,
      OP_MACC,
      OP_NMSAC,
      OP_MADD,
      OP_NMSUB,
      OP_WMUL,
      OP_WMULU,
      OP_WMULSU,
      OP_WMACCU,
      OP_WMACC,
      OP_WMACCSU,
      OP_WMACCUS,
      OP_SMUL
  };
  op_e div_ops[$] = '{OP_DIVU, OP_DIV, OP_REMU, OP_REM};

  // Directed beats for every corner pair, then random beats, for every
  // legal SEW and every rounding mode the op reads.
  function automatic void build_jobs(ref job_t jobs[$], input op_e ops[$],
                                     input int unsigned random_beats);
    foreach (ops[n]) begin
      for (int s = 0; s < 4; s++) begin
        sew_e sew;
        int unsigned slot;
        sew = sew_e'(s);
        if (!legal(ops[n], sew)) continue;
        slot = (is_widening(ops[n]) || is_narrowing(ops[n])) ? 16 << s : 8 << s;
        for (int x = 0; x < (uses_vxrm(ops[n]) ? 4 : 1); x++) begin
          for (int unsigned k = 0; k < PAIRS * slot / 64; k++) begin
            jobs.push_back(make_job(ops[n], sew, vxrm_e'(x), k, 1'b1));
          end
          for (int unsigned k = 0; k < random_beats; k++) begin
            jobs.push_back(make_job(ops[n], sew, vxrm_e'(x), k, 1'b0));
          end
        end
      end
    end
  endfunction

  // ALU
  task automatic run_alu(job_t jobs[$]);
    foreach (jobs[n]) begin
      @(negedge clk);
      alu_op = jobs[n].op;
      alu_sew = jobs[n].sew;
      alu_a = jobs[n].a;
      alu_b = jobs[n].b;
      alu_select = jobs[n].select;
      alu_masked = jobs[n].masked;
      #1 check("alu", jobs[n], alu_result, alu_mask_bits, '0);
    end
  endtask

  // FIXED POINT
  // One beat per cycle, with an idle cycle now and then, each checked one
  // cycle after it was driven.
  task automatic run_fxp(job_t jobs[$]);
    job_t in_w;
    logic w_valid = 1'b0;
    int unsigned n = 0;
    while (n < jobs.size() || w_valid) begin
      @(negedge clk);
      if (w_valid) check("fxp", in_w, fxp_result, '0, fxp_saturated);
      w_valid = 1'b0;
      fxp_valid = 1'b0;
      fxp_a = {$urandom, $urandom};
      fxp_b = {$urandom, $urandom};
      if (n < jobs.size() && $urandom_range(7) != 0) begin
        in_w = jobs[n];
        w_valid = 1'b1;
        fxp_valid = 1'b1;
        fxp_op = jobs[n].op;
        fxp_sew = jobs[n].sew;
        fxp_vxrm = jobs[n].vxrm;
        fxp_a = jobs[n].a;
        fxp_b = jobs[n].b;
        fxp_select = jobs[n].select;
        n++;
      end
    end
  endtask

  // MULTIPLY-ACCUMULATE
  // The addend follows its beat by one cycle and the result by two.
  task automatic run_mac(job_t jobs[$]);
    job_t in_m2;
    job_t in_m3;
    logic m2_valid = 1'b0;
    logic m3_valid = 1'b0;
    int unsigned n = 0;
    while (n < jobs.size() || m2_valid || m3_valid) begin
      @(negedge clk);
      if (m3_valid) check("mac", in_m3, mac_result, '0, mac_saturated);
      mac_addend = m2_valid ? in_m2.addend : {$urandom, $urandom};
      in_m3 = in_m2;
      m3_valid = m2_valid;
      m2_valid = 1'b0;
      mac_valid = 1'b0;
      mac_a = {$urandom, $urandom};
      mac_b = {$urandom, $urandom};
      if (n < jobs.size() && $urandom_range(7) != 0) begin
        in_m2 = jobs[n];
        m2_valid = 1'b1;
        mac_valid = 1'b1;
        mac_op = jobs[n].op;
        mac_sew = jobs[n].sew;
        mac_vxrm = jobs[n].vxrm;
        mac_a = jobs[n].a;
        mac_b = jobs[n].b;
        n++;
      end
    end
  endtask

  // DIVIDER
  function automatic int unsigned divide_latency(sew_e sew);
    int unsigned w = 8 << sew;
    return (64 / w) * (w + 2) + 1;
  endfunction

  // Every beat must finish exactly at its latency, with busy set in
  // between. About one beat in eight starts in the done cycle of the one
  // before. About one in sixteen follows a beat that was flushed halfway,
  // and as many follow a reset in mid-beat. Those start in the first cycle
  // after the flush or reset.
  task automatic run_div(job_t jobs[$]);
    logic back_to_back = 1'b0;
    foreach (jobs[n]) begin
      int unsigned cycles;
      int unsigned interrupt;
      if (!back_to_back) @(negedge clk);
      interrupt = $urandom_range(15);
      if (interrupt < 2) begin
        div_start = 1'b1;
        div_op = jobs[n].op;
        div_sew = jobs[n].sew;
        div_a = {$urandom, $urandom};
        div_b = {$urandom, $urandom};
        @(negedge clk);
        div_start = 1'b0;
        repeat (divide_latency(jobs[n].sew) / 2) @(negedge clk);
        if (interrupt == 0) div_flush = 1'b1;
        else rst = 1'b1;
        @(negedge clk);
        div_flush = 1'b0;
        rst = 1'b0;
        if (div_busy || div_done) begin
          failed++;
          $display("FAIL div %s sew %0d busy or done after %s", jobs[n].op.name(),
                   8 << jobs[n].sew, interrupt == 0 ? "flush" : "reset");
        end else begin
          passed++;
        end
      end
      div_start = 1'b1;
      div_op = jobs[n].op;
      div_sew = jobs[n].sew;
      div_a = jobs[n].a;
      div_b = jobs[n].b;
      @(negedge clk);
      div_start = 1'b0;
      div_a = {$urandom, $urandom};
      div_b = {$urandom, $urandom};
      cycles = 1;
      while (!div_done && cycles < DIVIDE_TIMEOUT) begin
        if (!div_busy) begin
          failed++;
          $display("FAIL div %s sew %0d busy clear in cycle %0d before done", jobs[n].op.name(),
                   8 << jobs[n].sew, cycles);
          break;
        end
        @(negedge clk);
        cycles++;
      end
      if (cycles != divide_latency(jobs[n].sew) || div_busy) begin
        failed++;
        if (failed <= REPORT_LIMIT)
          $display(
              "FAIL div %s sew %0d done after %0d cycles, busy %b, expected %0d",
              jobs[n].op.name(),
              8 << jobs[n].sew,
              cycles,
              div_busy,
              divide_latency(
                  jobs[n].sew
              )
          );
      end else begin
        check("div", jobs[n], div_result, '0, '0);
      end
      back_to_back = $urandom_range(7) == 0;
    end
    @(negedge clk);
  endtask


  // NARROWING PACK
  // The route of the operand network from each lane's narrowing results to
  // the destination beats, checked against the destination byte of every
  // result byte. Part p of a destination register comes from wide vs2
  // register p, whose element e gives narrow element e of half p.
  localparam int unsigned PACK_VECTORS = 64;
  localparam int unsigned PIPES = kok_exec_pkg::INT_PIPES;

  kok_lane_if pack_lanes ();
  logic [PIPES-1:0][LANES-1:0][63:0] narrow_results;
  logic [PIPES-1:0][LANES-1:0][BEATS-1:0][63:0] narrow_packed;
  logic [LANES*kok_exec_pkg::SLICE_BITS-1:0] unused_slices = '0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [kok_exec_pkg::SPREAD_PIPES-1:0][LANES-1:0][63:0] unused_a;
  logic [kok_exec_pkg::SPREAD_PIPES-1:0][LANES-1:0][63:0] unused_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pack_lanes.spread_cmd = '0;

  kok_xlu_spread u_spread (
      .clk            (clk),
      .rst            (rst),
      .lanes          (pack_lanes),
      .slices_a       (unused_slices),
      .slices_b       (unused_slices),
      .operand_a      (unused_a),
      .operand_b      (unused_b),
      .narrow_results (narrow_results),
      .narrow_packed  (narrow_packed)
  );

  task automatic run_pack();
    for (int unsigned v = 0; v < PACK_VECTORS; v++) begin
      for (int unsigned p = 0; p < PIPES; p++) begin
        for (int unsigned l = 0; l < LANES; l++) narrow_results[p][l] = {$urandom, $urandom};
      end
      #1;
      for (int unsigned p = 0; p < PIPES; p++) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          for (int unsigned b = 0; b < BEATS; b++) begin
            logic [63:0] expected;
            for (int unsigned i = 0; i < 8; i++) begin
              int unsigned dst_byte = 16 * l + 8 * b + i;
              int unsigned half = dst_byte / (VLENB / 2);
              int unsigned offset = dst_byte - half * VLENB / 2;
              int unsigned wide_byte = 2 * offset;  // byte of the wide element in register half
              int unsigned source_lane = wide_byte / 16;
              int unsigned source_beat = (wide_byte % 16) / 8;
              int unsigned result_byte = 4 * source_beat + offset % 4;
              expected[8*i+:8] = narrow_results[p][source_lane][8*result_byte+:8];
            end
            if (narrow_packed[p][l][b] === expected) begin
              passed++;
            end else begin
              failed++;
              if (failed <= REPORT_LIMIT) begin
                $display("FAIL pack pipe %0d lane %0d beat %0d got %h expected %h", p, l, b,
                         narrow_packed[p][l][b], expected);
              end
            end
          end
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    job_t alu_jobs[$];
    job_t fxp_jobs[$];
    job_t mac_jobs[$];
    job_t div_jobs[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    build_jobs(alu_jobs, shared_ops, RANDOM_BEATS);
    build_jobs(alu_jobs, alu_ops, RANDOM_BEATS);
    build_jobs(fxp_jobs, shared_ops, RANDOM_BEATS);
    build_jobs(fxp_jobs, fxp_ops, RANDOM_BEATS);
    build_jobs(mac_jobs, mac_ops, RANDOM_BEATS);
    build_jobs(div_jobs, div_ops, DIVIDE_RANDOM_BEATS);

    rst = 1'b1;
    fxp_valid = 1'b0;
    mac_valid = 1'b0;
    div_start = 1'b0;
    div_flush = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;

    run_alu(alu_jobs);
    run_fxp(fxp_jobs);
    run_mac(mac_jobs);
    run_div(div_jobs);
    run_pack();

    $display("unit-lanedp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit-lanedp failed");
    $finish;
  end

endmodule
