// Kokanee vector unit top level.
module kok_vpu
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    // DISPATCH
    input  logic             dispatch_valid,
    output logic             dispatch_ready,
    input  logic [     31:0] dispatch_insn,
    input  logic [XLEN-1:0]  dispatch_rs1,
    input  logic [XLEN-1:0]  dispatch_rs2,
    input  logic [      7:0] dispatch_vtype,
    input  logic             dispatch_vill,
    input  logic [VL_W-1:0]  dispatch_vl,
    input  logic [VL_W-1:0]  dispatch_vstart,
    input  logic [      1:0] dispatch_vxrm,
    input  logic             dispatch_epoch,

    // RESPONSE
    output logic            resp_valid,
    input  logic            resp_ready,
    output logic [     1:0] resp_kind,
    output logic [XLEN-1:0] resp_data,
    output logic [     4:0] resp_cause,
    output logic [VL_W-1:0] resp_vstart,
    output logic [XLEN-1:0] resp_tval,
    output logic            resp_vxsat,

    // MMU
    output logic             mmu_req_valid,
    input  logic             mmu_req_ready,
    output logic [VPN_W-1:0] mmu_req_vpn,
    output logic             mmu_req_store,
    input  logic             mmu_resp_valid,
    input  logic [PPN_W-1:0] mmu_resp_ppn,
    input  logic [      1:0] mmu_resp_size,
    input  logic             mmu_resp_readable,
    input  logic             mmu_resp_writable,
    input  logic [      1:0] mmu_resp_fault,
    input  logic             mmu_flush_valid,
    output logic             mmu_flush_ready,

    // INVALIDATE
    input  logic                   inval_valid,
    output logic                   inval_ready,
    input  logic [LINE_ADDR_W-1:0] inval_line,
    input  logic                   inval_all,

    // AXI4 MASTER
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [      PA_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [      PA_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    // STATUS
    output logic            status_busy,
    output logic            status_stores_pending,
    output logic            status_loads_pending,
    output logic            bus_error_valid,
    output logic [PA_W-1:0] bus_error_addr,
    output logic            bus_error_write,

    // COUNTERS
    input  logic [COUNTER_IDX_W-1:0] counter_index,
    output logic [         XLEN-1:0] counter_value,

    // TRACE
    output logic [            TRACE_SLOTS-1:0] trace_valid,
    output logic [          2*TRACE_SLOTS-1:0] trace_kind,
    output logic [TRACE_SLOTS*LINE_ADDR_W-1:0] trace_line,
    output logic [ TRACE_SLOTS*LINE_WORDS-1:0] trace_touch,
    output logic [            TRACE_SLOTS-1:0] trace_temporal
);

  // UNIT CONNECTIONS
  kok_uop_if       seq_to_rename ();
  kok_rob_alloc_if rob_alloc ();
  kok_issue_in_if  issue_in ();
  kok_commit_if    commit ();
  kok_ctrl_if      ctrl ();
  kok_preg_if      preg ();
  kok_done_if      arith_done ();
  kok_done_if      xlu_done ();
  kok_mem_done_if  mem_done ();
  kok_mem_uop_if   mem_uop ();
  kok_vrf_if       vrf ();
  kok_lbuf_if      lbuf ();

  rob_events_t  rob_events;
  vlsu_events_t vlsu_events;
  lbuf_events_t lbuf_events;

  // DECODE AND SEQUENCER
  kok_sequencer u_sequencer (
      .clk            (clk),
      .rst            (rst),
      .dispatch_valid (dispatch_valid),
      .dispatch_ready (dispatch_ready),
      .dispatch_insn  (dispatch_insn),
      .dispatch_rs1   (dispatch_rs1),
      .dispatch_rs2   (dispatch_rs2),
      .dispatch_vtype (dispatch_vtype),
      .dispatch_vill  (dispatch_vill),
      .dispatch_vl    (dispatch_vl),
      .dispatch_vstart(dispatch_vstart),
      .dispatch_vxrm  (dispatch_vxrm),
      .dispatch_epoch (dispatch_epoch),
      .uop_out        (seq_to_rename),
      .ctrl           (ctrl)
  );

  // RENAME
  kok_rename u_rename (
      .clk      (clk),
      .rst      (rst),
      .uop_in   (seq_to_rename),
      .rob_alloc(rob_alloc),
      .issue_in (issue_in),
      .commit   (commit),
      .preg     (preg),
      .ctrl     (ctrl)
  );

  // REORDER BUFFER AND TRAPS
  kok_rob u_rob (
      .clk        (clk),
      .rst        (rst),
      .alloc      (rob_alloc),
      .commit     (commit),
      .ctrl       (ctrl),
      .arith_done (arith_done),
      .xlu_done   (xlu_done),
      .mem_done   (mem_done),
      .preg       (preg),
      .resp_valid (resp_valid),
      .resp_ready (resp_ready),
      .resp_kind  (resp_kind),
      .resp_data  (resp_data),
      .resp_cause (resp_cause),
      .resp_vstart(resp_vstart),
      .resp_tval  (resp_tval),
      .resp_vxsat (resp_vxsat),
      .status_busy(status_busy),
      .events     (rob_events)
  );

  // ISSUE, LANES AND CROSS-LANE UNIT
  // BEGIN EXECUTION CLUSTER
  kok_lane_if lane_cmd ();

  logic [kok_exec_pkg::FRAG_W-1:0] mask_fragment;
  logic [DLEN-1:0] lane_rd_data;
  logic [LANES*kok_exec_pkg::SLICE_BITS-1:0] mask_slices;
  logic [DLEN-1:0] net_slices;
  logic [LANES*kok_exec_pkg::SAT_PIPES-1:0] lane_saturated;
  logic [LANES*kok_exec_pkg::LANE_BYTES-1:0] pack_values;
  logic [LANES*kok_exec_pkg::LANE_BYTES-1:0] pack_takes;
  logic [kok_exec_pkg::FRAG_W-1:0] fragment_value;
  logic [kok_exec_pkg::FRAG_W-1:0] fragment_take;
  logic [LANES*kok_exec_pkg::SLICE_BITS-1:0] spread_a_slices;
  logic [LANES*kok_exec_pkg::SLICE_BITS-1:0] spread_b_slices;
  logic [kok_exec_pkg::SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] spread_a;
  logic [kok_exec_pkg::SPREAD_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] spread_b;
  logic [kok_exec_pkg::INT_PIPES-1:0][LANES-1:0][LANE_BEAT_BITS-1:0] narrow_results;
  logic [kok_exec_pkg::INT_PIPES-1:0][LANES-1:0][BEATS-1:0][LANE_BEAT_BITS-1:0] narrow_packed;

  kok_issue u_issue (
      .clk           (clk),
      .rst           (rst),
      .issue_in      (issue_in),
      .ctrl          (ctrl),
      .preg          (preg),
      .mem_uop       (mem_uop),
      .vrf           (vrf),
      .arith_done    (arith_done),
      .lanes         (lane_cmd),
      .lane_rd_data  (lane_rd_data),
      .lane_saturated(lane_saturated)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [LANE_BEAT_BITS-1:0] lane_spread_a[kok_exec_pkg::SPREAD_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_spread_b[kok_exec_pkg::SPREAD_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_narrow_result[kok_exec_pkg::INT_PIPES];
    logic [LANE_BEAT_BITS-1:0] lane_narrow_packed[kok_exec_pkg::INT_PIPES][BEATS];

    for (genvar p = 0; p < kok_exec_pkg::INT_PIPES; p++) begin : g_int_pipe
      assign narrow_results[p][l] = lane_narrow_result[p];
      for (genvar b = 0; b < BEATS; b++) begin : g_beat
        assign lane_narrow_packed[p][b] = narrow_packed[p][l][b];
      end
    end

    for (genvar p = 0; p < kok_exec_pkg::SPREAD_PIPES; p++) begin : g_pipe
      assign lane_spread_a[p] = spread_a[p][l];
      assign lane_spread_b[p] = spread_b[p][l];
    end

    kok_lane u_lane (
        .clk           (clk),
        .rst           (rst),
        .lane_index    (LANE_W'(l)),
        .cmd           (lane_cmd),
        .mask_fragment (mask_fragment),
        .fragment_value(fragment_value),
        .fragment_take (fragment_take),
        .pack_value    (pack_values[l*kok_exec_pkg::LANE_BYTES+:kok_exec_pkg::LANE_BYTES]),
        .pack_take     (pack_takes[l*kok_exec_pkg::LANE_BYTES+:kok_exec_pkg::LANE_BYTES]),
        .vrf_rd_data   (lane_rd_data[l*LANE_BEAT_BITS+:LANE_BEAT_BITS]),
        .mask_slice    (mask_slices[l*kok_exec_pkg::SLICE_BITS+:kok_exec_pkg::SLICE_BITS]),
        .net_slice     (net_slices[l*LANE_BEAT_BITS+:LANE_BEAT_BITS]),
        .spread_a_slice(spread_a_slices[l*kok_exec_pkg::SLICE_BITS+:kok_exec_pkg::SLICE_BITS]),
        .spread_b_slice(spread_b_slices[l*kok_exec_pkg::SLICE_BITS+:kok_exec_pkg::SLICE_BITS]),
        .spread_a      (lane_spread_a),
        .spread_b      (lane_spread_b),
        .narrow_result (lane_narrow_result),
        .narrow_packed (lane_narrow_packed),
        .saturated     (lane_saturated[l*kok_exec_pkg::SAT_PIPES+:kok_exec_pkg::SAT_PIPES])
    );
  end

  kok_xlu u_xlu (
      .clk          (clk),
      .rst          (rst),
      .cmd          (lane_cmd),
      .ctrl         (ctrl),
      .xlu_done     (xlu_done),
      .mask_slices  (mask_slices),
      .net_slices   (net_slices),
      .mask_fragment (mask_fragment),
      .pack_values   (pack_values),
      .pack_takes    (pack_takes),
      .fragment_value(fragment_value),
      .fragment_take (fragment_take)
  );

  kok_xlu_spread u_spread (
      .clk          (clk),
      .rst          (rst),
      .lanes        (lane_cmd),
      .slices_a       (spread_a_slices),
      .slices_b       (spread_b_slices),
      .operand_a      (spread_a),
      .operand_b      (spread_b),
      .narrow_results (narrow_results),
      .narrow_packed  (narrow_packed)
  );
  // END EXECUTION CLUSTER

  // LOAD-STORE UNIT
  kok_vlsu u_vlsu (
      .clk                  (clk),
      .rst                  (rst),
      .mem_uop              (mem_uop),
      .vrf                  (vrf),
      .lbuf                 (lbuf),
      .mem_done             (mem_done),
      .preg                 (preg),
      .ctrl                 (ctrl),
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
      .status_stores_pending(status_stores_pending),
      .status_loads_pending (status_loads_pending),
      .events               (vlsu_events)
  );

  // LINE BUFFER AND AXI
  kok_lbuf u_lbuf (
      .clk            (clk),
      .rst            (rst),
      .init_done      (ctrl.init_done),
      .lbuf           (lbuf),
      .inval_valid    (inval_valid),
      .inval_ready    (inval_ready),
      .inval_line     (inval_line),
      .inval_all      (inval_all),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awlock     (axi_awlock),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .bus_error_valid(bus_error_valid),
      .bus_error_addr (bus_error_addr),
      .bus_error_write(bus_error_write),
      .trace_valid    (trace_valid),
      .trace_kind     (trace_kind),
      .trace_line     (trace_line),
      .trace_touch    (trace_touch),
      .trace_temporal (trace_temporal),
      .events         (lbuf_events)
  );

  // COUNTERS
  kok_counters u_counters (
      .clk          (clk),
      .rst          (rst),
      .rob_events   (rob_events),
      .vlsu_events  (vlsu_events),
      .lbuf_events  (lbuf_events),
      .counter_index(counter_index),
      .counter_value(counter_value)
  );

endmodule
