// Miss status registers, one per AXI read ID, with their fill data and waiting requests.
module kok_lbuf_mshr
  import kok_pkg::*;
#(
    localparam int unsigned ID_W = AXI_ID_W
) (
    input logic clk,
    input logic rst,

    // LOOKUP
    input  logic [LINE_ADDR_W-1:0] lookup_line,
    output logic                   join_hit,
    input  logic [LINE_ADDR_W-1:0] store_line,
    output logic                   store_blocked, // a read of the line is outstanding

    // ALLOCATE AND JOIN
    output logic                   free_valid,
    output logic                   request_ready,  // room for another AR
    input  logic                   alloc_valid,
    input  logic [LINE_ADDR_W-1:0] alloc_line,
    input  logic [ LOAD_TAG_W-1:0] alloc_tag,
    input  logic                   alloc_indexed,
    input  logic                   alloc_fill,     // allocates a line when it returns
    input  logic                   alloc_temporal, // detection table marks the line temporal
    input  logic                   alloc_fresh,    // detection table does not hold the line
    input  logic [ LINE_WORDS-1:0] alloc_touch,
    input  logic                   join_valid,
    input  logic [ LOAD_TAG_W-1:0] join_tag,
    input  logic [ LINE_WORDS-1:0] join_touch,

    // AXI READ
    output logic                   axi_arvalid,
    input  logic                   axi_arready,
    output logic [       ID_W-1:0] axi_arid,
    output logic [LINE_ADDR_W-1:0] axi_arline,
    input  logic                   axi_rvalid,
    input  logic [       ID_W-1:0] axi_rid,
    input  logic [ AXI_DATA_W-1:0] axi_rdata,
    input  logic                   axi_rerror,

    // COMPLETED FILLS
    output logic                   done_valid,
    output logic [       ID_W-1:0] done_id,
    output logic [ LOAD_TAG_W-1:0] done_head,
    output logic [LINE_ADDR_W-1:0] done_line,
    output logic                   done_fill,
    output logic                   done_error,
    input  logic                   done_pop,
    output logic [  LINE_BITS-1:0] done_data,   // from the cycle after the pop

    // DELIVERY
    input  logic [       ID_W-1:0] deliver_id,
    output logic [LINE_ADDR_W-1:0] deliver_line,
    output logic                   deliver_fill,
    output logic                   deliver_indexed,
    output logic [ LINE_WORDS-1:0] deliver_touch,
    output logic                   deliver_temporal,
    output logic                   deliver_fresh,
    output logic [ LOAD_TAG_W-1:0] deliver_tail,
    input  logic [ LOAD_TAG_W-1:0] walk_tag,
    output logic [ LOAD_TAG_W-1:0] walk_next,
    input  logic                   release_valid,

    // INVALIDATE
    input logic                   inval_valid,
    input logic                   inval_all,
    input logic [LINE_ADDR_W-1:0] inval_line
);

  localparam int unsigned LINE_BEATS = AXI_BEATS_PER_LINE;
  localparam int unsigned BEAT_W = (LINE_BEATS > 1) ? $clog2(LINE_BEATS) : 1;
  localparam int unsigned AR_DEPTH = 2;

  typedef logic [READ_IDS-1:0] mask_t;

  // ENTRIES
  logic [READ_IDS-1:0] valid;
  logic [READ_IDS-1:0] open;  // accepts joins
  logic [READ_IDS-1:0] fill;
  logic [READ_IDS-1:0] indexed;
  logic [READ_IDS-1:0] error;
  logic [READ_IDS-1:0] temporal;
  logic [READ_IDS-1:0] fresh;  // no recent tour, so any second request is reuse
  logic [LINE_ADDR_W-1:0] line[READ_IDS];
  logic [LINE_WORDS-1:0] touch[READ_IDS];
  logic [BEAT_W-1:0] beat[READ_IDS];
  logic [LOAD_TAG_W-1:0] head[READ_IDS];
  logic [LOAD_TAG_W-1:0] tail[READ_IDS];
  logic [LOAD_TAG_W-1:0] next[LOAD_TAGS];

  // lowest set bit, with an OR tree per bit rather than a borrow chain
  function automatic mask_t lowest(mask_t mask);
    mask_t first;
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      first[i] = mask[i] && ((mask & ((mask_t'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  function automatic logic [ID_W-1:0] encode(mask_t onehot);
    logic [ID_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      if (onehot[i]) idx = idx | ID_W'(i);
    end
    return idx;
  endfunction

  // LOOKUP
  mask_t join_match;
  mask_t store_match;
  mask_t inval_match;
  mask_t free_mask;

  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      join_match[i]  = valid[i] && open[i] && (line[i] == lookup_line);
      store_match[i] = valid[i] && (line[i] == store_line);
      inval_match[i] = valid[i] && (inval_all || (line[i] == inval_line));
    end
  end

  logic [ID_W-1:0] join_id;
  logic [ID_W-1:0] free_id;

  assign join_hit = |join_match;
  assign join_id = encode(join_match);
  assign store_blocked = |store_match;
  assign free_mask = lowest(~valid);
  assign free_valid = ~&valid;
  assign free_id = encode(free_mask);

  // RESPONSE BEATS
  logic r_q;
  logic [ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic r_error_q;
  logic [BEAT_W-1:0] r_beat;
  logic r_last;

  always_ff @(posedge clk) begin
    if (rst) r_q <= 1'b0;
    else r_q <= axi_rvalid;
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid) begin
      r_id_q    <= axi_rid;
      r_data_q  <= axi_rdata;
      r_error_q <= axi_rerror;
    end
  end

  assign r_beat = beat[r_id_q];
  assign r_last = (r_beat == BEAT_W'(LINE_BEATS - 1));

  // ENTRY UPDATE
  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
      open  <= '0;
      fill  <= '0;
    end else begin
      if (inval_valid) begin
        open <= open & ~inval_match;
        fill <= fill & ~inval_match;
      end
      if (done_pop) open[done_id] <= 1'b0;
      if (release_valid) valid[deliver_id] <= 1'b0;
      if (alloc_valid) begin
        valid[free_id] <= 1'b1;
        open[free_id]  <= alloc_indexed;
        fill[free_id]  <= alloc_fill;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_q) begin
      beat[r_id_q] <= r_last ? '0 : r_beat + 1'b1;
      if (r_error_q) error[r_id_q] <= 1'b1;
    end

    if (join_valid) begin
      next[tail[join_id]] <= join_tag;
      tail[join_id]       <= join_tag;
      touch[join_id]      <= touch[join_id] | join_touch;
      if (fresh[join_id] || (touch[join_id] & join_touch) != '0) temporal[join_id] <= 1'b1;
    end

    // allocation never meets a beat or a join of the same entry
    if (alloc_valid) begin
      line[free_id]     <= alloc_line;
      indexed[free_id]  <= alloc_indexed;
      error[free_id]    <= 1'b0;
      beat[free_id]     <= '0;
      head[free_id]     <= alloc_tag;
      tail[free_id]     <= alloc_tag;
      touch[free_id]    <= alloc_touch;
      temporal[free_id] <= alloc_temporal;
      fresh[free_id]    <= alloc_fresh;
    end
  end

  // READ ADDRESS QUEUE
  logic ar_push_ready;
  logic ar_pop_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AR_DEPTH+1)-1:0] ar_count;  // ready is enough here
  /* verilator lint_on UNUSEDSIGNAL */

  kok_fifo #(
      .WIDTH(ID_W + LINE_ADDR_W),
      .DEPTH(AR_DEPTH)
  ) u_ar_queue (
      .clk       (clk),
      .rst       (rst),
      .flush     (1'b0),
      .push_valid(alloc_valid),
      .push_ready(ar_push_ready),
      .push_data ({free_id, alloc_line}),
      .pop_valid (ar_pop_valid),
      .pop_ready (axi_arready),
      .pop_data  ({axi_arid, axi_arline}),
      .count     (ar_count)
  );

  assign request_ready = ar_push_ready;
  assign axi_arvalid   = ar_pop_valid && !rst;

  // COMPLETION QUEUE
  // One entry per ID, so it never fills and R is never held.
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_push_ready;  // never low, checked by assertion
  logic [$clog2(READ_IDS+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kok_fifo #(
      .WIDTH(ID_W),
      .DEPTH(READ_IDS)
  ) u_done_queue (
      .clk       (clk),
      .rst       (rst),
      .flush     (1'b0),
      .push_valid(r_q && r_last),
      .push_ready(done_push_ready),
      .push_data (r_id_q),
      .pop_valid (done_valid),
      .pop_ready (done_pop),
      .pop_data  (done_id),
      .count     (done_count)
  );

  assign done_head  = head[done_id];
  assign done_line  = line[done_id];
  assign done_fill  = fill[done_id] && !error[done_id];
  assign done_error = error[done_id];

  // FILL DATA
  for (genvar b = 0; b < LINE_BEATS; b++) begin : g_beat
    kok_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(READ_IDS)
    ) u_data (
        .clk    (clk),
        .rd_en  (done_pop),
        .rd_addr(done_id),
        .rd_data(done_data[b*AXI_DATA_W+:AXI_DATA_W]),
        .wr_en  (r_q && r_beat == BEAT_W'(b)),
        .wr_addr(r_id_q),
        .wr_data(r_data_q)
    );
  end

  // DELIVERY
  assign deliver_line = line[deliver_id];
  assign deliver_fill = fill[deliver_id];
  assign deliver_indexed = indexed[deliver_id];
  assign deliver_touch = touch[deliver_id];
  assign deliver_temporal = temporal[deliver_id];
  assign deliver_fresh = fresh[deliver_id];
  assign deliver_tail = tail[deliver_id];
  assign walk_next = next[walk_tag];

endmodule
