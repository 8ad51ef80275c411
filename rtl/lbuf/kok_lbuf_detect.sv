// Detection table holding the temporal bit of recently evicted lines.
module kok_lbuf_detect
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,

    // LOOKUP
    input  logic [LINE_ADDR_W-1:0] lookup_line,
    output logic                   lookup_nontemporal,
    output logic                   lookup_known,        // line evicted recently

    // EVICTION RECORD
    input logic                   record_valid,
    input logic [LINE_ADDR_W-1:0] record_line,
    input logic                   record_temporal
);

  localparam int unsigned IDX_W = $clog2(DETECT_ENTRIES);

  typedef logic [DETECT_ENTRIES-1:0] mask_t;

  logic valid[DETECT_ENTRIES];
  logic temporal[DETECT_ENTRIES];
  logic [LINE_ADDR_W-1:0] line[DETECT_ENTRIES];

  // lowest set bit, with an OR tree per bit rather than a borrow chain
  function automatic mask_t lowest(mask_t mask);
    mask_t first;
    for (int unsigned i = 0; i < DETECT_ENTRIES; i++) begin
      first[i] = mask[i] && ((mask & ((mask_t'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  // LOOKUP
  mask_t lookup_match;

  always_comb begin
    lookup_nontemporal = 1'b0;
    for (int unsigned i = 0; i < DETECT_ENTRIES; i++) begin
      lookup_match[i] = valid[i] && (line[i] == lookup_line);
      if (lookup_match[i] && !temporal[i]) lookup_nontemporal = 1'b1;
    end
  end

  assign lookup_known = lookup_match != '0;

  // RECORD STAGE
  // Evictions are recorded a cycle late to keep the compare off the fill path.
  logic record_q;
  logic [LINE_ADDR_W-1:0] record_line_q;
  logic record_temporal_q;

  always_ff @(posedge clk) begin
    if (rst) record_q <= 1'b0;
    else record_q <= record_valid;
  end

  always_ff @(posedge clk) begin
    if (record_valid) begin
      record_line_q     <= record_line;
      record_temporal_q <= record_temporal;
    end
  end

  // ENTRY CHOICE
  mask_t record_match;
  mask_t empty;
  logic [0:0][DETECT_ENTRIES-1:0] pick_mask;
  logic [0:0][DETECT_ENTRIES-1:0] pick_onehot;
  mask_t target;
  logic [IDX_W-1:0] target_idx;

  always_comb begin
    for (int unsigned i = 0; i < DETECT_ENTRIES; i++) begin
      record_match[i] = valid[i] && (line[i] == record_line_q);
      empty[i] = !valid[i];
    end
  end

  always_comb begin
    if (record_match != '0) target = record_match;
    else if (empty != '0) target = lowest(empty);
    else target = pick_onehot[0];
    target_idx = '0;
    for (int unsigned i = 0; i < DETECT_ENTRIES; i++) begin
      if (target[i]) target_idx = target_idx | IDX_W'(i);
    end
  end

  assign pick_mask = '1;

  // UPDATE
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned i = 0; i < DETECT_ENTRIES; i++) valid[i] <= 1'b0;
    end else if (record_q) begin
      valid[target_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_q) begin
      line[target_idx]     <= record_line_q;
      temporal[target_idx] <= record_temporal_q;
    end
  end

  // the table is aged only by evictions
  kok_lbuf_lru #(
      .ENTRIES(DETECT_ENTRIES),
      .TOUCHES(1),
      .PICKS  (1)
  ) u_lru (
      .clk        (clk),
      .rst        (rst),
      .touch_valid(record_q),
      .touch_idx  (target_idx),
      .pick_mask  (pick_mask),
      .pick_onehot(pick_onehot)
  );

endmodule
