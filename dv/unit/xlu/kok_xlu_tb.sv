// Unit testbench of the permutation, reduction and mask engines.

module kok_xlu_tb;

  import kok_pkg::*;

  localparam int unsigned GROUP_BYTES = MAX_UOPS * VLENB;
  localparam int unsigned UOP_LIMIT = 400;  // cycles from command to result
  localparam int unsigned RESET_CYCLES = 4;

  typedef logic [7:0] group_t[GROUP_BYTES];
  typedef logic [DLEN-1:0] beats_t[$];

  typedef enum int {
    ENGINE_PERM,
    ENGINE_REDUCE,
    ENGINE_MASK
  } engine_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  int unsigned cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // SHARED STIMULUS
  engine_e engine;
  logic cmd_valid;
  uop_t cmd_uop;
  logic [ROB_IDX_W-1:0] cmd_rob_idx;
  logic in_valid;
  logic [DLEN-1:0] in_data;
  logic out_ready;
  logic flush;

  logic [2:0] cmd_ready;
  logic [2:0] in_ready;
  logic [2:0] out_valid;
  logic [2:0] out_beat;
  logic [2:0][DLEN-1:0] out_data;
  logic done_valid;
  logic [ROB_IDX_W-1:0] done_rob_idx;
  logic [XLEN-1:0] done_scalar;

  // DESIGNS UNDER TEST
  kok_xlu_perm u_perm (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .cmd_valid(cmd_valid && engine == ENGINE_PERM),
      .cmd_ready(cmd_ready[ENGINE_PERM]),
      .cmd_uop  (cmd_uop),
      .in_valid (in_valid && engine == ENGINE_PERM),
      .in_ready (in_ready[ENGINE_PERM]),
      .in_data  (in_data),
      .out_valid(out_valid[ENGINE_PERM]),
      .out_ready(out_ready && engine == ENGINE_PERM),
      .out_beat (out_beat[ENGINE_PERM]),
      .out_data (out_data[ENGINE_PERM])
  );

  kok_xlu_reduce u_reduce (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .cmd_valid(cmd_valid && engine == ENGINE_REDUCE),
      .cmd_ready(cmd_ready[ENGINE_REDUCE]),
      .cmd_uop  (cmd_uop),
      .in_valid (in_valid && engine == ENGINE_REDUCE),
      .in_ready (in_ready[ENGINE_REDUCE]),
      .in_data  (in_data),
      .out_valid(out_valid[ENGINE_REDUCE]),
      .out_ready(out_ready && engine == ENGINE_REDUCE),
      .out_beat (out_beat[ENGINE_REDUCE]),
      .out_data (out_data[ENGINE_REDUCE])
  );

  kok_xlu_maskops u_maskops (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .cmd_valid   (cmd_valid && engine == ENGINE_MASK),
      .cmd_ready   (cmd_ready[ENGINE_MASK]),
      .cmd_uop     (cmd_uop),
      .cmd_rob_idx (cmd_rob_idx),
      .in_valid    (in_valid && engine == ENGINE_MASK),
      .in_ready    (in_ready[ENGINE_MASK]),
      .in_data     (in_data),
      .out_valid   (out_valid[ENGINE_MASK]),
      .out_ready   (out_ready && engine == ENGINE_MASK),
      .out_beat    (out_beat[ENGINE_MASK]),
      .out_data    (out_data[ENGINE_MASK]),
      .done_valid  (done_valid),
      .done_rob_idx(done_rob_idx),
      .done_scalar (done_scalar)
  );

  // BOOKKEEPING
  int passed = 0;
  int failed = 0;
  int gap_percent = 0;  // input bubbles
  int stall_percent = 0;  // output backpressure
  int uop_cycles[string];  // longest command-to-result time per op
  string failures[$];
  int streamed_uops = 0;  // micro-ops sent back to back
  int overlapped = 0;  // commands taken while a result waited

  int errors = 0;  // protocol errors seen by the driver

  function automatic void protocol_error(string message);
    errors++;
    $display("ERROR %s", message);
  endfunction

  int errors_seen = 0;

  function automatic void record(bit ok, string name);
    if (errors != errors_seen) begin
      ok = 1'b0;
      errors_seen = errors;
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failures.size() < 20) failures.push_back(name);
    end
  endfunction

  // REGISTER AND ELEMENT HELPERS
  // Lane l holds bytes 16l to 16l+15 of a register, beat b bytes 16l+8b on.
  function automatic beats_t to_beats(const ref group_t g, input int register);
    beats_t beats;
    for (int b = 0; b < BEATS; b++) begin
      logic [DLEN-1:0] beat;
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < 8; j++) beat[(l*8+j)*8+:8] = g[register*VLENB+16*l+8*b+j];
      end
      beats.push_back(beat);
    end
    return beats;
  endfunction

  function automatic void from_beat(ref group_t g, input int register, input int b,
                                    input logic [DLEN-1:0] beat);
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < 8; j++) g[register*VLENB+16*l+8*b+j] = beat[(l*8+j)*8+:8];
    end
  endfunction

  function automatic logic [63:0] get_elem(const ref group_t g, input int i, input int size);
    logic [63:0] value = '0;
    for (int k = 0; k < size; k++) value[8*k+:8] = g[i*size+k];
    return value;
  endfunction

  function automatic void set_elem(ref group_t g, input int i, input int size,
                                   input logic [63:0] value);
    for (int k = 0; k < size; k++) g[i*size+k] = value[8*k+:8];
  endfunction

  function automatic bit get_bit(const ref group_t g, input int i);
    return g[i/8][i%8];
  endfunction

  function automatic void set_bit(ref group_t g, input int i, input bit value);
    g[i/8][i%8] = value;
  endfunction

  function automatic void randomize_group(ref group_t g);
    for (int i = 0; i < GROUP_BYTES; i++) g[i] = 8'($urandom);
  endfunction

  // Mask with a chosen density in percent
  function automatic void random_mask(ref group_t g, input int density);
    for (int i = 0; i < GROUP_BYTES; i++) g[i] = '0;
    for (int i = 0; i < VLEN; i++) set_bit(g, i, ($urandom % 100) < density);
  endfunction

  function automatic logic [63:0] trim(logic [63:0] value, int size);
    return size == 8 ? value : value & ((64'd1 << (8 * size)) - 1);
  endfunction

  // Elements in a register group, LMUL given in eighths
  function automatic int vlmax_of(int size, int lmul8);
    return (VLENB / size) * lmul8 / 8;
  endfunction

  function automatic lmul_e lmul_code(int lmul8);
    unique case (lmul8)
      1: return LMUL_F8;
      2: return LMUL_F4;
      4: return LMUL_F2;
      8: return LMUL_1;
      16: return LMUL_2;
      32: return LMUL_4;
      default: return LMUL_8;
    endcase
  endfunction

  function automatic sew_e sew_code(int size);
    return sew_e'($clog2(size));
  endfunction

  function automatic int pick_vl(int vlmax, int choice);
    unique case (choice)
      0: return 0;
      1: return 1 < vlmax ? 1 : vlmax;
      2: return vlmax;
      default: return $urandom % (vlmax + 1);
    endcase
  endfunction

  function automatic uop_t base_uop(op_e op, int size, int lmul8, int vl, bit masked);
    uop_t uop = '0;
    uop.op = op;
    uop.unit = UNIT_XLU;
    uop.sew = sew_code(size);
    uop.lmul = lmul_code(lmul8);
    uop.vl = VL_W'(vl);
    uop.mask_valid = masked;
    return uop;
  endfunction

  // DRIVER
  // The command goes first, then every operand beat in order with random
  // bubbles. A register result is two beats taken with random
  // backpressure. A valid is never withdrawn before it is accepted.
  task automatic run_uop(engine_e which, uop_t uop, beats_t beats, output beats_t result,
                         output logic [XLEN-1:0] scalar, input bit scalar_result);
    int sent = 0;
    bit accepted = 1'b0;
    bit got_scalar = 1'b0;
    int start = cycle;
    logic [DLEN-1:0] outputs[BEATS];
    int received = 0;
    string name = uop.op.name();
    engine = which;
    cmd_uop = uop;
    cmd_rob_idx = ROB_IDX_W'($urandom);
    scalar = 'x;
    while (scalar_result ? !got_scalar : received < BEATS) begin
      bit cmd_fire;
      bit in_fire;
      cmd_valid = !accepted;
      if (!in_valid) in_valid = accepted && sent < beats.size() && ($urandom % 100) >= gap_percent;
      if (in_valid) in_data = beats[sent];
      out_ready = ($urandom % 100) >= stall_percent;

      // Handshakes are sampled half a cycle before the edge that takes them.
      @(negedge clk);
      cmd_fire = cmd_valid && cmd_ready[which];
      in_fire  = in_valid && in_ready[which];
      if (out_valid[which] && out_ready) begin
        if (out_beat[which] != received[0])
          protocol_error($sformatf("%s: beat out of order", name));
        outputs[received] = out_data[which];
        received++;
      end
      if (done_valid) begin
        if (done_rob_idx != cmd_rob_idx) protocol_error($sformatf("%s: wrong reorder entry", name));
        scalar = done_scalar;
        got_scalar = 1'b1;
      end
      @(posedge clk);
      #1;
      if (cmd_fire) accepted = 1'b1;
      if (in_fire) begin
        sent++;
        in_valid = 1'b0;
      end
      if (cycle - start > UOP_LIMIT) begin
        protocol_error($sformatf(
                       "%s: no result within %0d cycles, %0d beats sent", name, UOP_LIMIT, sent));
        result = {};
        cmd_valid = 1'b0;
        in_valid = 1'b0;
        return;
      end
    end
    cmd_valid = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (sent != beats.size()) protocol_error($sformatf("%s: result before every beat", name));
    if (gap_percent == 0 && stall_percent == 0 && (!uop_cycles.exists(
            name
        ) || uop_cycles[name] < cycle - start)) begin
      uop_cycles[name] = cycle - start;
    end
    result = {};
    if (!scalar_result) begin
      result.push_back(outputs[0]);
      result.push_back(outputs[1]);
    end
  endtask

  // Back-to-back micro-ops of one engine. Commands and beats keep coming
  // while earlier results wait for out_ready, so results queue inside the
  // engine. The beats of all micro-ops are concatenated, counts[k] of them
  // for micro-op k.
  task automatic run_stream(engine_e which, uop_t uops[$], beats_t beats, int counts[$],
                            output beats_t results);
    int total = uops.size();
    int start = cycle;
    int next = 0;
    int sent = 0;
    int offset = 0;
    bit accepted = 1'b0;
    streamed_uops += total;
    results = {};
    engine  = which;
    while (results.size() < BEATS * total) begin
      bit cmd_fire;
      bit in_fire;
      cmd_valid = next < total && !accepted;
      if (cmd_valid) cmd_uop = uops[next];
      if (!in_valid) begin
        in_valid = next < total && accepted && sent < counts[next] &&
            ($urandom % 100) >= gap_percent;
      end
      if (in_valid) in_data = beats[offset+sent];
      out_ready = ($urandom % 100) >= stall_percent;

      @(negedge clk);
      cmd_fire = cmd_valid && cmd_ready[which];
      in_fire  = in_valid && in_ready[which];
      if (cmd_fire && out_valid[which]) overlapped++;
      if (out_valid[which] && out_ready) begin
        if (out_beat[which] != results.size() % 2) protocol_error("stream: beat out of order");
        results.push_back(out_data[which]);
      end
      @(posedge clk);
      #1;
      if (cmd_fire) accepted = 1'b1;
      if (in_fire) begin
        sent++;
        in_valid = 1'b0;
        if (sent == counts[next]) begin
          offset += sent;
          next++;
          sent = 0;
          accepted = 1'b0;
        end
      end
      if (cycle - start > UOP_LIMIT * total) begin
        protocol_error($sformatf("stream: %0d of %0d results", results.size(), BEATS * total));
        break;
      end
    end
    cmd_valid = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
  endtask

  function automatic void append(ref beats_t beats, const ref group_t g, input int register);
    beats_t more = to_beats(g, register);
    foreach (more[i]) beats.push_back(more[i]);
  endfunction

  // PERMUTATION REFERENCE
  function automatic void perm_reference(op_e op, bit from_scalar, int size, int lmul8, int vl,
                                         int vstart, bit masked, logic [63:0] scalar,
                                         const ref group_t source, const ref group_t index,
                                         const ref group_t mask, ref group_t dest);
    int vlmax = vlmax_of(size, lmul8);
    if (op == OP_COMPRESS) begin
      int packed_count = 0;
      for (int i = 0; i < vl; i++) begin
        if (get_bit(index, i)) begin
          set_elem(dest, packed_count, size, get_elem(source, i, size));
          packed_count++;
        end
      end
      return;
    end
    for (int i = vstart; i < vl; i++) begin
      logic [63:0] value;
      logic [63:0] position;
      if (masked && !get_bit(mask, i)) continue;
      unique case (op)
        OP_RGATHER, OP_RGATHEREI16: begin
          if (op == OP_RGATHEREI16) position = get_elem(index, i, 2);
          else position = from_scalar ? scalar : get_elem(index, i, size);
          value = position >= 64'(vlmax) ? '0 : get_elem(source, int'(position), size);
        end
        OP_SLIDEUP: begin
          if (64'(i) < scalar) continue;
          value = get_elem(source, i - int'(scalar), size);
        end
        OP_SLIDEDOWN: begin
          if (scalar >= 64'(vlmax) || 64'(i) + scalar >= 64'(vlmax)) value = '0;
          else value = get_elem(source, i + int'(scalar), size);
        end
        OP_SLIDE1UP: value = i == 0 ? trim(scalar, size) : get_elem(source, i - 1, size);
        default: value = i == vl - 1 ? trim(scalar, size) : get_elem(source, i + 1, size);
      endcase
      set_elem(dest, i, size, value);
    end
  endfunction

  // PERMUTATION CASE
  // One micro-op per destination register, each streaming v0, its index
  // registers, its old destination and the whole source group.
  task automatic perm_case(op_e op, bit from_scalar, int size, int lmul8, int vl_choice, bit masked,
                           int amount_choice, int index_choice);
    group_t source;
    group_t index;
    group_t mask;
    group_t old;
    group_t expected;
    group_t actual;
    int registers = lmul8 < 8 ? 1 : lmul8 / 8;
    int vlmax = vlmax_of(size, lmul8);
    int vl = pick_vl(vlmax, vl_choice);
    int vstart = 0;
    int elements = VLENB / size;
    bit streamed = stall_percent != 0 && ($urandom % 2) == 0;
    uop_t uops[$];
    beats_t all_beats;
    int counts[$];
    logic [63:0] scalar;
    bit ok = 1'b1;
    string name;
    randomize_group(source);
    randomize_group(old);
    random_mask(mask, $urandom % 101);
    if (op == OP_COMPRESS) random_mask(index, index_choice == 0 ? 0 : index_choice == 1 ? 100 : 50);
    else randomize_group(index);
    // Index values mostly in range, some at or past VLMAX
    if (op inside {OP_RGATHER, OP_RGATHEREI16}) begin
      int index_size = op == OP_RGATHEREI16 ? 2 : size;
      for (int i = 0; i < GROUP_BYTES / index_size; i++) begin
        logic [63:0] value;
        int kind = $urandom % 6;
        unique case (kind)
          0: value = 64'(vlmax);
          1: value = trim({$urandom, $urandom}, index_size);
          2: value = 64'(vlmax - 1);
          default: value = 64'($urandom % vlmax);
        endcase
        set_elem(index, i, index_size, trim(value, index_size));
      end
    end
    unique case (amount_choice)
      0: scalar = 0;
      1: scalar = 1;
      2: scalar = 64'(vlmax);
      3: scalar = 64'(vlmax) + 64'($urandom % 4);
      4: scalar = {1'b1, 63'($urandom)};
      default: scalar = 64'($urandom % (vlmax + 1));
    endcase
    if (op inside {OP_SLIDE1UP, OP_SLIDE1DOWN}) scalar = {$urandom, $urandom};
    if (op == OP_RGATHER && from_scalar && amount_choice == 5) scalar = 64'($urandom % vlmax);
    if (!(op inside {OP_COMPRESS}) && vl > 1 && ($urandom % 8) == 0) vstart = $urandom % vl;
    if (op == OP_COMPRESS) masked = 1'b0;

    expected = old;
    perm_reference(op, from_scalar, size, lmul8, vl, vstart, masked, scalar, source, index, mask,
                   expected);
    actual = old;

    for (int d = 0; d < registers; d++) begin
      uop_t uop = base_uop(op, size, lmul8, vl, masked);
      beats_t beats;
      beats_t result;
      logic [XLEN-1:0] unused;
      uop.vstart = VL_W'(vstart);
      uop.elem_base = VL_W'(d * elements);
      uop.use_scalar = from_scalar;
      uop.scalar = scalar;
      uop.group_valid = 1'b1;
      uop.group_count = (UOP_IDX_W + 1)'(registers);
      if (masked) append(beats, mask, 0);
      if ((op == OP_RGATHER && !from_scalar) || op == OP_COMPRESS) begin
        append(beats, index, op == OP_COMPRESS ? 0 : d);
      end
      if (op == OP_RGATHEREI16) begin
        if (size == 1 && lmul8 >= 8) begin
          append(beats, index, 2 * d);
          append(beats, index, 2 * d + 1);
        end else begin
          append(beats, index, (2 * d * elements) / VLENB);
        end
      end
      append(beats, old, d);
      for (int k = 0; k < registers; k++) append(beats, source, k);
      if (streamed) begin
        uops.push_back(uop);
        counts.push_back(beats.size());
        foreach (beats[i]) all_beats.push_back(beats[i]);
        continue;
      end
      run_uop(ENGINE_PERM, uop, beats, result, unused, 1'b0);
      if (result.size() != BEATS) begin
        ok = 1'b0;
        break;
      end
      from_beat(actual, d, 0, result[0]);
      from_beat(actual, d, 1, result[1]);
    end
    if (streamed) begin
      beats_t results;
      run_stream(ENGINE_PERM, uops, all_beats, counts, results);
      if (results.size() != BEATS * registers) ok = 1'b0;
      for (int d = 0; d < registers && ok; d++) begin
        from_beat(actual, d, 0, results[2*d]);
        from_beat(actual, d, 1, results[2*d+1]);
      end
    end
    for (int i = 0; i < registers * VLENB; i++) begin
      if (actual[i] !== expected[i]) begin
        if (ok)
          $display("  %s byte %0d: got %02x, expected %02x", op.name(), i, actual[i], expected[i]);
        ok = 1'b0;
      end
    end
    name = $sformatf(
        "%s%s sew=%0d lmul8=%0d vl=%0d vstart=%0d masked=%0d scalar=%0h%s",
        op.name(),
        from_scalar ? ".vx" : "",
        8 * size,
        lmul8,
        vl,
        vstart,
        masked,
        scalar,
        streamed ? " streamed" : ""
    );
    if (!ok) $display("FAIL %s", name);
    record(ok, name);
  endtask

  // REDUCTION REFERENCE
  function automatic logic [63:0] fold(op_e op, logic [63:0] a, logic [63:0] b, int size);
    logic [63:0] sign = 64'd1 << (8 * size - 1);
    logic [63:0] x = trim(a, size);
    logic [63:0] y = trim(b, size);
    unique case (op)
      OP_REDAND:  return x & y;
      OP_REDOR:   return x | y;
      OP_REDXOR:  return x ^ y;
      OP_REDMINU: return x < y ? x : y;
      OP_REDMAXU: return x > y ? x : y;
      OP_REDMIN:  return (x ^ sign) < (y ^ sign) ? x : y;
      OP_REDMAX:  return (x ^ sign) > (y ^ sign) ? x : y;
      default:    return trim(x + y, size);
    endcase
  endfunction

  function automatic logic [63:0] extend(logic [63:0] value, int size, bit sign);
    logic [63:0] result = trim(value, size);
    if (sign && size < 8 && value[8*size-1]) result |= ~((64'd1 << (8 * size)) - 1);
    return result;
  endfunction

  task automatic reduce_case(op_e op, int size, int lmul8, int vl_choice, bit masked, int fill);
    group_t source;
    group_t first;
    group_t mask;
    group_t old;
    group_t scratch;
    group_t actual;
    int registers = lmul8 < 8 ? 1 : lmul8 / 8;
    int vlmax = vlmax_of(size, lmul8);
    int vl = pick_vl(vlmax, vl_choice);
    bit widening = op inside {OP_WREDSUMU, OP_WREDSUM};
    int width = widening ? 2 * size : size;
    int elements = VLENB / size;
    logic [63:0] accumulator;
    beats_t running;
    bit ok = 1'b1;
    string name;
    randomize_group(source);
    randomize_group(first);
    randomize_group(old);
    random_mask(mask, $urandom % 101);
    // Extreme values make sums wrap and exercise signed compares
    if (fill != 0) begin
      for (int i = 0; i < GROUP_BYTES / size; i++) begin
        unique case (fill)
          1: set_elem(source, i, size, '1);
          2: set_elem(source, i, size, 64'd1 << (8 * size - 1));
          default: set_elem(source, i, size, trim('1, size) >> 1);
        endcase
      end
    end
    accumulator = trim(get_elem(first, 0, width), width);
    for (int i = 0; i < vl; i++) begin
      if (masked && !get_bit(mask, i)) continue;
      accumulator =
          fold(op, accumulator, extend(get_elem(source, i, size), size, op == OP_WREDSUM), width);
    end

    running = to_beats(first, 0);
    for (int k = 0; k < registers; k++) begin
      uop_t uop = base_uop(op, size, lmul8, vl, masked);
      beats_t beats;
      beats_t result;
      logic [XLEN-1:0] unused;
      uop.elem_base = VL_W'(k * elements);
      uop.first = k == 0;
      uop.last = k == registers - 1;
      if (masked) append(beats, mask, 0);
      append(beats, source, k);
      beats.push_back(running[0]);
      if (k == registers - 1) begin
        append(beats, old, 0);
      end else begin
        randomize_group(scratch);
        append(beats, scratch, 0);
      end
      run_uop(ENGINE_REDUCE, uop, beats, result, unused, 1'b0);
      if (result.size() != BEATS) begin
        ok = 1'b0;
        break;
      end
      running = result;
    end
    if (ok) begin
      group_t expected = old;
      actual = old;
      from_beat(actual, 0, 0, running[0]);
      from_beat(actual, 0, 1, running[1]);
      if (vl > 0) set_elem(expected, 0, width, accumulator);
      for (int i = 0; i < VLENB; i++) begin
        if (actual[i] !== expected[i]) begin
          if (ok)
            $display(
                "  %s byte %0d: got %02x, expected %02x", op.name(), i, actual[i], expected[i]
            );
          ok = 1'b0;
        end
      end
    end
    name = $sformatf(
        "%s sew=%0d lmul8=%0d vl=%0d masked=%0d fill=%0d",
        op.name(),
        8 * size,
        lmul8,
        vl,
        masked,
        fill
    );
    if (!ok) $display("FAIL %s", name);
    record(ok, name);
  endtask

  // MASK OPERATION CASE
  task automatic mask_case(op_e op, int size, int lmul8, int vl_choice, bit masked, int density);
    group_t source;
    group_t mask;
    group_t old;
    group_t expected;
    group_t actual;
    int registers = (op == OP_IOTA && lmul8 >= 8) ? lmul8 / 8 : 1;
    int vlmax = vlmax_of(size, lmul8);
    int vl = pick_vl(vlmax, vl_choice);
    int elements = VLENB / size;
    bit scalar_result = op inside {OP_CPOP, OP_FIRST};
    bit streamed = op == OP_IOTA && stall_percent != 0 && ($urandom % 2) == 0;
    uop_t uops[$];
    beats_t all_beats;
    int counts[$];
    logic [63:0] scalar_expected;
    logic [63:0] scalar_actual;
    int count = 0;
    int first = -1;
    bit ok = 1'b1;
    string name;
    random_mask(source, density);
    random_mask(mask, $urandom % 101);
    randomize_group(old);
    expected = old;
    for (int i = 0; i < vl; i++) begin
      bit active = !masked || get_bit(mask, i);
      bit set = active && get_bit(source, i);
      if (op == OP_IOTA && active) set_elem(expected, i, size, trim(64'(count), size));
      if (set) count++;
      if (set && first < 0) first = i;
    end
    for (int i = 0; i < vl; i++) begin
      if (masked && !get_bit(mask, i)) continue;
      unique case (op)
        OP_MSBF: set_bit(expected, i, first < 0 || i < first);
        OP_MSIF: set_bit(expected, i, first < 0 || i <= first);
        OP_MSOF: set_bit(expected, i, i == first);
        default: ;
      endcase
    end
    scalar_expected = op == OP_CPOP ? 64'(count) : 64'(longint'(first));
    actual = old;

    for (int d = 0; d < registers; d++) begin
      uop_t   uop = base_uop(op, size, lmul8, vl, masked);
      beats_t beats;
      beats_t result;
      uop.elem_base = VL_W'(op == OP_IOTA ? d * elements : 0);
      if (masked) append(beats, mask, 0);
      append(beats, source, 0);
      if (!scalar_result) append(beats, old, d);
      if (streamed) begin
        uops.push_back(uop);
        counts.push_back(beats.size());
        foreach (beats[i]) all_beats.push_back(beats[i]);
        continue;
      end
      run_uop(ENGINE_MASK, uop, beats, result, scalar_actual, scalar_result);
      if (scalar_result) begin
        if (scalar_actual !== scalar_expected) begin
          $display("  %s: got %0h, expected %0h", op.name(), scalar_actual, scalar_expected);
          ok = 1'b0;
        end
      end else if (result.size() != BEATS) begin
        ok = 1'b0;
      end else begin
        from_beat(actual, d, 0, result[0]);
        from_beat(actual, d, 1, result[1]);
      end
    end
    if (streamed) begin
      beats_t results;
      run_stream(ENGINE_MASK, uops, all_beats, counts, results);
      if (results.size() != BEATS * registers) ok = 1'b0;
      for (int d = 0; d < registers && ok; d++) begin
        from_beat(actual, d, 0, results[2*d]);
        from_beat(actual, d, 1, results[2*d+1]);
      end
    end
    if (!scalar_result) begin
      for (int i = 0; i < registers * VLENB; i++) begin
        if (actual[i] !== expected[i]) begin
          if (ok)
            $display(
                "  %s byte %0d: got %02x, expected %02x", op.name(), i, actual[i], expected[i]
            );
          ok = 1'b0;
        end
      end
    end
    name = $sformatf(
        "%s sew=%0d lmul8=%0d vl=%0d masked=%0d density=%0d",
        op.name(),
        8 * size,
        lmul8,
        vl,
        masked,
        density
    );
    if (!ok) $display("FAIL %s", name);
    record(ok, name);
  endtask

  // FLUSH CASE
  // A micro-op dropped halfway through its beats leaves the engine ready
  // for the next one, which must still be correct.
  task automatic flush_case(engine_e which);
    uop_t uop;
    int   cycles = 0;
    engine = which;
    unique case (which)
      ENGINE_PERM:   uop = base_uop(OP_SLIDEUP, 1, 64, VLEN, 1'b0);
      ENGINE_REDUCE: uop = base_uop(OP_REDSUM, 1, 8, VLENB, 1'b0);
      default:       uop = base_uop(OP_CPOP, 1, 8, VLENB, 1'b0);
    endcase
    uop.group_count = (UOP_IDX_W + 1)'(which == ENGINE_PERM ? 8 : 1);
    cmd_uop = uop;
    cmd_valid = 1'b1;
    @(negedge clk);
    while (!cmd_ready[which]) @(negedge clk);
    @(posedge clk);
    #1 cmd_valid = 1'b0;
    in_valid = 1'b1;
    in_data  = DLEN'($urandom);
    @(posedge clk);
    #1 in_valid = 1'b0;
    flush = 1'b1;
    @(posedge clk);
    #1 flush = 1'b0;
    @(negedge clk);
    record(cmd_ready[which] && !out_valid[which] && !in_ready[which], $sformatf(
           "flush %s", which.name()));
    @(posedge clk);
    #1;
  endtask

  // RESET CASE
  // A reset in the middle of a micro-op's beats. No engine offers or takes
  // anything while reset is high, and the caller sends the next command in
  // the first cycle after it.
  task automatic reset_case(engine_e which);
    uop_t uop = base_uop(OP_RGATHER, 2, 32, VLENB, 1'b1);
    bit   quiet = 1'b1;
    if (which == ENGINE_REDUCE) uop = base_uop(OP_REDXOR, 2, 32, VLENB, 1'b1);
    if (which == ENGINE_MASK) uop = base_uop(OP_IOTA, 2, 32, VLENB, 1'b1);
    uop.group_count = 4;
    engine = which;
    cmd_uop = uop;
    cmd_valid = 1'b1;
    @(negedge clk);
    while (!cmd_ready[which]) @(negedge clk);
    @(posedge clk);
    #1 cmd_valid = 1'b0;
    in_valid = 1'b1;
    in_data  = DLEN'($urandom);
    @(posedge clk);
    #1 in_valid = 1'b0;
    rst = 1'b1;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (cmd_ready != '0 || in_ready != '0 || out_valid != '0 || done_valid) quiet = 1'b0;
      @(posedge clk);
    end
    #1 rst = 1'b0;
    record(quiet, $sformatf("reset %s", which.name()));
  endtask

  // SEQUENCE
  int seed = 1;
  op_e perm_ops[8] = '{
      OP_RGATHER,
      OP_RGATHER,
      OP_RGATHEREI16,
      OP_SLIDEUP,
      OP_SLIDEDOWN,
      OP_SLIDE1UP,
      OP_SLIDE1DOWN,
      OP_COMPRESS
  };
  op_e reduce_ops[10] = '{
      OP_REDSUM,
      OP_REDAND,
      OP_REDOR,
      OP_REDXOR,
      OP_REDMINU,
      OP_REDMIN,
      OP_REDMAXU,
      OP_REDMAX,
      OP_WREDSUMU,
      OP_WREDSUM
  };
  op_e mask_ops[6] = '{OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA};

  // Zve64x allows LMUL down to SEW/64
  function automatic bit legal(int size, int lmul8);
    return lmul8 * 8 >= size;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cmd_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    flush = 1'b0;
    engine = ENGINE_PERM;
    cmd_uop = '0;
    cmd_rob_idx = '0;
    in_data = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst = 1'b0;

    // Every op, SEW, LMUL and vl class at full rate, then a random vl
    // with bubbles and backpressure
    for (int pass = 0; pass < 2; pass++) begin
      gap_percent   = pass * 30;
      stall_percent = pass * 40;
      foreach (perm_ops[o]) begin
        for (int s = 1; s <= 8; s *= 2) begin
          for (int lmul8 = 1; lmul8 <= 64; lmul8 *= 2) begin
            if (!legal(s, lmul8)) continue;
            if (perm_ops[o] == OP_RGATHEREI16 && (16 * lmul8) / (8 * s) > 64) continue;
            for (int v = 3 * pass; v < 4; v++) begin
              perm_case(perm_ops[o], o == 1, s, lmul8, v, $urandom % 2, $urandom % 6, v % 3);
            end
          end
        end
      end
      foreach (reduce_ops[o]) begin
        for (int s = 1; s <= 8; s *= 2) begin
          if (reduce_ops[o] inside {OP_WREDSUMU, OP_WREDSUM} && s == 8) continue;
          for (int lmul8 = 1; lmul8 <= 64; lmul8 *= 2) begin
            if (!legal(s, lmul8)) continue;
            for (int v = 3 * pass; v < 4; v++)
            reduce_case(reduce_ops[o], s, lmul8, v, $urandom % 2, $urandom % 4);
          end
        end
      end
      foreach (mask_ops[o]) begin
        for (int s = 1; s <= 8; s *= 2) begin
          for (int lmul8 = 1; lmul8 <= 64; lmul8 *= 2) begin
            if (!legal(s, lmul8)) continue;
            if (mask_ops[o] != OP_IOTA && s != 1 && lmul8 != 8) continue;
            for (int v = 3 * pass; v < 4; v++) begin
              // Locals of the initial block are static, so they are set here
              int density;
              int kind;
              kind = $urandom % 4;
              unique case (kind)
                0: density = 0;
                1: density = 100;
                2: density = 3;
                default: density = 50;
              endcase
              mask_case(mask_ops[o], s, lmul8, v, $urandom % 2, density);
            end
          end
        end
      end
    end

    // Slide amounts 0, 1, VLMAX, past VLMAX and past 2^63 at LMUL 8
    for (int amount = 0; amount < 5; amount++) begin
      perm_case(OP_SLIDEUP, 1'b0, 1, 64, 2, 1'b0, amount, 0);
      perm_case(OP_SLIDEDOWN, 1'b0, 8, 64, 2, 1'b1, amount, 0);
    end
    // Compress with no, every and half the elements selected
    for (int choice = 0; choice < 3; choice++)
    perm_case(OP_COMPRESS, 1'b0, 2, 32, 2, 1'b0, 0, choice);
    // Population and first-set of an empty mask
    mask_case(OP_CPOP, 1, 64, 2, 1'b0, 0);
    mask_case(OP_FIRST, 1, 64, 2, 1'b0, 0);
    mask_case(OP_FIRST, 1, 64, 2, 1'b1, 0);

    flush_case(ENGINE_PERM);
    perm_case(OP_RGATHER, 1'b0, 8, 64, 2, 1'b1, 0, 0);
    flush_case(ENGINE_REDUCE);
    reduce_case(OP_REDMAX, 4, 16, 2, 1'b1, 0);
    flush_case(ENGINE_MASK);
    mask_case(OP_FIRST, 1, 8, 3, 1'b1, 3);

    reset_case(ENGINE_PERM);
    perm_case(OP_SLIDEDOWN, 1'b0, 4, 32, 3, 1'b1, 5, 0);
    reset_case(ENGINE_REDUCE);
    reduce_case(OP_WREDSUM, 2, 64, 2, 1'b1, 2);
    reset_case(ENGINE_MASK);
    mask_case(OP_IOTA, 2, 64, 2, 1'b1, 50);

    foreach (uop_cycles[name]) begin
      $display("longest %s at full rate: %0d cycles", name, uop_cycles[name]);
    end
    $display("back to back: %0d micro-ops, %0d commands taken while a result waited",
             streamed_uops, overlapped);
    foreach (failures[i]) $display("failed: %s", failures[i]);
    $display("unit-xlu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #100ms;
    $display("watchdog: simulation did not finish");
    $display("unit-xlu: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
