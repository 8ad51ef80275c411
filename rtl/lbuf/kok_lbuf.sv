// Line buffer and AXI master for the load-store unit.
module kok_lbuf
  import kok_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done, // register file zeroed, ports may accept

    kok_lbuf_if.lbuf lbuf,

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
    // The checker tests BID, RLAST and the low response bit. SLVERR and
    // DECERR are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // BUS ERRORS
    output logic            bus_error_valid,
    output logic [PA_W-1:0] bus_error_addr,
    output logic            bus_error_write,

    // TRACE
    output logic [            TRACE_SLOTS-1:0] trace_valid,
    output logic [          2*TRACE_SLOTS-1:0] trace_kind,
    output logic [TRACE_SLOTS*LINE_ADDR_W-1:0] trace_line,
    output logic [ TRACE_SLOTS*LINE_WORDS-1:0] trace_touch,
    output logic [            TRACE_SLOTS-1:0] trace_temporal,

    output lbuf_events_t events
);

  localparam int unsigned IDX_W = $clog2(BUFFER_LINES);
  localparam int unsigned LINE_BANKS = 2;  // line data banks, by the low index bits
  localparam int unsigned BANK_W = $clog2(LINE_BANKS);
  localparam int unsigned WAIT_ENTRIES = 4;
  localparam int unsigned WAIT_W = $clog2(WAIT_ENTRIES);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [7:0] BURST_LEN = 8'(AXI_BEATS_PER_LINE - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_STRB_W));
  localparam int unsigned TRACE_SLOT_EVICT = 0;
  localparam int unsigned TRACE_SLOT_ALLOCATE = 1;
  localparam int unsigned TRACE_SLOT_LOAD_HIT = 2;
  localparam int unsigned TRACE_SLOT_STORE_HIT = 3;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LOAD_TAG_W-1:0]  tag;
    logic                   indexed;
    logic [LINE_WORDS-1:0]  touch;
  } load_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BITS-1:0]   data;
    logic [LINE_BYTES-1:0]  strb;
  } store_t;

  typedef struct packed {
    trace_kind_e            kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_WORDS-1:0]  touch;
    logic                   temporal;
  } trace_t;

  // Submodule outputs
  logic                    line_load_hit;
  logic  [      IDX_W-1:0] line_load_idx;
  logic  [ LINE_WORDS-1:0] line_touch_new;
  logic                    line_temporal_new;
  logic                    line_store_hit;
  logic  [      IDX_W-1:0] line_store_idx;
  logic  [ LINE_WORDS-1:0] store_touch_new;
  logic                    store_temporal_new;
  logic                    fill_present;
  logic                    victim_ok;
  logic                    victim_none;
  logic  [      IDX_W-1:0] victim_idx;
  logic                    evict_valid;
  logic  [LINE_ADDR_W-1:0] evict_line;
  logic  [ LINE_WORDS-1:0] evict_touch;
  logic                    evict_temporal;
  logic                    drop_valid;
  logic  [LINE_ADDR_W-1:0] drop_line;
  logic  [ LINE_WORDS-1:0] drop_touch;
  logic                    drop_temporal;
  logic  [  LINE_BITS-1:0] line_rd_data;
  logic                    fetch_valid;
  logic  [      IDX_W-1:0] fetch_idx;
  logic                    merge_valid;
  logic  [      IDX_W-1:0] merge_idx;
  logic                    nontemporal;
  logic                    recently_evicted;
  logic                    join_hit;
  logic                    mshr_store_blocked;
  logic                    mshr_free;
  logic                    mshr_request_ready;
  logic  [LINE_ADDR_W-1:0] ar_line;
  logic                    done_valid;
  logic  [   AXI_ID_W-1:0] done_id;
  logic  [ LOAD_TAG_W-1:0] done_head;
  logic  [LINE_ADDR_W-1:0] done_line;
  logic                    done_fill;
  logic                    done_error;
  logic  [  LINE_BITS-1:0] fill_data;
  logic  [LINE_ADDR_W-1:0] deliver_line;
  logic                    deliver_fill;
  logic                    deliver_indexed;
  logic  [ LINE_WORDS-1:0] deliver_touch;
  logic                    deliver_temporal;
  logic                    deliver_fresh;
  logic  [ LOAD_TAG_W-1:0] deliver_tail;
  logic  [ LOAD_TAG_W-1:0] walk_next;
  logic                    write_ready;
  logic                    write_load_blocked;
  logic                    ack_valid;
  logic                    ack_error;
  logic  [LINE_ADDR_W-1:0] ack_line;
  logic                    ack_last;
  logic  [LINE_ADDR_W-1:0] aw_line;

  // LOAD REQUEST STAGES
  // A skid register keeps ld_ready off the lookup logic. A woken request in
  // the wait buffer goes ahead of new ones.
  logic                    skid_load_valid;
  load_t                   skid_load;
  logic                    look_valid;
  load_t                   look;
  logic                    look_replay;
  logic  [     WAIT_W-1:0] look_slot;
  logic                    ld_accept;
  load_t                   ld_in;
  logic                    look_go;
  logic                    look_park;
  logic                    look_advance;
  logic                    replay_valid;
  logic  [     WAIT_W-1:0] replay_slot;
  load_t                   replay_request;
  logic                    replay_take;

  assign lbuf.ld_ready = !rst && !skid_load_valid;
  assign ld_accept = lbuf.ld_valid && lbuf.ld_ready;
  assign ld_in = '{
          line: lbuf.ld_line,
          tag: lbuf.ld_tag,
          indexed: lbuf.ld_indexed,
          touch: lbuf.ld_touch
      };
  assign look_advance = !look_valid || look_go || look_park;
  assign replay_take = look_advance && replay_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      skid_load_valid <= 1'b0;
      look_valid      <= 1'b0;
      look_replay     <= 1'b0;
    end else if (replay_take) begin
      look_valid      <= 1'b1;
      look_replay     <= 1'b1;
      skid_load_valid <= skid_load_valid || ld_accept;
    end else if (look_advance) begin
      look_valid      <= skid_load_valid || ld_accept;
      look_replay     <= 1'b0;
      skid_load_valid <= 1'b0;
    end else if (ld_accept) begin
      skid_load_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_take) begin
      look      <= replay_request;
      look_slot <= replay_slot;
    end else if (look_advance) begin
      look <= skid_load_valid ? skid_load : ld_in;
    end
    if (ld_accept) skid_load <= ld_in;
  end

  // LOOKUP
  // A request that must wait for a write of its line or for an MSHR steps
  // aside into the wait buffer. New misses also step aside while older ones
  // wait for an MSHR, unless the buffer is full.
  logic deliver_starved_q;
  logic store_starved_q;
  logic look_hit;
  logic look_join;
  logic look_new;
  logic look_hold;
  logic look_wait_write;
  logic look_wait_mshr;
  logic load_take;
  logic alloc_valid;
  logic join_valid;
  logic wait_room;
  logic wait_mshr;
  logic wait_store_blocked;

  assign look_hit = look.indexed && line_load_hit;
  assign look_join = look.indexed && !line_load_hit && join_hit;
  assign look_new = !look_hit && !look_join;
  assign look_hold = deliver_starved_q || store_starved_q;
  assign look_wait_write = write_load_blocked;
  assign look_wait_mshr = look_new
      && (!(mshr_free && mshr_request_ready) || (wait_mshr && wait_room && !look_replay));
  assign look_go = look_valid && !look_hold && !look_wait_write && !look_wait_mshr;
  assign look_park = look_valid && !look_hold && (look_wait_write || look_wait_mshr)
      && (wait_room || look_replay);
  assign load_take = look_go && look_hit;
  assign join_valid = look_go && look_join;
  assign alloc_valid = look_go && look_new;

  // AGING
  // An indexed miss of a line that the detection table holds is reuse that
  // the buffer turned away, so it takes one step off every unhit line.
  logic age_step_q;

  always_ff @(posedge clk) begin
    if (rst) age_step_q <= 1'b0;
    else age_step_q <= alloc_valid && look.indexed && recently_evicted;
  end

  // HIT READ AND RESPONSE STAGES
  logic                  read_valid;
  logic [     IDX_W-1:0] read_idx;
  logic [LOAD_TAG_W-1:0] read_tag;
  logic                  hit_rsp_valid;
  logic [LOAD_TAG_W-1:0] hit_rsp_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid    <= 1'b0;
      hit_rsp_valid <= 1'b0;
    end else begin
      read_valid    <= load_take;
      hit_rsp_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      read_idx <= line_load_idx;
      read_tag <= look.tag;
    end
    if (read_valid) hit_rsp_tag <= read_tag;
  end

  // STORE STAGES
  logic   skid_store_valid;
  store_t skid_store;
  logic   store_valid;
  store_t store;
  logic   st_accept;
  store_t st_in;
  logic   store_go;
  logic   store_blocked;
  logic   fill_starved_q;
  logic   store_take;

  assign lbuf.st_ready = !rst && !skid_store_valid;
  assign st_accept = lbuf.st_valid && lbuf.st_ready;
  assign st_in = '{line: lbuf.st_line, data: lbuf.st_data, strb: lbuf.st_strb};

  always_ff @(posedge clk) begin
    if (rst) begin
      skid_store_valid <= 1'b0;
      store_valid      <= 1'b0;
    end else if (!store_valid || store_go) begin
      store_valid      <= skid_store_valid || st_accept;
      skid_store_valid <= 1'b0;
    end else if (st_accept) begin
      skid_store_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!store_valid || store_go) store <= skid_store_valid ? skid_store : st_in;
    if (st_accept) skid_store <= st_in;
  end

  // A store waits for every read of its line that is accepted or outstanding.
  assign store_blocked = mshr_store_blocked || wait_store_blocked
      || (skid_load_valid && skid_load.line == store.line)
      || (look_valid && look.line == store.line);
  // A store hit reads its line in the next cycle, as does a load hit taken
  // now. On lines of one bank the load wins, and the lookup stage then holds
  // for a cycle, so a run of hits never starves the stores.
  logic bank_conflict;

  assign bank_conflict = line_store_hit && load_take
      && line_store_idx[BANK_W-1:0] == line_load_idx[BANK_W-1:0];
  assign store_go = store_valid && !store_blocked && write_ready && !fill_starved_q
      && !bank_conflict;
  assign store_take = store_go && line_store_hit;

  // words written by the store, for its touch bits
  logic [LINE_WORDS-1:0] store_touch;

  always_comb begin
    for (int unsigned w = 0; w < LINE_WORDS; w++) store_touch[w] = |store.strb[4*w+:4];
  end

  // WAIT BUFFER
  kok_lbuf_wait #(
      .ENTRIES  (WAIT_ENTRIES),
      .REQUEST_W($bits(load_t))
  ) u_wait (
      .clk           (clk),
      .rst           (rst),
      .room          (wait_room),
      .park_valid    (look_park),
      .park_replay   (look_replay),
      .park_slot     (look_slot),
      .park_write    (look_wait_write),
      .park_woken    (ack_last && ack_line == look.line),
      .park_line     (look.line),
      .park_request  (look),
      .done_valid    (look_go && look_replay),
      .done_slot     (look_slot),
      .ack_last      (ack_last),
      .ack_line      (ack_line),
      .mshr_ready    (mshr_free && mshr_request_ready),
      .replay_valid  (replay_valid),
      .replay_slot   (replay_slot),
      .replay_request(replay_request),
      .replay_take   (replay_take),
      .mshr_waiting  (wait_mshr),
      .store_line    (store.line),
      .store_blocked (wait_store_blocked)
  );

  // INVALIDATE
  // A write error invalidates its line through the same port, ahead of the core.
  logic                   inval_fire;
  logic                   kill_valid;
  logic                   kill_all;
  logic [LINE_ADDR_W-1:0] kill_line;

  assign inval_ready = !rst && init_done && !ack_error;
  assign inval_fire = inval_valid && inval_ready;
  assign kill_valid = inval_fire || ack_error;
  assign kill_all = inval_fire && inval_all;
  assign kill_line = ack_error ? ack_line : inval_line;

  // FILL DELIVERY
  logic                  deliver_valid;
  logic [  AXI_ID_W-1:0] deliver_id;
  logic [LOAD_TAG_W-1:0] deliver_tag;
  logic                  deliver_sent;  // every waiting request answered
  logic                  deliver_install;  // line allocation still to do
  logic                  deliver_installed;
  logic                  deliver_pinned;
  logic                  deliver_error;
  logic                  deliver_send;
  logic                  deliver_last;
  logic                  install_cancel;
  logic                  install_try;
  logic                  fill_take;
  logic                  fill_pinned;  // no usable victim, delivered without allocating
  logic                  install_left;
  logic                  deliver_finish;
  logic                  done_pop;

  assign deliver_send = deliver_valid && !deliver_sent && !hit_rsp_valid;
  assign deliver_last = (deliver_tag == deliver_tail);
  assign install_cancel = deliver_valid && deliver_install
      && (!deliver_fill || fill_present
          || (kill_valid && (kill_all || kill_line == deliver_line)));
  assign install_try = deliver_valid && deliver_install && !install_cancel && !merge_valid;
  assign fill_take = install_try && victim_ok;
  assign fill_pinned = install_try && victim_none;
  assign install_left = deliver_install && !install_cancel && !fill_take && !fill_pinned;
  assign deliver_finish = deliver_valid && (deliver_sent || (deliver_send && deliver_last))
      && !install_left;

  // Read and write errors share the error port, so a fill with a read error
  // is not started in a cycle that reports a write error.
  assign done_pop = done_valid && (!deliver_valid || deliver_finish) && !ack_error;

  // indexed fill freed without installing, other than for want of a victim
  logic no_allocate_now;

  assign no_allocate_now = deliver_finish && deliver_indexed && !deliver_installed && !fill_take
      && !deliver_pinned && !fill_pinned;

  always_ff @(posedge clk) begin
    if (rst) begin
      deliver_valid   <= 1'b0;
      deliver_install <= 1'b0;
    end else if (done_pop) begin
      deliver_valid   <= 1'b1;
      deliver_install <= done_fill;
    end else begin
      if (deliver_finish) deliver_valid <= 1'b0;
      deliver_install <= install_left;
    end
  end

  always_ff @(posedge clk) begin
    if (done_pop) begin
      deliver_id        <= done_id;
      deliver_tag       <= done_head;
      deliver_sent      <= 1'b0;
      deliver_installed <= 1'b0;
      deliver_pinned    <= 1'b0;
      deliver_error     <= done_error;
    end else begin
      if (deliver_send && !deliver_last) deliver_tag <= walk_next;
      if (deliver_send && deliver_last) deliver_sent <= 1'b1;
      if (fill_take) deliver_installed <= 1'b1;
      if (fill_pinned) deliver_pinned <= 1'b1;
    end
  end

  // Hits own the response port. A waiting fill stalls the lookup for a
  // cycle, so fills are never starved by a run of hits.
  always_ff @(posedge clk) begin
    if (rst) begin
      deliver_starved_q <= 1'b0;
      fill_starved_q    <= 1'b0;
      store_starved_q   <= 1'b0;
    end else begin
      deliver_starved_q <= deliver_valid && !deliver_sent && hit_rsp_valid;
      fill_starved_q <= deliver_valid && deliver_install && !install_cancel && merge_valid;
      store_starved_q   <= store_valid && !store_blocked && write_ready && !fill_starved_q
          && bank_conflict;
    end
  end

  // RESPONSES
  assign lbuf.rsp_valid = !rst && (hit_rsp_valid || deliver_send);
  assign lbuf.rsp_tag   = hit_rsp_valid ? hit_rsp_tag : deliver_tag;
  assign lbuf.rsp_data  = hit_rsp_valid ? line_rd_data : fill_data;
  assign lbuf.rsp_error = !hit_rsp_valid && deliver_error;

  assign lbuf.ack_valid = ack_valid;
  assign lbuf.ack_error = ack_error;

  // LINES
  kok_lbuf_lines u_lines (
      .clk               (clk),
      .rst               (rst),
      .load_valid        (look_valid && look.indexed),
      .load_line         (look.line),
      .load_touch        (look.touch),
      .load_hit          (line_load_hit),
      .load_idx          (line_load_idx),
      .load_touch_new    (line_touch_new),
      .load_temporal_new (line_temporal_new),
      .load_take         (load_take),
      .store_valid       (store_valid),
      .store_line        (store.line),
      .store_touch       (store_touch),
      .store_hit         (line_store_hit),
      .store_idx         (line_store_idx),
      .store_touch_new   (store_touch_new),
      .store_temporal_new(store_temporal_new),
      .store_take        (store_take),
      .age_step          (age_step_q),
      .read_done         (read_valid),
      .read_idx          (read_idx),
      .fetch_valid       (fetch_valid),
      .fetch_idx         (fetch_idx),
      .update_done       (merge_valid),
      .update_idx        (merge_idx),
      .fill_line         (deliver_line),
      .fill_touch        (deliver_touch),
      .fill_temporal     (deliver_temporal),
      .fill_fresh        (deliver_fresh),
      .fill_present      (fill_present),
      .victim_ok         (victim_ok),
      .victim_none       (victim_none),
      .victim_idx        (victim_idx),
      .fill_take         (fill_take),
      .evict_valid       (evict_valid),
      .evict_line        (evict_line),
      .evict_touch       (evict_touch),
      .evict_temporal    (evict_temporal),
      .inval_valid       (kill_valid),
      .inval_all         (kill_all),
      .inval_line        (kill_line),
      .drop_block        (fill_take),
      .drop_valid        (drop_valid),
      .drop_line         (drop_line),
      .drop_touch        (drop_touch),
      .drop_temporal     (drop_temporal),
      .drop_pending      (lbuf.drop_pending)
  );

  // LINE DATA
  kok_lbuf_data #(
      .LINE_BANKS(LINE_BANKS)
  ) u_data (
      .clk        (clk),
      .rst        (rst),
      .read_valid (read_valid),
      .read_idx   (read_idx),
      .read_data  (line_rd_data),
      .store_take (store_take),
      .store_idx  (line_store_idx),
      .store_data (store.data),
      .store_strb (store.strb),
      .fetch_valid(fetch_valid),
      .fetch_idx  (fetch_idx),
      .merge_valid(merge_valid),
      .merge_idx  (merge_idx),
      .fill_take  (fill_take),
      .fill_idx   (victim_idx),
      .fill_data  (fill_data)
  );

  // DETECTION TABLE
  kok_lbuf_detect u_detect (
      .clk               (clk),
      .rst               (rst),
      .lookup_line       (look.line),
      .lookup_nontemporal(nontemporal),
      .lookup_known      (recently_evicted),
      .record_valid      (evict_valid),
      .record_line       (evict_line),
      .record_temporal   (evict_temporal)
  );

  // MISS STATUS REGISTERS
  kok_lbuf_mshr u_mshr (
      .clk             (clk),
      .rst             (rst),
      .lookup_line     (look.line),
      .join_hit        (join_hit),
      .store_line      (store.line),
      .store_blocked   (mshr_store_blocked),
      .free_valid      (mshr_free),
      .request_ready   (mshr_request_ready),
      .alloc_valid     (alloc_valid),
      .alloc_line      (look.line),
      .alloc_tag       (look.tag),
      .alloc_indexed   (look.indexed),
      .alloc_fill      (look.indexed && !nontemporal),
      .alloc_temporal  (recently_evicted && !nontemporal),
      .alloc_fresh     (!recently_evicted),
      .alloc_touch     (look.touch),
      .join_valid      (join_valid),
      .join_tag        (look.tag),
      .join_touch      (look.touch),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_arline      (ar_line),
      .axi_rvalid      (axi_rvalid && axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rerror      (axi_rresp[1]),
      .done_valid      (done_valid),
      .done_id         (done_id),
      .done_head       (done_head),
      .done_line       (done_line),
      .done_fill       (done_fill),
      .done_error      (done_error),
      .done_pop        (done_pop),
      .done_data       (fill_data),
      .deliver_id      (deliver_id),
      .deliver_line    (deliver_line),
      .deliver_fill    (deliver_fill),
      .deliver_indexed (deliver_indexed),
      .deliver_touch   (deliver_touch),
      .deliver_temporal(deliver_temporal),
      .deliver_fresh   (deliver_fresh),
      .deliver_tail    (deliver_tail),
      .walk_tag        (deliver_tag),
      .walk_next       (walk_next),
      .release_valid   (deliver_finish),
      .inval_valid     (kill_valid),
      .inval_all       (kill_all),
      .inval_line      (kill_line)
  );

  // WRITE PATH
  kok_lbuf_write u_write (
      .clk         (clk),
      .rst         (rst),
      .push_ready  (write_ready),
      .push_valid  (store_go),
      .push_line   (store.line),
      .push_data   (store.data),
      .push_strb   (store.strb),
      .load_line   (look.line),
      .load_blocked(write_load_blocked),
      .ack_valid   (ack_valid),
      .ack_error   (ack_error),
      .ack_line    (ack_line),
      .ack_last    (ack_last),
      .axi_awvalid (axi_awvalid),
      .axi_awready (axi_awready),
      .axi_awline  (aw_line),
      .axi_wvalid  (axi_wvalid),
      .axi_wready  (axi_wready),
      .axi_wdata   (axi_wdata),
      .axi_wstrb   (axi_wstrb),
      .axi_wlast   (axi_wlast),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (axi_bready),
      .axi_berror  (axi_bresp[1])
  );

  // AXI FIELDS
  assign axi_araddr = {ar_line, LINE_OFFSET_W'(0)};
  assign axi_arlen = BURST_LEN;
  assign axi_arsize = BURST_SIZE;
  assign axi_arburst = BURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = CACHE_NORMAL;
  assign axi_arprot = '0;
  assign axi_rready = !rst;

  // every write uses one ID, so B returns in order
  assign axi_awid = '0;
  assign axi_awaddr = {aw_line, LINE_OFFSET_W'(0)};
  assign axi_awlen = BURST_LEN;
  assign axi_awsize = BURST_SIZE;
  assign axi_awburst = BURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = CACHE_NORMAL;
  assign axi_awprot = '0;

  // BUS ERRORS
  logic read_error_report;

  assign read_error_report = done_pop && done_error;

  always_ff @(posedge clk) begin
    if (rst) bus_error_valid <= 1'b0;
    else bus_error_valid <= ack_error || read_error_report;
  end

  always_ff @(posedge clk) begin
    if (ack_error || read_error_report) begin
      bus_error_addr  <= {ack_error ? ack_line : done_line, LINE_OFFSET_W'(0)};
      bus_error_write <= ack_error;
    end
  end

  // TRACE
  // One slot per event source. A line has at most one event per cycle, so
  // the slots need no order among themselves.
  trace_t [TRACE_SLOTS-1:0] trace_next;
  logic   [TRACE_SLOTS-1:0] trace_next_valid;

  assign trace_next_valid = {store_take, load_take, fill_take, evict_valid || drop_valid};
  assign trace_next[TRACE_SLOT_EVICT] = evict_valid ?
      '{kind: TRACE_EVICT, line: evict_line, touch: evict_touch, temporal: evict_temporal} :
      '{kind: TRACE_EVICT, line: drop_line, touch: drop_touch, temporal: drop_temporal};
  assign trace_next[TRACE_SLOT_ALLOCATE] = '{
          kind: TRACE_ALLOCATE,
          line: deliver_line,
          touch: deliver_touch,
          temporal: deliver_temporal
      };
  assign trace_next[TRACE_SLOT_LOAD_HIT] = '{
          kind: TRACE_HIT,
          line: look.line,
          touch: line_touch_new,
          temporal: line_temporal_new
      };
  assign trace_next[TRACE_SLOT_STORE_HIT] = '{
          kind: TRACE_HIT,
          line: store.line,
          touch: store_touch_new,
          temporal: store_temporal_new
      };

  always_ff @(posedge clk) begin
    if (rst) trace_valid <= '0;
    else trace_valid <= trace_next_valid;
  end

  for (genvar t = 0; t < TRACE_SLOTS; t++) begin : g_trace
    always_ff @(posedge clk) begin
      if (trace_next_valid[t]) begin
        trace_kind[2*t+:2]                     <= trace_next[t].kind;
        trace_line[LINE_ADDR_W*t+:LINE_ADDR_W] <= trace_next[t].line;
        trace_touch[LINE_WORDS*t+:LINE_WORDS]  <= trace_next[t].touch;
        trace_temporal[t]                      <= trace_next[t].temporal;
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (rst) begin
      events <= '0;
    end else begin
      events.lookup      <= look_go && look.indexed;
      events.hit         <= load_take;
      events.store       <= store_go;
      events.store_hit   <= store_take;
      events.miss        <= alloc_valid && look.indexed;
      events.mshr_join   <= join_valid;
      events.allocate    <= fill_take;
      events.evict       <= evict_valid || drop_valid;
      events.no_allocate <= no_allocate_now;
      events.all_pinned  <= fill_pinned;
      events.axi_read    <= axi_arvalid && axi_arready;
      events.axi_write   <= axi_awvalid && axi_awready;
      events.bus_error   <= ack_error || read_error_report;
    end
  end

endmodule
