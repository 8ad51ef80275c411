// Event counters that software reads through the counter port.
module kok_counters
  import kok_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst,
    input  rob_events_t              rob_events,
    input  vlsu_events_t             vlsu_events,
    input  lbuf_events_t             lbuf_events,
    input  logic [COUNTER_IDX_W-1:0] counter_index,
    output logic [         XLEN-1:0] counter_value
);

  logic [XLEN-1:0] counts[COUNTERS];
  logic [1:0] increments[COUNTERS];

  // EVENT MAP
  always_comb begin
    increments[CNT_CYCLES]       = 2'd1;
    increments[CNT_INSTRUCTIONS] = rob_events.instructions;
    increments[CNT_UOPS]         = rob_events.uops;
    increments[CNT_TRAPS]        = {1'b0, rob_events.trap};
    increments[CNT_LOOKUPS]      = {1'b0, lbuf_events.lookup} + {1'b0, lbuf_events.store};
    increments[CNT_HITS]         = {1'b0, lbuf_events.hit} + {1'b0, lbuf_events.store_hit};
    increments[CNT_MISSES]       = {1'b0, lbuf_events.miss};
    increments[CNT_JOINS]        = {1'b0, lbuf_events.mshr_join};
    increments[CNT_ALLOCATIONS]  = {1'b0, lbuf_events.allocate};
    increments[CNT_EVICTIONS]    = {1'b0, lbuf_events.evict};
    increments[CNT_NO_ALLOCATE]  = {1'b0, lbuf_events.no_allocate};
    increments[CNT_ALL_PINNED]   = {1'b0, lbuf_events.all_pinned};
    increments[CNT_AXI_READS]    = {1'b0, lbuf_events.axi_read};
    increments[CNT_AXI_WRITES]   = {1'b0, lbuf_events.axi_write};
    increments[CNT_BUS_ERRORS]   = {1'b0, lbuf_events.bus_error};
    increments[CNT_TLB_MISSES]   = {1'b0, vlsu_events.tlb_miss};
  end

  // COUNT
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned i = 0; i < COUNTERS; i++) counts[i] <= '0;
      counter_value <= '0;
    end else begin
      for (int unsigned i = 0; i < COUNTERS; i++) counts[i] <= counts[i] + XLEN'(increments[i]);
      counter_value <= counts[counter_index];
    end
  end

endmodule
