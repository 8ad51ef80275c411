// Testbench backdoor that reads architectural vector registers and execution activity.
module kok_backdoor
  import kok_pkg::*;
(
    input logic clk
);

  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);

  logic [PREG_W-1:0] map_view[ARCH_REGS];
  logic [LANE_BEAT_BITS-1:0] bank_view[LANES][BANKS][BANK_DEPTH];

  // HIERARCHY TAPS
  assign map_view = u_rename.map_table;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_tap
    for (genvar k = 0; k < BANKS; k++) begin : g_bank_tap
      assign bank_view[l][k] = g_lane[l].u_lane.g_bank[k].u_bank.mem;
    end
  end

  // Any micro-op leaving an issue queue, and any register write of lane 0
  // after zeroing. Every lane writes in the same cycle.
  logic issued;
  logic [BANKS-1:0] lane_writes;

  assign issued = u_issue.arith_sel || u_issue.u_mul.pop || u_issue.xlu_sel || u_issue.mem_pop;

  for (genvar k = 0; k < BANKS; k++) begin : g_write_tap
    assign lane_writes[k] = g_lane[0].u_lane.bank_wr_en[k] && !u_issue.zeroing;
  end

  // DPI ACCESS
  export "DPI-C" function kok_backdoor_read_vreg;
  export "DPI-C" function kok_backdoor_activity;

  function automatic void kok_backdoor_activity(output bit issue, output bit write);
    issue = issued;
    write = |lane_writes;
  endfunction

  function automatic void kok_backdoor_read_vreg(input int areg, output bit [VLEN-1:0] data);
    logic [PREG_W-1:0] preg;
    logic [ROW_W-1:0] row;
    preg = map_view[areg[AREG_W-1:0]];
    row = ROW_W'(preg >> 1);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        data[128*l+64*beat+:64] = bank_view[l][{preg[0], beat[0]}][row];
      end
    end
  endfunction

endmodule

bind kok_vpu kok_backdoor u_backdoor (.clk(clk));
