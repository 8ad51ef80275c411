`timescale 1ns / 1ps

module kok_gate_reset_tb
  import kok_pkg::*;
;

  localparam int unsigned ZEROING_LIMIT = 40;  // cycles from reset release to dispatch_ready
  localparam int unsigned WATCH_CYCLES = 80;

  int unsigned reset_cycles;
  int unsigned errors;
  int unsigned ready_cycle;
  bit ready_seen;

  logic clk;
  logic rst;

  // INPUTS
  logic dispatch_valid;
  logic [31:0] dispatch_insn;
  logic [XLEN-1:0] dispatch_rs1;
  logic [XLEN-1:0] dispatch_rs2;
  logic [7:0] dispatch_vtype;
  logic dispatch_vill;
  logic [VL_W-1:0] dispatch_vl;
  logic [VL_W-1:0] dispatch_vstart;
  logic [1:0] dispatch_vxrm;
  logic dispatch_epoch;
  logic resp_ready;
  logic mmu_req_ready;
  logic mmu_resp_valid;
  logic [PPN_W-1:0] mmu_resp_ppn;
  logic [1:0] mmu_resp_size;
  logic mmu_resp_readable;
  logic mmu_resp_writable;
  logic [1:0] mmu_resp_fault;
  logic mmu_flush_valid;
  logic inval_valid;
  logic [LINE_ADDR_W-1:0] inval_line;
  logic inval_all;
  logic axi_awready;
  logic axi_wready;
  logic axi_bvalid;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arready;
  logic axi_rvalid;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic [COUNTER_IDX_W-1:0] counter_index;

  // OUTPUTS
  logic dispatch_ready;
  logic resp_valid;
  logic [1:0] resp_kind;
  logic [XLEN-1:0] resp_data;
  logic [4:0] resp_cause;
  logic [VL_W-1:0] resp_vstart;
  logic [XLEN-1:0] resp_tval;
  logic resp_vxsat;
  logic mmu_req_valid;
  logic [VPN_W-1:0] mmu_req_vpn;
  logic mmu_req_store;
  logic mmu_flush_ready;
  logic inval_ready;
  logic axi_awvalid;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [PA_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bready;
  logic axi_arvalid;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [PA_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rready;
  logic status_busy;
  logic status_stores_pending;
  logic status_loads_pending;
  logic bus_error_valid;
  logic [PA_W-1:0] bus_error_addr;
  logic bus_error_write;
  logic [XLEN-1:0] counter_value;
  logic [TRACE_SLOTS-1:0] trace_valid;
  logic [2*TRACE_SLOTS-1:0] trace_kind;
  logic [TRACE_SLOTS*LINE_ADDR_W-1:0] trace_line;
  logic [TRACE_SLOTS*LINE_WORDS-1:0] trace_touch;
  logic [TRACE_SLOTS-1:0] trace_temporal;

  kok_vpu u_vpu (
      .clk                  (clk),
      .rst                  (rst),
      .dispatch_valid       (dispatch_valid),
      .dispatch_ready       (dispatch_ready),
      .dispatch_insn        (dispatch_insn),
      .dispatch_rs1         (dispatch_rs1),
      .dispatch_rs2         (dispatch_rs2),
      .dispatch_vtype       (dispatch_vtype),
      .dispatch_vill        (dispatch_vill),
      .dispatch_vl          (dispatch_vl),
      .dispatch_vstart      (dispatch_vstart),
      .dispatch_vxrm        (dispatch_vxrm),
      .dispatch_epoch       (dispatch_epoch),
      .resp_valid           (resp_valid),
      .resp_ready           (resp_ready),
      .resp_kind            (resp_kind),
      .resp_data            (resp_data),
      .resp_cause           (resp_cause),
      .resp_vstart          (resp_vstart),
      .resp_tval            (resp_tval),
      .resp_vxsat           (resp_vxsat),
      .mmu_req_valid        (mmu_req_valid),
      .mmu_req_ready        (mmu_req_ready),
      .mmu_req_vpn          (mmu_req_vpn),
      .mmu_req_store        (mmu_req_store),
      .mmu_resp_valid       (mmu_resp_valid),
      .mmu_resp_ppn         (mmu_resp_ppn),
      .mmu_resp_size        (mmu_resp_size),
      .mmu_resp_readable    (mmu_resp_readable),
      .mmu_resp_writable    (mmu_resp_writable),
      .mmu_resp_fault       (mmu_resp_fault),
      .mmu_flush_valid      (mmu_flush_valid),
      .mmu_flush_ready      (mmu_flush_ready),
      .inval_valid          (inval_valid),
      .inval_ready          (inval_ready),
      .inval_line           (inval_line),
      .inval_all            (inval_all),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_awid             (axi_awid),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awsize           (axi_awsize),
      .axi_awburst          (axi_awburst),
      .axi_awlock           (axi_awlock),
      .axi_awcache          (axi_awcache),
      .axi_awprot           (axi_awprot),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .axi_bid              (axi_bid),
      .axi_bresp            (axi_bresp),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arlock           (axi_arlock),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .status_busy          (status_busy),
      .status_stores_pending(status_stores_pending),
      .status_loads_pending (status_loads_pending),
      .bus_error_valid      (bus_error_valid),
      .bus_error_addr       (bus_error_addr),
      .bus_error_write      (bus_error_write),
      .counter_index        (counter_index),
      .counter_value        (counter_value),
      .trace_valid          (trace_valid),
      .trace_kind           (trace_kind),
      .trace_line           (trace_line),
      .trace_touch          (trace_touch),
      .trace_temporal       (trace_temporal)
  );

  // CLOCK
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECKS
  // Only the first failure is printed in full, because one unknown flop
  // usually spreads to several outputs in the next cycles.
  function automatic void fail(input string message);
    if (errors == 0) $display("kok_gate_reset: FAIL %s", message);
    errors++;
  endfunction

  function automatic void expect_known(input string name, input logic [XLEN-1:0] value, input int cycle);
    if ($isunknown(value)) fail($sformatf("%s = %b is unknown %0d cycles after reset", name, value, cycle));
  endfunction

  function automatic void expect_low(input string name, input logic value, input int cycle);
    if (value !== 1'b0) fail($sformatf("%s = %b in reset cycle %0d, expected 0", name, value, cycle));
  endfunction

  // Every valid and ready output must be low while rst is high.
  function automatic void check_in_reset(input int cycle);
    expect_low("dispatch_ready", dispatch_ready, cycle);
    expect_low("resp_valid", resp_valid, cycle);
    expect_low("mmu_req_valid", mmu_req_valid, cycle);
    expect_low("mmu_flush_ready", mmu_flush_ready, cycle);
    expect_low("inval_ready", inval_ready, cycle);
    expect_low("axi_awvalid", axi_awvalid, cycle);
    expect_low("axi_wvalid", axi_wvalid, cycle);
    expect_low("axi_bready", axi_bready, cycle);
    expect_low("axi_arvalid", axi_arvalid, cycle);
    expect_low("axi_rready", axi_rready, cycle);
    expect_low("bus_error_valid", bus_error_valid, cycle);
    for (int s = 0; s < TRACE_SLOTS; s++) expect_low($sformatf("trace_valid[%0d]", s), trace_valid[s], cycle);
  endfunction

  // Handshake and status outputs, and the counter selected one cycle earlier
  function automatic void check_after_reset(input int cycle);
    expect_known("dispatch_ready", dispatch_ready, cycle);
    expect_known("resp_valid", resp_valid, cycle);
    expect_known("mmu_req_valid", mmu_req_valid, cycle);
    expect_known("mmu_flush_ready", mmu_flush_ready, cycle);
    expect_known("inval_ready", inval_ready, cycle);
    expect_known("axi_awvalid", axi_awvalid, cycle);
    expect_known("axi_wvalid", axi_wvalid, cycle);
    expect_known("axi_bready", axi_bready, cycle);
    expect_known("axi_arvalid", axi_arvalid, cycle);
    expect_known("axi_rready", axi_rready, cycle);
    expect_known("status_busy", status_busy, cycle);
    expect_known("status_stores_pending", status_stores_pending, cycle);
    expect_known("status_loads_pending", status_loads_pending, cycle);
    expect_known("bus_error_valid", bus_error_valid, cycle);
    for (int s = 0; s < TRACE_SLOTS; s++) expect_known($sformatf("trace_valid[%0d]", s), trace_valid[s], cycle);
    if (cycle > 0) expect_known($sformatf("counter_value of counter %0d", (cycle - 1) % COUNTERS), counter_value, cycle);
  endfunction

  // STIMULUS
  // Inputs are idle from time zero and every flop starts unknown. Sinks are
  // ready so that nothing the unit offered would wait.
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    errors = 0;
    ready_seen = 0;
    rst = 1'b1;
    dispatch_valid = 1'b0;
    dispatch_insn = '0;
    dispatch_rs1 = '0;
    dispatch_rs2 = '0;
    dispatch_vtype = '0;
    dispatch_vill = 1'b0;
    dispatch_vl = '0;
    dispatch_vstart = '0;
    dispatch_vxrm = '0;
    dispatch_epoch = 1'b0;
    resp_ready = 1'b1;
    mmu_req_ready = 1'b1;
    mmu_resp_valid = 1'b0;
    mmu_resp_ppn = '0;
    mmu_resp_size = '0;
    mmu_resp_readable = 1'b0;
    mmu_resp_writable = 1'b0;
    mmu_resp_fault = '0;
    mmu_flush_valid = 1'b0;
    inval_valid = 1'b0;
    inval_line = '0;
    inval_all = 1'b0;
    axi_awready = 1'b1;
    axi_wready = 1'b1;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    axi_arready = 1'b1;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    counter_index = '0;

    // Reset hold
    for (int cycle = 0; cycle < reset_cycles; cycle++) begin
      @(negedge clk);
      check_in_reset(cycle);
    end
    rst = 1'b0;

    // After release
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      counter_index = COUNTER_IDX_W'(cycle % COUNTERS);
      @(negedge clk);
      check_after_reset(cycle);
      if (!ready_seen && dispatch_ready === 1'b1) begin
        ready_seen = 1;
        ready_cycle = cycle;
      end
    end
    if (!ready_seen) fail($sformatf("dispatch_ready still low %0d cycles after reset", WATCH_CYCLES));
    else if (ready_cycle >= ZEROING_LIMIT)
      fail($sformatf("dispatch_ready rose %0d cycles after reset, limit %0d", ready_cycle, ZEROING_LIMIT));

    if (errors == 0)
      $display("kok_gate_reset: PASS reset held %0d cycles, %0d cycles watched, dispatch_ready after %0d cycles",
               reset_cycles, WATCH_CYCLES, ready_cycle);
    else $display("kok_gate_reset: %0d checks failed", errors);
    $finish;
  end

endmodule
