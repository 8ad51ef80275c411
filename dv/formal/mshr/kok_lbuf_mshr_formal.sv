// Miss status registers under the line buffer's rules, for SymbiYosys.
module kok_lbuf_mshr_formal
  import kok_pkg::*;
(
    input logic                   clk,
    input logic                   free_rst,
    input logic [LINE_ADDR_W-1:0] lookup_line,
    input logic [LINE_ADDR_W-1:0] store_line,
    input logic                   alloc_valid,
    input logic [ LOAD_TAG_W-1:0] alloc_tag,
    input logic                   alloc_indexed,
    input logic                   alloc_fill,
    input logic [ LINE_WORDS-1:0] alloc_touch,
    input logic                   join_valid,
    input logic [ LOAD_TAG_W-1:0] join_tag,
    input logic [ LINE_WORDS-1:0] join_touch,
    input logic                   axi_arready,
    input logic                   axi_rvalid,
    input logic [   AXI_ID_W-1:0] axi_rid,
    input logic [ AXI_DATA_W-1:0] axi_rdata,
    input logic                   axi_rerror,
    input logic                   done_pop,
    input logic [   AXI_ID_W-1:0] deliver_id,
    input logic [ LOAD_TAG_W-1:0] walk_tag,
    input logic                   release_valid,
    input logic                   inval_valid,
    input logic                   inval_all,
    input logic [LINE_ADDR_W-1:0] inval_line
);

  localparam int unsigned BEATS = AXI_BEATS_PER_LINE;

  logic started;
  logic rst;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst = free_rst || !started;

  // DESIGN
  logic join_hit;
  logic store_blocked;
  logic free_valid;
  logic request_ready;
  logic axi_arvalid;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [LINE_ADDR_W-1:0] axi_arline;
  logic done_valid;
  logic [AXI_ID_W-1:0] done_id;
  logic [LOAD_TAG_W-1:0] done_head;
  logic [LINE_ADDR_W-1:0] done_line;
  logic done_fill;
  logic done_error;
  logic [LINE_BITS-1:0] done_data;
  logic [LINE_ADDR_W-1:0] deliver_line;
  logic deliver_fill;
  logic deliver_indexed;
  logic [LINE_WORDS-1:0] deliver_touch;
  logic deliver_temporal;
  logic [LOAD_TAG_W-1:0] deliver_tail;
  logic [LOAD_TAG_W-1:0] walk_next;

  kok_lbuf_mshr u_mshr (
      .clk             (clk),
      .rst             (rst),
      .lookup_line     (lookup_line),
      .join_hit        (join_hit),
      .store_line      (store_line),
      .store_blocked   (store_blocked),
      .free_valid      (free_valid),
      .request_ready   (request_ready),
      .alloc_valid     (alloc_valid),
      .alloc_line      (lookup_line),
      .alloc_tag       (alloc_tag),
      .alloc_indexed   (alloc_indexed),
      .alloc_fill      (alloc_fill),
      .alloc_touch     (alloc_touch),
      .join_valid      (join_valid),
      .join_tag        (join_tag),
      .join_touch      (join_touch),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_arline      (axi_arline),
      .axi_rvalid      (axi_rvalid),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rerror      (axi_rerror),
      .done_valid      (done_valid),
      .done_id         (done_id),
      .done_head       (done_head),
      .done_line       (done_line),
      .done_fill       (done_fill),
      .done_error      (done_error),
      .done_pop        (done_pop),
      .done_data       (done_data),
      .deliver_id      (deliver_id),
      .deliver_line    (deliver_line),
      .deliver_fill    (deliver_fill),
      .deliver_indexed (deliver_indexed),
      .deliver_touch   (deliver_touch),
      .deliver_temporal(deliver_temporal),
      .deliver_tail    (deliver_tail),
      .walk_tag        (walk_tag),
      .walk_next       (walk_next),
      .release_valid   (release_valid),
      .inval_valid     (inval_valid),
      .inval_all       (inval_all),
      .inval_line      (inval_line)
  );

  // ID LIFE CYCLE
  // Each ID goes from free to allocated, read requested, read complete,
  // popped for delivery and back to free. The harness keeps its own copy of
  // that cycle, from the ports alone.
  logic [READ_IDS-1:0] allocated;
  logic [READ_IDS-1:0] requested;
  logic [READ_IDS-1:0] completed;
  logic [READ_IDS-1:0] popped;
  logic [$clog2(BEATS)-1:0] beats[READ_IDS];
  logic [AXI_ID_W-1:0] free_id;
  logic r_valid_q;
  logic [AXI_ID_W-1:0] r_id_q;

  always_comb begin
    free_id = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (!allocated[i]) free_id = AXI_ID_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    r_valid_q <= axi_rvalid && !rst;
    r_id_q <= axi_rid;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      allocated <= '0;
      requested <= '0;
      completed <= '0;
      popped <= '0;
      for (int i = 0; i < READ_IDS; i++) beats[i] <= '0;
    end else begin
      if (alloc_valid) allocated[free_id] <= 1'b1;
      if (axi_arvalid && axi_arready) requested[axi_arid] <= 1'b1;
      if (r_valid_q) begin
        beats[r_id_q] <= beats[r_id_q] + 1'b1;
        if (beats[r_id_q] == $bits(beats[0])'(BEATS - 1)) begin
          requested[r_id_q] <= 1'b0;
          completed[r_id_q] <= 1'b1;
        end
      end
      if (done_pop) begin
        completed[done_id] <= 1'b0;
        popped[done_id] <= 1'b1;
      end
      if (release_valid) begin
        popped[deliver_id] <= 1'b0;
        allocated[deliver_id] <= 1'b0;
      end
    end
  end

  // THE LINE BUFFER'S RULES
  // An indexed request allocates only when no open entry holds its line,
  // R beats come only for requested IDs, and only popped IDs are released.
  logic [READ_IDS-1:0] beats_left;

  always_comb begin
    for (int i = 0; i < READ_IDS; i++) begin
      beats_left[i] = requested[i] &&
          !(r_valid_q && r_id_q == AXI_ID_W'(i) && beats[i] == $bits(beats[0])'(BEATS - 1));
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!alloc_valid || (free_valid && request_ready));
      assume (!(alloc_valid && alloc_indexed) || !join_hit);
      assume (!join_valid || (join_hit && !alloc_valid));
      assume (!axi_rvalid || beats_left[axi_rid]);
      assume (!done_pop || done_valid);
      assume (!release_valid || popped[deliver_id]);
    end
  end

  // PROPERTIES
  logic open_distinct;
  logic ids_match;
  logic id_free_when_requested;

  always_comb begin
    open_distinct = 1'b1;
    for (int i = 0; i < READ_IDS; i++) begin
      for (int j = i + 1; j < READ_IDS; j++) begin
        if (u_mshr.valid[i] && u_mshr.open[i] && u_mshr.valid[j] && u_mshr.open[j]
            && u_mshr.line[i] == u_mshr.line[j]) begin
          open_distinct = 1'b0;
        end
      end
    end
  end

  assign ids_match = u_mshr.valid == allocated;
  assign id_free_when_requested = !(axi_arvalid && (requested[axi_arid] || completed[axi_arid]
                                                    || popped[axi_arid]));

  always_comb begin
    if (started && !rst) begin
      a_open_distinct : assert (open_distinct);
      a_ids_match : assert (ids_match);
      a_ar_id_idle : assert (id_free_when_requested);
      a_done_only_completed : assert (!done_valid || completed[done_id]);
      a_done_when_completed : assert (done_valid || completed == '0);
      a_done_never_full : assert (!(u_mshr.r_q && u_mshr.r_last) || u_mshr.done_push_ready);
    end
  end

  // ANSWER BOUNDS
  // An allocated ID waits for at most one other AR handshake, because the AR
  // queue holds two, and a completed ID waits for at most READ_IDS - 1 other
  // completions to be taken, because the completion queue is in order.
  logic [READ_IDS-1:0] ar_queued;
  logic [1:0] ar_passed[READ_IDS];
  logic [2:0] done_passed[READ_IDS];
  logic ar_bound_held;
  logic done_bound_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_queued <= '0;
    end else begin
      if (axi_arvalid && axi_arready) ar_queued[axi_arid] <= 1'b0;
      if (alloc_valid) ar_queued[free_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < READ_IDS; i++) begin
      if (rst || !ar_queued[i]) begin
        ar_passed[i] <= '0;
      end else if (axi_arvalid && axi_arready && axi_arid != AXI_ID_W'(i) && ar_passed[i] != '1) begin
        ar_passed[i] <= ar_passed[i] + 1'b1;
      end
      if (rst || !completed[i]) begin
        done_passed[i] <= '0;
      end else if (done_pop && done_id != AXI_ID_W'(i) && done_passed[i] != '1) begin
        done_passed[i] <= done_passed[i] + 1'b1;
      end
    end
  end

  always_comb begin
    ar_bound_held   = 1'b1;
    done_bound_held = 1'b1;
    for (int i = 0; i < READ_IDS; i++) begin
      if (ar_passed[i] > 2'd1) ar_bound_held = 1'b0;
      if (done_passed[i] > 3'(READ_IDS - 1)) done_bound_held = 1'b0;
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_ar_bound : assert (ar_bound_held);
      a_done_bound : assert (done_bound_held);
    end
  end

  // REACHED STATES
  always_comb begin
    if (started && !rst) begin
      c_join_then_full : cover (join_valid && allocated == '1);
      c_release : cover (release_valid && completed != '0);
      c_reuse : cover (alloc_valid && requested != '0 && popped != '0);
    end
  end

endmodule
