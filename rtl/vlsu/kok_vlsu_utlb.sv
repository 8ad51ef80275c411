// Fully associative micro-TLB with its MMU request port.
module kok_vlsu_utlb
  import kok_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input logic clk,
    input logic rst,

    // LOOKUP
    input  logic       [VPN_W-1:0] lookup_vpn     [PORTS],
    output logic                   lookup_hit     [PORTS],
    output logic       [PPN_W-1:0] lookup_ppn     [PORTS],
    output page_size_e             lookup_size    [PORTS],
    output logic                   lookup_readable[PORTS],
    output logic                   lookup_writable[PORTS],

    // MISS FROM GENERATION
    input  logic                   miss_valid,
    output logic                   miss_ready,
    input  logic       [VPN_W-1:0] miss_vpn,
    input  logic                   miss_store,
    output logic                   answer_valid,
    output mmu_fault_e             answer_fault,
    output logic                   answer_readable,
    output logic                   answer_writable,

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

    output logic busy,
    output logic miss_event
);

  localparam int unsigned ENTRIES = UTLB_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned LEVEL_BITS = 9;  // VPN bits per Sv39 level

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    logic             readable;
    logic             writable;
  } entry_t;

  logic   [ENTRIES-1:0] valid;
  entry_t               entries                                       [ENTRIES];
  logic   [ENTRY_W-1:0] next_victim;

  logic                 request_pending;  // waiting for mmu_req_ready
  logic                 outstanding;  // waiting for the response
  logic   [  VPN_W-1:0] request_vpn;
  logic                 request_store;
  logic   [ENTRY_W-1:0] request_slot;

  logic                 flush;
  logic                 take_miss;

  function automatic logic covers(page_size_e size, logic [VPN_W-1:0] page, logic [VPN_W-1:0] vpn);
    logic [VPN_W-1:0] care;
    unique case (size)
      PAGE_2M: care = {{(VPN_W - LEVEL_BITS) {1'b1}}, {LEVEL_BITS{1'b0}}};
      PAGE_1G: care = {{(VPN_W - 2 * LEVEL_BITS) {1'b1}}, {(2 * LEVEL_BITS) {1'b0}}};
      default: care = '1;
    endcase
    return ((page ^ vpn) & care) == '0;
  endfunction

  // LOOKUP PORTS
  // Entries never overlap while the page tables are consistent, so the
  // outputs are an OR over the hitting entries.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      lookup_hit[p]      = 1'b0;
      lookup_ppn[p]      = '0;
      lookup_size[p]     = PAGE_4K;
      lookup_readable[p] = 1'b0;
      lookup_writable[p] = 1'b0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (valid[e] && covers(entries[e].size, entries[e].vpn, lookup_vpn[p])) begin
          lookup_hit[p]      = 1'b1;
          lookup_ppn[p]      = lookup_ppn[p] | entries[e].ppn;
          lookup_size[p]     = page_size_e'(lookup_size[p] | entries[e].size);
          lookup_readable[p] = lookup_readable[p] | entries[e].readable;
          lookup_writable[p] = lookup_writable[p] | entries[e].writable;
        end
      end
    end
  end

  // REFILL SLOT
  // A store that found a read-only entry asks again, and the answer must
  // replace that entry rather than add a second one for the same page.
  logic               slot_match;
  logic [ENTRY_W-1:0] slot_index;
  logic               slot_free;
  logic [ENTRY_W-1:0] free_index;

  always_comb begin
    slot_match = 1'b0;
    slot_index = '0;
    slot_free  = 1'b0;
    free_index = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid[e] && covers(entries[e].size, entries[e].vpn, miss_vpn)) begin
        slot_match = 1'b1;
        slot_index = ENTRY_W'(e);
      end
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        slot_free  = 1'b1;
        free_index = ENTRY_W'(e);
      end
    end
  end

  // MMU HANDSHAKE
  assign busy = request_pending || outstanding;
  assign mmu_flush_ready = !rst && !busy;
  assign flush = mmu_flush_valid && mmu_flush_ready;
  assign miss_ready = !rst && !busy && !mmu_flush_valid;
  assign take_miss = miss_valid && miss_ready;
  assign mmu_req_valid = !rst && request_pending;
  assign mmu_req_vpn = request_vpn;
  assign mmu_req_store = request_store;
  assign miss_event = take_miss;

  always_ff @(posedge clk) begin
    if (rst) begin
      request_pending <= 1'b0;
      outstanding     <= 1'b0;
      request_vpn     <= '0;
      request_store   <= 1'b0;
      request_slot    <= '0;
    end else begin
      if (take_miss) begin
        request_pending <= 1'b1;
        request_vpn     <= miss_vpn;
        request_store   <= miss_store;
        request_slot    <= slot_match ? slot_index : (slot_free ? free_index : next_victim);
      end
      if (request_pending && mmu_req_ready) begin
        request_pending <= 1'b0;
        outstanding     <= 1'b1;
      end
      if (outstanding && mmu_resp_valid) outstanding <= 1'b0;
    end
  end

  // ANSWER TO GENERATION
  assign answer_valid = outstanding && mmu_resp_valid;
  assign answer_fault = mmu_fault_e'(mmu_resp_fault);
  assign answer_readable = mmu_resp_readable;
  assign answer_writable = mmu_resp_writable;

  // ENTRIES
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid <= '0;
    end else if (answer_valid) begin
      valid[request_slot] <= (answer_fault == MMU_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid) begin
      entries[request_slot] <= '{
          vpn: request_vpn,
          ppn: mmu_resp_ppn,
          size: page_size_e'(mmu_resp_size),
          readable: mmu_resp_readable,
          writable: mmu_resp_writable
      };
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      next_victim <= '0;
    end else if (answer_valid && request_slot == next_victim) begin
      next_victim <= next_victim + 1'b1;
    end
  end

endmodule
