// Port and ordering assertions of the line buffer.
module kok_lbuf_check
  import kok_pkg::*;
#(
    parameter int unsigned WAIT_ENTRIES = 4,
    parameter int unsigned BANK_W       = 1
) (
    input logic clk,
    input logic rst,

    input logic ld_ready,
    input logic st_valid,
    input logic st_ready,
    input logic ack_valid,
    input logic inval_ready,

    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [      PA_W-1:0] axi_awaddr,
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic                  axi_wlast,
    input logic                  axi_bvalid,
    input logic                  axi_bready,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [      PA_W-1:0] axi_araddr,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic                  axi_rlast,

    input logic                   load_take,
    input logic [     BANK_W-1:0] load_bank,
    input logic [LINE_ADDR_W-1:0] load_line,
    input logic                   store_take,
    input logic [     BANK_W-1:0] store_bank,
    input logic [LINE_ADDR_W-1:0] store_line,

    input logic fill_take,
    input logic fill_pinned,
    input logic install_left,
    input logic deliver_error,

    input logic                    ld_accept,
    input logic                    look_go,
    input logic                    skid_load_valid,
    input logic                    look_valid,
    input logic [WAIT_ENTRIES-1:0] wait_valid,
    input logic [WAIT_ENTRIES-1:0] wait_in_flight,

    input logic [            TRACE_SLOTS-1:0] trace_valid,
    input logic [          2*TRACE_SLOTS-1:0] trace_kind,
    input logic [TRACE_SLOTS*LINE_ADDR_W-1:0] trace_line,
    input logic [           BUFFER_LINES-1:0] line_valid,

    // ANSWER BOUNDS
    input logic [        WAIT_ENTRIES-1:0] wait_ready,
    input logic                            replay_take,
    input logic [$clog2(WAIT_ENTRIES)-1:0] replay_slot,
    input logic                            mshr_alloc,
    input logic [            AXI_ID_W-1:0] mshr_alloc_id,
    input logic                            mshr_done_push,
    input logic [            AXI_ID_W-1:0] mshr_done_id,
    input logic                            done_pop,
    input logic [            AXI_ID_W-1:0] done_id
);

  localparam int unsigned WRITE_SLOTS = WRITES_OUTSTANDING + 8;  // AW ahead of B
  localparam int unsigned SLOT_W = $clog2(WRITE_SLOTS);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !ld_ready && !st_ready && !inval_ready
                                          && !axi_rready && !axi_bready);

  // HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ));

  // The compare is constant on the small build, where every ID value is used.
  /* verilator lint_off UNSIGNED */
  a_arid_range :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid |-> {1'b0, axi_arid} < (AXI_ID_W + 1)'(READ_IDS));
  /* verilator lint_on UNSIGNED */

  a_one_write_id :
  assert property (@(posedge clk) disable iff (rst) axi_bvalid |-> axi_bid == '0);

  // OUTSTANDING READS
  logic [READ_IDS-1:0] read_busy;
  line_t read_line[READ_IDS];
  logic ar_fire;
  logic r_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_busy <= '0;
    end else begin
      if (r_fire && axi_rlast) read_busy[axi_rid] <= 1'b0;
      if (ar_fire) begin
        read_busy[axi_arid] <= 1'b1;
        read_line[axi_arid] <= axi_araddr[PA_W-1:LINE_OFFSET_W];
      end
    end
  end

  a_one_read_per_id :
  assert property (@(posedge clk) disable iff (rst) ar_fire |-> !read_busy[axi_arid]);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (rst) r_fire |-> read_busy[axi_rid]);

  // OUTSTANDING WRITES
  logic [WRITE_SLOTS-1:0] write_busy;
  line_t write_line[WRITE_SLOTS];
  logic [SLOT_W-1:0] write_head;
  logic [SLOT_W-1:0] write_tail;
  logic aw_fire;
  logic b_fire;
  logic ar_meets_write;
  logic aw_meets_read;

  assign aw_fire = axi_awvalid && axi_awready;
  assign b_fire  = axi_bvalid && axi_bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_busy <= '0;
      write_head <= '0;
      write_tail <= '0;
    end else begin
      if (b_fire) begin
        write_busy[write_head] <= 1'b0;
        write_head <= (write_head == SLOT_W'(WRITE_SLOTS - 1)) ? '0 : write_head + 1'b1;
      end
      if (aw_fire) begin
        write_busy[write_tail] <= 1'b1;
        write_line[write_tail] <= axi_awaddr[PA_W-1:LINE_OFFSET_W];
        write_tail <= (write_tail == SLOT_W'(WRITE_SLOTS - 1)) ? '0 : write_tail + 1'b1;
      end
    end
  end

  always_comb begin
    ar_meets_write = 1'b0;
    aw_meets_read  = 1'b0;
    for (int unsigned i = 0; i < WRITE_SLOTS; i++) begin
      if (write_busy[i] && write_line[i] == axi_araddr[PA_W-1:LINE_OFFSET_W]) begin
        ar_meets_write = 1'b1;
      end
    end
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      if (read_busy[i] && read_line[i] == axi_awaddr[PA_W-1:LINE_OFFSET_W]) aw_meets_read = 1'b1;
    end
  end

  a_read_not_behind_write :
  assert property (@(posedge clk) disable iff (rst) ar_fire |-> !ar_meets_write);

  a_write_not_behind_read :
  assert property (@(posedge clk) disable iff (rst) aw_fire |-> !aw_meets_read);

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (rst) b_fire |-> write_busy[write_head]);

  // ACKNOWLEDGE ORDER
  int unsigned stores_accepted;
  int unsigned stores_acked;

  always_ff @(posedge clk) begin
    if (rst) begin
      stores_accepted <= 0;
      stores_acked    <= 0;
    end else begin
      stores_accepted <= stores_accepted + 32'(st_valid && st_ready);
      stores_acked    <= stores_acked + 32'(ack_valid);
    end
  end

  a_ack_after_store :
  assert property (@(posedge clk) disable iff (rst) ack_valid |-> stores_acked < stores_accepted);

  // LOAD REQUESTS
  // Every accepted load is in the skid register, the lookup stage or the
  // wait buffer until the lookup stage finishes it, so none is lost or
  // doubled by stepping aside.
  int unsigned loads_accepted;
  int unsigned loads_finished;
  int unsigned loads_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      loads_accepted <= 0;
      loads_finished <= 0;
    end else begin
      loads_accepted <= loads_accepted + 32'(ld_accept);
      loads_finished <= loads_finished + 32'(look_go);
    end
  end

  assign loads_held = 32'(skid_load_valid) + 32'(look_valid) + 32'($countones(
      wait_valid & ~wait_in_flight
  ));

  a_loads_conserved :
  assert property (@(posedge clk) disable iff (rst) loads_accepted - loads_finished == loads_held);

  // TRACE
  // The lines held always equal the traced allocations less the traced
  // evictions, so no tour event is lost or doubled.
  int   trace_balance_q;
  int   trace_delta;
  logic trace_same_line;

  always_comb begin
    trace_delta = 0;
    trace_same_line = 1'b0;
    for (int unsigned t = 0; t < TRACE_SLOTS; t++) begin
      if (trace_valid[t] && trace_kind[2*t+:2] == TRACE_ALLOCATE) trace_delta++;
      if (trace_valid[t] && trace_kind[2*t+:2] == TRACE_EVICT) trace_delta--;
      for (int unsigned u = 0; u < t; u++) begin
        if (trace_valid[t] && trace_valid[u]
            && trace_line[LINE_ADDR_W*t+:LINE_ADDR_W] == trace_line[LINE_ADDR_W*u+:LINE_ADDR_W]) begin
          trace_same_line = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) trace_balance_q <= 0;
    else trace_balance_q <= trace_balance_q + trace_delta;
  end

  a_trace_balanced :
  assert property (@(posedge clk) disable iff (rst) trace_balance_q + trace_delta == $countones(
      line_valid
  ));

  a_trace_lines_distinct :
  assert property (@(posedge clk) disable iff (rst) !trace_same_line);

  // HITS
  // A load hit and a store hit share a cycle only on distinct lines in
  // different banks, because each bank has one read port.
  a_hits_in_two_banks :
  assert property (@(posedge clk) disable iff (rst)
      load_take && store_take |-> load_bank != store_bank);

  a_hits_on_two_lines :
  assert property (@(posedge clk) disable iff (rst)
      load_take && store_take |-> load_line != store_line);

  // FILLS
  a_no_errored_allocation :
  assert property (@(posedge clk) disable iff (rst) fill_take |-> !deliver_error);

  // A fill with no victim at all is done with its install in that cycle.
  a_pinned_fill_done :
  assert property (@(posedge clk) disable iff (rst) fill_pinned |-> !fill_take && !install_left);

  // ANSWER BOUNDS
  // The bounds are those proved by the wait buffer and MSHR proofs. A ready
  // wait buffer entry sees at most five replays of other entries before its
  // own. An allocated ID sees at most one other AR handshake before its own,
  // and a completed ID at most READ_IDS - 1 other completions taken.
  localparam int unsigned WAIT_BOUND = 5;
  localparam int unsigned DONE_W = $clog2(READ_IDS + 1);
  localparam logic [DONE_W-1:0] DONE_BOUND = DONE_W'(READ_IDS - 1);

  logic [2:0] wait_passed[WAIT_ENTRIES];
  logic [READ_IDS-1:0] ar_queued;
  logic [READ_IDS-1:0] completion_queued;
  logic [1:0] ar_passed[READ_IDS];
  logic [DONE_W-1:0] done_passed[READ_IDS];

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < WAIT_ENTRIES; i++) begin
      if (rst || !wait_ready[i]) wait_passed[i] <= '0;
      else if (replay_take && replay_slot != ($clog2(WAIT_ENTRIES))'(i) && wait_passed[i] != '1)
        wait_passed[i] <= wait_passed[i] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_queued <= '0;
      completion_queued <= '0;
    end else begin
      if (axi_arvalid && axi_arready) ar_queued[axi_arid] <= 1'b0;
      if (mshr_alloc) ar_queued[mshr_alloc_id] <= 1'b1;
      if (done_pop) completion_queued[done_id] <= 1'b0;
      if (mshr_done_push) completion_queued[mshr_done_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      if (rst || !ar_queued[i]) ar_passed[i] <= '0;
      else if (axi_arvalid && axi_arready && axi_arid != AXI_ID_W'(i) && ar_passed[i] != '1)
        ar_passed[i] <= ar_passed[i] + 1'b1;
      if (rst || !completion_queued[i]) done_passed[i] <= '0;
      else if (done_pop && done_id != AXI_ID_W'(i) && done_passed[i] != '1)
        done_passed[i] <= done_passed[i] + 1'b1;
    end
  end

  for (genvar i = 0; i < WAIT_ENTRIES; i++) begin : g_wait_bound
    a_wait_replay_bound :
    assert property (@(posedge clk) disable iff (rst) wait_passed[i] <= 3'(WAIT_BOUND));
  end

  for (genvar i = 0; i < READ_IDS; i++) begin : g_mshr_bound
    a_ar_bound :
    assert property (@(posedge clk) disable iff (rst) ar_passed[i] <= 2'd1);

    a_done_bound :
    assert property (@(posedge clk) disable iff (rst) done_passed[i] <= DONE_BOUND);
  end

endmodule

bind kok_lbuf kok_lbuf_check #(
    .WAIT_ENTRIES(WAIT_ENTRIES),
    .BANK_W      (BANK_W)
) u_lbuf_check (
    .clk            (clk),
    .rst            (rst),
    .ld_ready       (lbuf.ld_ready),
    .st_valid       (lbuf.st_valid),
    .st_ready       (lbuf.st_ready),
    .ack_valid      (lbuf.ack_valid),
    .inval_ready    (inval_ready),
    .axi_awvalid    (axi_awvalid),
    .axi_awready    (axi_awready),
    .axi_awaddr     (axi_awaddr),
    .axi_wvalid     (axi_wvalid),
    .axi_wready     (axi_wready),
    .axi_wdata      (axi_wdata),
    .axi_wstrb      (axi_wstrb),
    .axi_wlast      (axi_wlast),
    .axi_bvalid     (axi_bvalid),
    .axi_bready     (axi_bready),
    .axi_bid        (axi_bid),
    .axi_arvalid    (axi_arvalid),
    .axi_arready    (axi_arready),
    .axi_arid       (axi_arid),
    .axi_araddr     (axi_araddr),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .axi_rid        (axi_rid),
    .axi_rlast      (axi_rlast),
    .load_take      (load_take),
    .load_bank      (line_load_idx[BANK_W-1:0]),
    .load_line      (look.line),
    .store_take     (store_take),
    .store_bank     (line_store_idx[BANK_W-1:0]),
    .store_line     (store.line),
    .fill_take      (fill_take),
    .fill_pinned    (fill_pinned),
    .install_left   (install_left),
    .deliver_error  (deliver_error),
    .ld_accept      (ld_accept),
    .look_go        (look_go),
    .skid_load_valid(skid_load_valid),
    .look_valid     (look_valid),
    .wait_valid     (u_wait.valid),
    .wait_in_flight (u_wait.in_flight),
    .trace_valid    (trace_valid),
    .trace_kind     (trace_kind),
    .trace_line     (trace_line),
    .line_valid     (u_lines.valid),
    .wait_ready     (u_wait.ready),
    .replay_take    (replay_take),
    .replay_slot    (replay_slot),
    .mshr_alloc     (alloc_valid),
    .mshr_alloc_id  (u_mshr.free_id),
    .mshr_done_push (u_mshr.r_q && u_mshr.r_last),
    .mshr_done_id   (u_mshr.r_id_q),
    .done_pop       (done_pop),
    .done_id        (done_id)
);
