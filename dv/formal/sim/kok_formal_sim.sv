// Clock and run length for a formal harness simulated in Verilator.
module kok_formal_sim;

  logic clk = 1'b0;
  int unsigned cycles;

  always #1 clk = !clk;

  `HARNESS u_harness (.clk(clk));

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    repeat (cycles) @(posedge clk);
    $display("formal-sim: %0d cycles without a failed assertion", cycles);
    $finish;
  end

endmodule
