// Sequencer testbench with a core, rename and reorder-buffer model.
module tb_seq;

  import kok_pkg::*;
  import seq_ref_pkg::*;
  import seq_stim_pkg::*;

  localparam int unsigned WATCHDOG = 400000;

  logic      clk;
  logic      rst;
  logic      dispatch_valid;
  logic      dispatch_ready;
  dispatch_t stim;
  logic      dispatch_epoch;

  kok_uop_if uop_out ();
  kok_ctrl_if ctrl ();

  kok_sequencer u_dut (
      .clk            (clk),
      .rst            (rst),
      .dispatch_valid (dispatch_valid),
      .dispatch_ready (dispatch_ready),
      .dispatch_insn  (stim.insn),
      .dispatch_rs1   (stim.rs1),
      .dispatch_rs2   (stim.rs2),
      .dispatch_vtype (stim.vtype),
      .dispatch_vill  (stim.vill),
      .dispatch_vl    (VL_W'(stim.vl)),
      .dispatch_vstart(VL_W'(stim.vstart)),
      .dispatch_vxrm  (stim.vxrm),
      .dispatch_epoch (dispatch_epoch),
      .uop_out        (uop_out),
      .ctrl           (ctrl)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MODEL STATE
  uop_t      expected                                                               [$];
  uop_t      list                                                                   [$];
  logic      core_epoch;  // flips on every trap_taken
  logic      dropping;  // accepted after an illegal instruction, before its trap
  int        cycle;
  int        errors;
  int        passed;
  int        failed;
  int        random_percent;  // length of the random phases
  int        accepted_insns;
  int        accepted_uops;
  int        illegal_uops;
  int        discarded;
  int        squashes;
  int        legal_accesses[ACCESS_CLASSES];  // per class, checked micro-op by micro-op

  // knobs of the current phase
  int        valid_percent;
  int        ready_percent;
  int        implemented_percent;
  int        stale_percent;  // dispatches sent with the previous epoch after a trap
  int        squash_permille;
  logic      use_directed;
  dispatch_t directed                                                               [$];

  // reorder-buffer trap model
  int        trap_countdown;  // cycles until trap_hold rises
  int        hold_countdown;  // cycles of trap_hold left
  int        squash_at;  // hold cycle of the squash pulse, 0 for an illegal trap
  logic      stale_window;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, message);
  endtask

  task automatic compare(uop_t got);
    uop_t want;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected micro-op %s", uop_text(got)));
      return;
    end
    want = expected.pop_front();
    if (got !== want)
      fail($sformatf(
           "micro-op mismatch\n  got  %s\n  want %s\n  got  %h\n  want %h",
           uop_text(
               got
           ),
           uop_text(
               want
           ),
           got,
           want
           ));
  endtask

  function automatic dispatch_t next_dispatch();
    if (use_directed) return directed.size() > 0 ? directed.pop_front() : random_dispatch(100);
    return random_dispatch(implemented_percent);
  endfunction

  // ONE CYCLE
  // Handshakes are sampled at the falling edge and inputs change just after
  // the rising edge, so the testbench never races the design.
  task automatic step();
    logic take_dispatch;
    logic take_uop;
    @(negedge clk);
    cycle++;
    take_dispatch = dispatch_valid && dispatch_ready;
    take_uop = uop_out.valid && uop_out.ready;

    if (rst && dispatch_ready) fail("dispatch_ready during reset");
    if (!rst && !ctrl.init_done && dispatch_ready) fail("dispatch_ready before init_done");
    if (ctrl.squash && uop_out.valid) fail("micro-op valid during squash");

    if (rst && uop_out.ready) fail("testbench drove ready in reset");
    if (take_uop) begin
      compare(uop_out.uop);
      accepted_uops++;
      if (uop_out.uop.illegal) begin
        illegal_uops++;
        if (trap_countdown < 0 && hold_countdown == 0) trap_countdown = $urandom_range(5);
      end
    end
    if (take_dispatch) begin
      if (dispatch_epoch != core_epoch || dropping) begin
        discarded++;
        // directed cases are offered again until one is decoded
        if (use_directed && dispatch_epoch == core_epoch) directed.push_front(stim);
      end else begin
        expect_uops(stim, list);
        foreach (list[i]) expected.push_back(list[i]);
        if (list[0].illegal) dropping = 1'b1;
        else if (is_mem(stim)) legal_accesses[access_class(stim)]++;
        accepted_insns++;
      end
    end
    if (ctrl.squash) begin
      expected.delete();
      dropping = 1'b0;
    end
    if (ctrl.trap_taken) begin
      core_epoch = !core_epoch;
      dropping = 1'b0;
      stale_window = chance(stale_percent) != 0;
    end

    @(posedge clk);
    #1;
    ctrl.squash = 1'b0;
    ctrl.trap_taken = 1'b0;

    // reorder buffer: trap_hold, optional squash, then trap_taken with hold falling
    if (trap_countdown > 0) begin
      trap_countdown--;
    end else if (trap_countdown == 0) begin
      trap_countdown = -1;
      hold_countdown = 1 + $urandom_range(4);
      ctrl.trap_hold = 1'b1;
    end else if (hold_countdown > 0) begin
      hold_countdown--;
      if (squash_at != 0 && hold_countdown == squash_at) ctrl.squash = 1'b1;
      if (hold_countdown == 0) begin
        ctrl.trap_taken = 1'b1;
        squash_at = 0;
      end
    end else begin
      ctrl.trap_hold = 1'b0;
      if ($urandom_range(999) < squash_permille && !rst) begin
        // memory fault of an older instruction
        trap_countdown = -1;
        hold_countdown = 3 + $urandom_range(4);
        squash_at = 1 + $urandom_range(1);
        ctrl.trap_hold = 1'b1;
        squashes++;
      end
    end

    // rename, itself in reset with the sequencer
    uop_out.ready = !rst && chance(ready_percent) != 0;

    // core
    if (take_dispatch || !dispatch_valid) begin
      dispatch_valid = chance(valid_percent) != 0;
      if (stale_window && chance(50)) begin
        dispatch_epoch = !core_epoch;
        dispatch_valid = 1'b1;
      end else begin
        dispatch_epoch = core_epoch;
        stale_window   = 1'b0;
      end
      if (dispatch_valid) stim = next_dispatch();
    end
  endtask

  task automatic reset_all(int cycles, int init_delay);
    rst = 1'b1;
    uop_out.ready = 1'b0;
    ctrl.init_done = 1'b0;
    ctrl.trap_hold = 1'b0;
    ctrl.trap_taken = 1'b0;
    expected.delete();
    core_epoch = 1'b0;
    dropping = 1'b0;
    trap_countdown = -1;
    hold_countdown = 0;
    squash_at = 0;
    stale_window = 1'b0;
    dispatch_epoch = 1'b0;
    repeat (cycles) step();
    rst = 1'b0;
    repeat (init_delay) step();
    ctrl.init_done = 1'b1;
  endtask

  task automatic drain();
    int limit = 2000;
    valid_percent   = 0;
    ready_percent   = 100;
    squash_permille = 0;
    while ((expected.size() != 0 || !ctrl.seq_idle || trap_countdown >= 0 || hold_countdown > 0)
           && limit > 0) begin
      step();
      limit--;
    end
    if (limit == 0) fail("drain timed out");
    if (dispatch_valid && !ctrl.trap_hold) begin
      // the last dispatch stays pending, take it through
      repeat (10) step();
      while (expected.size() != 0 && limit < 2000) begin
        step();
        limit++;
      end
    end
  endtask

  task automatic finish_test(string test, int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display(
          "PASS %s (%0d instructions, %0d micro-ops, %0d illegal, %0d discarded, %0d squashes)",
          test, accepted_insns, accepted_uops, illegal_uops, discarded, squashes);
    end else begin
      failed++;
      $display("FAIL %s", test);
    end
    accepted_insns = 0;
    accepted_uops = 0;
    illegal_uops = 0;
    discarded = 0;
    squashes = 0;
  endtask

  // Every access class must have been decoded as legal often enough, or its
  // micro-ops went unchecked by the random test.
  task automatic access_classes();
    string counts = "";
    int missing = 0;
    for (int i = 0; i < ACCESS_CLASSES; i++) begin
      counts = {counts, $sformatf(" %s %0d", access_e'(i), legal_accesses[i])};
      if (legal_accesses[i] < 10) missing++;
    end
    if (missing == 0) begin
      passed++;
      $display("PASS access_classes (%s )", counts);
    end else begin
      failed++;
      $display("FAIL access_classes (%s )", counts);
    end
  endtask

  // DIRECTED SWEEP
  // Every SEW and LMUL, vl from 0 to VLMAX and past it, a few vstart values.
  task automatic fill_sweep();
    logic [31:0] ops[9];
    int lmul_codes[7] = '{0, 1, 2, 3, 5, 6, 7};
    dispatch_t d;
    ops[0] = {6'h00, 1'b1, 5'd16, 5'd8, 3'b000, 5'd24, 7'b1010111};  // vadd.vv v24, v16, v8
    ops[1] = {6'h17, 1'b0, 5'd8, 5'd3, 3'b011, 5'd16, 7'b1010111};  // vmerge.vim v16, v8, 3
    ops[2] = {3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b110, 5'd8, 7'b0000111};  // vle32.v v8
    ops[3] = {3'd0, 1'b0, 2'b00, 1'b0, 5'd0, 5'd11, 3'b000, 5'd16, 7'b0100111};  // vse8.v v16
    ops[4] = {3'd0, 1'b0, 2'b10, 1'b0, 5'd12, 5'd11, 3'b101, 5'd8, 7'b0000111};  // vlse16.v v8, v0.t
    ops[5] = {3'd0, 1'b0, 2'b11, 1'b1, 5'd24, 5'd11, 3'b000, 5'd8, 7'b0100111};  // vsoxei8.v v8, v24
    ops[6] = {3'd0, 1'b0, 2'b01, 1'b1, 5'd24, 5'd11, 3'b111, 5'd8, 7'b0000111};  // vluxei64.v v8, v24
    ops[7] = {3'd3, 1'b0, 2'b00, 1'b1, 5'd8, 5'd11, 3'b110, 5'd16, 7'b0000111};  // vl4re32.v v16
    ops[8] = {3'd0, 1'b0, 2'b00, 1'b1, 5'd11, 5'd11, 3'b000, 5'd4, 7'b0000111};  // vlm.v v4
    for (int sew = 0; sew < 4; sew++) begin
      foreach (lmul_codes[l]) begin
        int vlmax;
        d.vtype = {2'b01, 1'b0, 2'(sew), 3'(lmul_codes[l])};
        d.vill  = 1'b0;
        d.vxrm  = 2'(sew);
        d.rs1   = 64'h0000_0040_0000_1000;
        d.rs2   = 64'h0;
        vlmax   = vlmax_of(d.vtype);
        for (int vl = 0; vl <= vlmax + 1; vl++) begin
          if (vl > 3 && vl < vlmax - 2 && vl % 7 != 0) continue;
          foreach (ops[o]) begin
            d.insn = ops[o];
            d.vl = vl;
            d.rs2 = (o == 4) ? 64'(-(vl + 3)) : 64'h0;
            d.vstart = (o >= 2 && vl % 3 == 1) ? vl / 2 : 0;
            directed.push_back(d);
          end
        end
        // nonzero vstart on arithmetic traps
        d.insn = ops[0];
        d.vl = vlmax;
        d.vstart = 1;
        directed.push_back(d);
      end
    end
  endtask

  // STREAM RATE
  // Single-micro-op instructions must leave at one per cycle.
  task automatic stream_rate();
    dispatch_t d;
    int first_cycle;
    int count;
    int start_errors = errors;
    d.vtype = 8'b00_0_00_000;
    d.vill = 1'b0;
    d.vl = 3;
    d.vstart = 0;
    d.vxrm = 2'd0;
    d.rs1 = 64'h5;
    d.rs2 = 64'h0;
    for (int i = 0; i < 64; i++) begin
      d.insn = {6'h00, 1'b1, 5'(i % 32), 5'((i + 1) % 32), 3'b100, 5'((i + 7) % 32), 7'b1010111};
      directed.push_back(d);
    end
    use_directed = 1'b1;
    valid_percent = 100;
    ready_percent = 100;
    squash_permille = 0;
    count = 0;
    first_cycle = 0;
    while (count < 64 && cycle < WATCHDOG) begin
      step();
      if (uop_out.valid && uop_out.ready) begin
        if (count == 0) first_cycle = cycle;
        count++;
      end
      if (directed.size() == 0) valid_percent = 0;
    end
    if (cycle - first_cycle > 64)
      fail($sformatf("64 micro-ops took %0d cycles", cycle - first_cycle + 1));
    use_directed = 1'b0;
    drain();
    finish_test("stream_rate", start_errors);
  endtask

  task automatic random_phase(string test, int cycles, int implemented, int stale, int squash);
    int start_errors = errors;
    implemented_percent = implemented;
    stale_percent = stale;
    for (int i = 0; i < cycles * random_percent / 100; i++) begin
      if (i % 500 == 0) begin
        valid_percent   = 30 + $urandom_range(70);
        ready_percent   = 20 + $urandom_range(80);
        squash_permille = squash;
      end
      step();
    end
    drain();
    finish_test(test, start_errors);
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    accepted_insns = 0;
    accepted_uops = 0;
    illegal_uops = 0;
    discarded = 0;
    squashes = 0;
    if (!$value$plusargs("random_percent=%d", random_percent)) random_percent = 100;
    use_directed = 1'b0;
    dispatch_valid = 1'b0;
    stim = random_dispatch(100);
    uop_out.ready = 1'b0;
    ctrl.squash = 1'b0;
    ctrl.trap_taken = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    squash_permille = 0;

    // dispatch is offered through reset and the first cycles after it
    reset_all(5, 8);

    begin
      int start_errors = errors;
      fill_sweep();
      use_directed  = 1'b1;
      valid_percent = 90;
      ready_percent = 70;
      while (directed.size() > 0 && cycle < WATCHDOG) step();
      use_directed = 1'b0;
      drain();
      finish_test("directed_sweep", start_errors);
    end

    stream_rate();
    foreach (legal_accesses[i]) legal_accesses[i] = 0;
    random_phase("random_implemented", 20000, 90, 0, 0);

    access_classes();
    random_phase("random_legality", 20000, 40, 0, 0);
    random_phase("epoch_discard", 10000, 50, 100, 0);
    random_phase("squash", 20000, 80, 30, 8);

    // reset in mid-traffic, with a dispatch offered in the first cycle after it
    begin
      int start_errors = errors;
      implemented_percent = 90;
      valid_percent = 100;
      ready_percent = 50;
      squash_permille = 0;
      repeat (300) step();
      reset_all(3, 0);
      repeat (2000) step();
      drain();
      finish_test("reset_mid_traffic", start_errors);
    end

    if (cycle >= WATCHDOG) begin
      failed++;
      $display("FAIL watchdog at cycle %0d", cycle);
    end
    $display("RESULT tb_seq passed=%0d failed=%0d", passed, failed);
    $finish;
  end

endmodule
