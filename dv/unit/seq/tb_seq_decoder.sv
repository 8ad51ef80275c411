// Legality of every vector encoding against the reference decode.
module tb_seq_decoder;

  import kok_pkg::*;
  import kok_seq_pkg::*;
  import seq_ref_pkg::*;
  import seq_stim_pkg::*;

  localparam int unsigned RUNS = 200000;
  int runs;  // RUNS scaled by +random_percent

  dispatch_t stim;
  dec_t      dec;
  int        passed;
  int        failed;
  int        errors;
  int        legal_seen;
  int        illegal_seen;

  kok_decoder u_dut (
      .insn  (stim.insn),
      .rs1   (stim.rs1),
      .rs2   (stim.rs2),
      .vtype (vtype_t'(stim.vtype)),
      .vill  (stim.vill),
      .vl    (VL_W'(stim.vl)),
      .vstart(VL_W'(stim.vstart)),
      .vxrm  (vxrm_e'(stim.vxrm)),
      .dec   (dec)
  );

  task automatic check_one(string test);
    bit expected_legal;
    uop_t expected[$];
    #1;
    expected_legal = ref_legal(stim);
    expect_uops(stim, expected);
    if (u_dut.legal !== expected_legal || dec.tmpl.illegal !== expected[0].illegal) begin
      errors++;
      if (errors <= 10) begin
        $display("%s: insn %08h vtype %02h vill %0d vl %0d vstart %0d legal %0d expected %0d",
                 test, stim.insn, stim.vtype, stim.vill, stim.vl, stim.vstart, u_dut.legal,
                 expected_legal);
      end
    end
    if (expected_legal) legal_seen++;
    else illegal_seen++;
  endtask

  task automatic run_test(string test, int mode);
    int start_errors = errors;
    legal_seen   = 0;
    illegal_seen = 0;
    for (int i = 0; i < runs; i++) begin
      stim = random_dispatch(0);
      if (mode == 0) stim.insn = any_opv();
      if (mode == 1) stim.insn = any_mem();
      if (mode == 2)
        stim.insn = chance(60) ? implemented_arith(stim.vtype) : implemented_memory(stim.vtype);
      check_one(test);
    end
    // both outcomes must occur, or the comparison proves little
    if (errors == start_errors && legal_seen > runs / 50 && illegal_seen > runs / 50) begin
      passed++;
      $display("PASS %s (%0d legal, %0d illegal)", test, legal_seen, illegal_seen);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d legal, %0d illegal)", test, errors - start_errors,
               legal_seen, illegal_seen);
    end
  endtask

  initial begin
    int random_percent;
    if (!$value$plusargs("random_percent=%d", random_percent)) random_percent = 100;
    runs = RUNS * random_percent / 100;
    passed = 0;
    failed = 0;
    errors = 0;
    run_test("decode_opv_legality", 0);
    run_test("decode_memory_legality", 1);
    run_test("decode_implemented_legality", 2);
    $display("RESULT tb_seq_decoder passed=%0d failed=%0d", passed, failed);
    $finish;
  end

endmodule
