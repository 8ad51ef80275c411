// Unit testbench of the line buffer with its own memory model and reference data.
module kok_lbuf_tb;

  import kok_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;
  typedef logic [LINE_BYTES-1:0] strb_t;
  typedef logic [LINE_WORDS-1:0] touch_t;

  typedef struct {
    longint seq;
    line_t line;
    logic [LOAD_TAG_W-1:0] tag;
    logic indexed;
    touch_t touch;
  } load_t;

  typedef struct {
    longint seq;
    line_t  line;
    data_t  data;
    strb_t  strb;
  } store_t;

  typedef struct {
    line_t line;
    touch_t touch;
    data_t expect_data;
    data_t other_data;  // also right when memory changed while it was in flight
    longint issued;
    logic measured;  // hot-table request from the second pass on
  } expect_t;

  typedef struct {
    touch_t touch;
    logic   temporal;
  } tour_t;

  localparam int unsigned WATCHDOG = 20000;  // cycles without progress

  // event counts, in the order of the fields of lbuf_events_t
  localparam int unsigned EVENTS = $bits(lbuf_events_t);
  localparam int unsigned EV_LOOKUP = 0;
  localparam int unsigned EV_HIT = 1;
  localparam int unsigned EV_STORE_LOOKUP = 2;
  localparam int unsigned EV_STORE_HIT = 3;
  localparam int unsigned EV_JOIN = 5;
  localparam int unsigned EV_ALLOCATE = 6;
  localparam int unsigned EV_EVICT = 7;
  localparam int unsigned EV_NO_ALLOCATE = 8;
  localparam int unsigned EV_ALL_PINNED = 9;
  localparam int unsigned EV_AXI_READ = 10;
  localparam int unsigned EV_AXI_WRITE = 11;
  localparam int unsigned QUEUE_LIMIT = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  kok_lbuf_if lbuf ();

  logic                                       inval_valid;
  logic                                       inval_ready;
  line_t                                      inval_line;
  logic                                       inval_all;
  logic                                       axi_awvalid;
  logic                                       axi_awready;
  logic         [               AXI_ID_W-1:0] axi_awid;
  logic         [                   PA_W-1:0] axi_awaddr;
  logic         [                        7:0] axi_awlen;
  logic         [                        2:0] axi_awsize;
  logic         [                        1:0] axi_awburst;
  logic                                       axi_awlock;
  logic         [                        3:0] axi_awcache;
  logic         [                        2:0] axi_awprot;
  logic                                       axi_wvalid;
  logic                                       axi_wready;
  logic         [             AXI_DATA_W-1:0] axi_wdata;
  logic         [             AXI_STRB_W-1:0] axi_wstrb;
  logic                                       axi_wlast;
  logic                                       axi_bvalid;
  logic                                       axi_bready;
  logic         [               AXI_ID_W-1:0] axi_bid;
  logic         [                        1:0] axi_bresp;
  logic                                       axi_arvalid;
  logic                                       axi_arready;
  logic         [               AXI_ID_W-1:0] axi_arid;
  logic         [                   PA_W-1:0] axi_araddr;
  logic         [                        7:0] axi_arlen;
  logic         [                        2:0] axi_arsize;
  logic         [                        1:0] axi_arburst;
  logic                                       axi_arlock;
  logic         [                        3:0] axi_arcache;
  logic         [                        2:0] axi_arprot;
  logic                                       axi_rvalid;
  logic                                       axi_rready;
  logic         [               AXI_ID_W-1:0] axi_rid;
  logic         [             AXI_DATA_W-1:0] axi_rdata;
  logic         [                        1:0] axi_rresp;
  logic                                       axi_rlast;
  logic                                       bus_error_valid;
  logic         [                   PA_W-1:0] bus_error_addr;
  logic                                       bus_error_write;
  logic         [            TRACE_SLOTS-1:0] trace_valid;
  logic         [          2*TRACE_SLOTS-1:0] trace_kind;
  logic         [TRACE_SLOTS*LINE_ADDR_W-1:0] trace_line;
  logic         [ TRACE_SLOTS*LINE_WORDS-1:0] trace_touch;
  logic         [            TRACE_SLOTS-1:0] trace_temporal;
  lbuf_events_t                               events;

  kok_lbuf u_dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (1'b1),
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
      .events         (events)
  );

  kok_lbuf_axi_mem u_mem (
      .clk        (clk),
      .rst        (rst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  // TRAFFIC KNOBS
  int unsigned ops_left;
  bit stop_at_failure;
  int unsigned load_pct;
  int unsigned indexed_pct;
  int unsigned store_pct;
  int unsigned inval_pct;
  int unsigned inval_all_pct;
  int unsigned backdoor_pct;  // memory changed behind the buffer, then invalidated
  int unsigned pool_lines;
  int unsigned hot_lines;  // first lines of the pool, picked half the time
  int unsigned touch_words;  // words per load, at most
  logic narrow_stores;  // a few bytes per store
  line_t pool_base;
  logic generate_on;

  // REFERENCE STATE
  load_t load_queue[$];
  store_t store_queue[$];
  store_t stores_open[$];  // accepted or queued, not yet acknowledged
  expect_t expects[LOAD_TAGS];
  logic [LOAD_TAGS-1:0] tag_busy;
  logic inval_pending;
  logic inval_req_all;
  line_t inval_req_line;
  logic probe_valid;  // next load reads the line just changed behind the buffer
  line_t probe_line;
  logic inval_fence;  // no new traffic until the invalidate is accepted
  longint seq;
  longint now;
  longint last_progress;
  int unsigned loads_done;
  int unsigned stores_done;
  int unsigned read_error_rsp;
  int unsigned bus_error_reads;
  int unsigned bus_error_writes;
  int unsigned ack_index;  // next entry of the memory's B error order
  int unsigned errors;
  int unsigned trace_count[3];
  int unsigned event_count[EVENTS];
  int unsigned tour_class[4];  // NTNS, NTS, TNS, TS
  tour_t tours[line_t];  // open tours by line
  int unsigned first_cycle_loads;  // accepted in the first cycle after reset
  int unsigned second_choice;  // fills that took the second victim
  int unsigned victim_retry;  // cycles a fill found no usable victim
  int unsigned idle_matches;  // fills whose choices matched the empty lookup and store registers
  int unsigned parked_write;  // loads that stepped aside for a write
  int unsigned parked_mshr;  // loads that stepped aside for an MSHR
  int unsigned store_forwards;  // store merges onto the previous store's line

  // trace events of the hit slots, checked against the port traffic
  logic hit_answer_due;  // a load hit traced in the last cycle
  logic drop_pending_before;  // drop_pending in the last cycle
  line_t hit_answer_line;
  touch_t hit_answer_touch;
  int unsigned quads;  // cycles with all four slots valid
  int unsigned hit_pairs;  // cycles with a load hit and a store hit

  // trace events recorded by directed tests
  typedef struct {
    longint cycle;
    int unsigned slot;
    line_t line;
    touch_t touch;
    logic temporal;
  } trace_record_t;

  logic trace_capture;
  trace_record_t captured[$];
  longint inval_at;  // cycle of the last invalidate handshake

  // cycle records of directed streams, by request sequence number
  logic record_stream;
  longint tag_seq[LOAD_TAGS];
  longint accept_at[longint];
  longint respond_at[longint];

  // hot table gathered alongside a sparse gather, in turns of hot_run
  // requests of each
  logic hot_mode;
  logic hot_fixed;  // each hot turn touches the same elements once, as one gather does
  int unsigned hot_run;
  int unsigned hot_table_lines;
  int unsigned sparse_lines;
  int unsigned hot_next;
  int unsigned sparse_next;
  int unsigned hot_lookups;
  int unsigned hot_hits;

  function automatic int unsigned pick(int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(int unsigned pct);
    return pick(100) < pct;
  endfunction

  function automatic strb_t touch_bytes(touch_t touch);
    strb_t strb;
    for (int unsigned w = 0; w < LINE_WORDS; w++) strb[4*w+:4] = {4{touch[w]}};
    return strb;
  endfunction

  function automatic line_t pick_line();
    if (hot_lines > 0 && chance(50)) return pool_base + line_t'(pick(hot_lines));
    return pool_base + line_t'(pick(pool_lines));
  endfunction

  function automatic logic overlaps_store(line_t line, strb_t strb);
    foreach (stores_open[i]) begin
      if (stores_open[i].line == line && (stores_open[i].strb & strb) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic store_in_flight(line_t line);
    foreach (stores_open[i]) if (stores_open[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // Used only to pick stimulus by bank, never for an expected value.
  function automatic int line_index(line_t line);
    for (int i = 0; i < BUFFER_LINES; i++) begin
      if (u_dut.u_lines.valid[i] && u_dut.u_lines.tag[i] == line) return i;
    end
    return -1;
  endfunction

  function automatic touch_t strb_words(strb_t strb);
    touch_t words;
    for (int unsigned w = 0; w < LINE_WORDS; w++) words[w] = |strb[4*w+:4];
    return words;
  endfunction

  function automatic data_t merge_bytes(data_t old, data_t data, strb_t strb);
    data_t merged;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, message);
  endfunction

  task automatic clear_traffic();
    load_queue.delete();
    store_queue.delete();
    stores_open.delete();
    tag_busy = '0;
    inval_pending = 1'b0;
    inval_fence = 1'b0;
    probe_valid = 1'b0;
    ack_index = u_mem.b_error_order.size();
  endtask

  // GENERATOR
  task automatic generate_op();
    int unsigned kind;
    kind = pick(100);
    if (hot_mode) begin
      load_t ld;
      int free[$];
      logic hot;
      if (load_queue.size() >= QUEUE_LIMIT) return;
      for (int unsigned t = 0; t < LOAD_TAGS; t++) if (!tag_busy[t]) free.push_back(t);
      if (free.size() == 0) return;
      hot = ((ops_left / hot_run) % 2 == 0);
      ld.seq = seq++;
      ld.tag = LOAD_TAG_W'(free[pick(free.size())]);
      ld.indexed = 1'b1;
      // one 64-bit element per request
      ld.touch = touch_t'(2'b11) << (2 * pick(LINE_WORDS / 2));
      if (hot && hot_fixed) begin
        int unsigned element;
        // the scrambled element order of the top-level hot_table program
        if (BUFFER_LINES == 32) element = ((hot_next % hot_run) * 73 + 13) % 192;
        else element = ((hot_next % hot_run) * 29 + 5) % 48;
        ld.line  = pool_base + line_t'(element / 8);
        ld.touch = touch_t'(2'b11) << (2 * (element % 8));
        hot_next++;
      end else if (hot) begin
        ld.line = pool_base + line_t'(hot_next % hot_table_lines);
        hot_next++;
      end else begin
        ld.line = pool_base + line_t'(hot_table_lines + sparse_next % sparse_lines);
        sparse_next++;
      end
      tag_busy[ld.tag] = 1'b1;
      expects[ld.tag].line = ld.line;
      expects[ld.tag].touch = ld.touch;
      expects[ld.tag].expect_data = u_mem.read_line(ld.line);
      expects[ld.tag].other_data = expects[ld.tag].expect_data;
      expects[ld.tag].issued = now;
      expects[ld.tag].measured = hot && sparse_next > sparse_lines;
      load_queue.push_back(ld);
      ops_left--;
    end else if (kind < load_pct) begin
      load_t ld;
      int free[$];
      if (load_queue.size() >= QUEUE_LIMIT) return;
      for (int unsigned t = 0; t < LOAD_TAGS; t++) if (!tag_busy[t]) free.push_back(t);
      if (free.size() == 0) return;
      ld.line  = probe_valid ? probe_line : pick_line();
      ld.touch = '0;
      for (int unsigned k = 0; k <= pick(touch_words); k++) ld.touch[pick(LINE_WORDS)] = 1'b1;
      // The load-store unit holds a load that overlaps an undrained store.
      if (overlaps_store(ld.line, touch_bytes(ld.touch))) return;
      ld.seq = seq++;
      ld.tag = LOAD_TAG_W'(free[pick(free.size())]);
      ld.indexed = probe_valid || chance(indexed_pct);
      probe_valid = 1'b0;
      tag_busy[ld.tag] = 1'b1;
      expects[ld.tag].line = ld.line;
      expects[ld.tag].touch = ld.touch;
      expects[ld.tag].expect_data = u_mem.read_line(ld.line);
      expects[ld.tag].other_data = expects[ld.tag].expect_data;
      expects[ld.tag].issued = now;
      expects[ld.tag].measured = 1'b0;
      load_queue.push_back(ld);
      ops_left--;
    end else if (kind < load_pct + store_pct) begin
      store_t st;
      if (store_queue.size() >= QUEUE_LIMIT) return;
      st.seq  = seq++;
      st.line = pick_line();
      for (int unsigned w = 0; w < LINE_BITS / 32; w++) st.data[32*w+:32] = $urandom();
      st.strb = '0;
      case (narrow_stores ? 1 : pick(
          3
      ))
        0: st.strb = '1;
        1: for (int unsigned k = 0; k < 1 + pick(8); k++) st.strb[pick(LINE_BYTES)] = 1'b1;
        default: st.strb = {$urandom(), $urandom()};
      endcase
      if (st.strb == '0) st.strb[0] = 1'b1;
      store_queue.push_back(st);
      stores_open.push_back(st);
      ops_left--;
    end else if (kind < load_pct + store_pct + inval_pct) begin
      if (inval_pending) return;
      inval_pending  = 1'b1;
      inval_req_all  = chance(inval_all_pct);
      inval_req_line = pick_line();
      ops_left--;
    end else if (kind < load_pct + store_pct + inval_pct + backdoor_pct) begin
      line_t line;
      data_t value;
      if (inval_pending) return;
      line = pick_line();
      if (store_in_flight(line)) return;
      for (int unsigned t = 0; t < LOAD_TAGS; t++) begin
        if (tag_busy[t] && expects[t].line == line
            && expects[t].other_data != expects[t].expect_data) begin
          return;
        end
      end
      value = u_mem.read_line(line);
      value[32*pick(LINE_WORDS)+:32] = $urandom();
      u_mem.mem[line] = value;
      // loads already issued may see either value, later ones only the new
      for (int unsigned t = 0; t < LOAD_TAGS; t++) begin
        if (tag_busy[t] && expects[t].line == line) expects[t].other_data = value;
      end
      inval_pending = 1'b1;
      inval_fence = 1'b1;
      probe_line = line;
      inval_req_all = 1'b0;
      inval_req_line = line;
      ops_left--;
    end
  endtask

  // DRIVER AND CHECKS
  // Everything runs on the clock edge with nonblocking drives, so the
  // testbench samples the design exactly as a neighbouring unit would.
  always @(posedge clk) begin
    now++;
    if ($test$plusargs("progress") && now % 1000 == 0) begin
      $display("[%0d] ops %0d loads %0d stores %0d tags %0d open %0d", now, ops_left, loads_done,
               stores_done, $countones(tag_busy), stores_open.size());
    end
    if ($test$plusargs("debug") && !rst) begin
      if (axi_arvalid && axi_arready)
        $display("[%0d] AR id %0d line %h", now, axi_arid, axi_araddr >> 6);
      if (axi_rvalid && axi_rready)
        $display("[%0d] R id %0d resp %0d last %0d", now, axi_rid, axi_rresp, axi_rlast);
      if (lbuf.rsp_valid) $display("[%0d] RSP tag %0d err %0d", now, lbuf.rsp_tag, lbuf.rsp_error);
      if (lbuf.ld_valid && lbuf.ld_ready)
        $display(
            "[%0d] LD tag %0d line %h idx %0d", now, lbuf.ld_tag, lbuf.ld_line, lbuf.ld_indexed
        );
    end
    if (rst) begin
      tours.delete();
      hit_answer_due = 1'b0;
      drop_pending_before = 1'b0;
      if (lbuf.ld_ready || lbuf.st_ready || inval_ready || axi_rready || axi_bready) begin
        fail("a port is ready during reset");
      end
    end else begin
      // accepted transfers
      if (lbuf.ld_valid && lbuf.ld_ready) begin
        if (record_stream) accept_at[load_queue[0].seq] = now;
        void'(load_queue.pop_front());
        last_progress = now;
      end
      if (lbuf.st_valid && lbuf.st_ready) begin
        void'(store_queue.pop_front());
        last_progress = now;
      end
      if (inval_valid && inval_ready) begin
        inval_at      = now;
        probe_valid   = inval_fence;
        inval_pending = 1'b0;
        inval_fence   = 1'b0;
      end

      // load data
      if (lbuf.rsp_valid) begin
        logic [LOAD_TAG_W-1:0] tag;
        tag = lbuf.rsp_tag;
        last_progress = now;
        if (record_stream) respond_at[tag_seq[tag]] = now;
        if (!tag_busy[tag]) begin
          fail($sformatf("response for idle tag %0d", tag));
        end else if (lbuf.rsp_error) begin
          read_error_rsp++;
          if (!u_mem.read_error_time.exists(
                  expects[tag].line
              ) || u_mem.read_error_time[expects[tag].line] + 2000 < expects[tag].issued) begin
            fail($sformatf(
                 "error response for line %h without a recent fill error", expects[tag].line));
          end
        end else begin
          for (int unsigned w = 0; w < LINE_WORDS; w++) begin
            if (expects[tag].touch[w]
                && lbuf.rsp_data[32*w+:32] != expects[tag].expect_data[32*w+:32]
                && lbuf.rsp_data[32*w+:32] != expects[tag].other_data[32*w+:32]) begin
              fail($sformatf(
                   "tag %0d line %h word %0d: got %h expected %h",
                   tag,
                   expects[tag].line,
                   w,
                   lbuf.rsp_data[32*w+:32],
                   expects[tag].expect_data[32*w+:32]
                   ));
            end
          end
        end
        tag_busy[tag] = 1'b0;
        loads_done++;
      end

      // A traced load hit owns the response port in the next cycle.
      if (hit_answer_due) begin
        if (!lbuf.rsp_valid || lbuf.rsp_error) begin
          fail($sformatf("load hit of line %h traced but not answered", hit_answer_line));
        end else if (expects[lbuf.rsp_tag].line != hit_answer_line
                     || (expects[lbuf.rsp_tag].touch & ~hit_answer_touch) != '0) begin
          fail($sformatf(
               "load hit of line %h traced, tag %0d of line %h answered",
               hit_answer_line,
               lbuf.rsp_tag,
               expects[lbuf.rsp_tag].line
               ));
        end
      end
      hit_answer_due = 1'b0;

      // write acknowledgements, in order, with the memory's error flags
      if (lbuf.ack_valid) begin
        last_progress = now;
        if (stores_open.size() == 0) begin
          fail("acknowledge with no store open");
        end else begin
          void'(stores_open.pop_front());
          if (ack_index >= u_mem.b_error_order.size()) fail("acknowledge before its B");
          else if (u_mem.b_error_order[ack_index] != lbuf.ack_error)
            fail("ack_error differs from B");
          ack_index++;
        end
        stores_done++;
      end

      if (bus_error_valid) begin
        if (bus_error_write) bus_error_writes++;
        else bus_error_reads++;
        if (bus_error_addr[LINE_OFFSET_W-1:0] != '0) fail("bus error address not line aligned");
      end

      // A drop never shares a cycle with a fill, so an eviction with no
      // allocation beside it is a drop, which the flag must have shown.
      if (trace_valid[0] && !trace_valid[1] && !drop_pending_before) begin
        fail($sformatf("drop of line %h traced with drop_pending low in its cycle",
                       trace_line[LINE_ADDR_W-1:0]));
      end
      drop_pending_before = lbuf.drop_pending;

      // Events of one cycle concern distinct lines, so slot order is free.
      for (int unsigned t = 0; t < TRACE_SLOTS; t++) begin
        if (trace_valid[t]) begin
          trace_kind_e kind;
          line_t line;
          tour_t event_tour;
          kind = trace_kind_e'(trace_kind[2*t+:2]);
          line = trace_line[LINE_ADDR_W*t+:LINE_ADDR_W];
          event_tour.touch = trace_touch[LINE_WORDS*t+:LINE_WORDS];
          event_tour.temporal = trace_temporal[t];
          for (int unsigned u = 0; u < t; u++) begin
            if (trace_valid[u] && trace_line[LINE_ADDR_W*u+:LINE_ADDR_W] == line) begin
              fail($sformatf("two events of line %h in one cycle", line));
            end
          end
          if (trace_capture) begin
            captured.push_back('{cycle: now, slot: t, line: line, touch: event_tour.touch,
                               temporal: event_tour.temporal});
          end
          if (t == 2) begin
            hit_answer_due   = 1'b1;
            hit_answer_line  = line;
            hit_answer_touch = event_tour.touch;
          end
          if (t == 3) begin
            logic found;
            found = 1'b0;
            foreach (stores_open[i]) begin
              touch_t words;
              words = strb_words(stores_open[i].strb);
              if (stores_open[i].line == line && (words & ~event_tour.touch) == '0) found = 1'b1;
            end
            if (!found)
              fail($sformatf("store hit of line %h traced with no such store open", line));
          end
          if (kind > TRACE_EVICT || (t == 1 && kind != TRACE_ALLOCATE)
              || (t >= 2 && kind != TRACE_HIT) || (t == 0 && kind != TRACE_EVICT)) begin
            fail($sformatf("trace kind %0d in slot %0d", kind, t));
          end else begin
            trace_count[kind]++;
            if (kind == TRACE_ALLOCATE) begin
              if (tours.exists(line)) fail($sformatf("line %h allocated twice", line));
              if (event_tour.touch == '0) fail("allocation with no word touched");
              tours[line] = event_tour;
            end else if (!tours.exists(line)) begin
              fail($sformatf("trace event of line %h outside a tour", line));
            end else begin
              if ((tours[line].touch & ~event_tour.touch) != '0) fail("touch bits lost in a tour");
              tours[line] = event_tour;
              if (kind == TRACE_EVICT) begin
                tour_class[2*event_tour.temporal+($countones(event_tour.touch)>1)]++;
                tours.delete(line);
              end
            end
          end
        end
      end
      if (trace_valid == '1) quads++;
      if (events.hit && events.store_hit) hit_pairs++;
      if (u_dut.merge_valid && u_dut.u_data.written_valid
          && u_dut.u_data.written_idx == u_dut.merge_idx) begin
        store_forwards++;
      end
      if (u_dut.look_park && u_dut.look_wait_write) parked_write++;
      if (u_dut.look_park && !u_dut.look_wait_write) parked_mshr++;
      if (u_dut.fill_take && !u_dut.u_lines.first_ok) second_choice++;
      if (u_dut.install_try && !u_dut.victim_ok) victim_retry++;
      if (u_dut.install_try && !u_dut.look_valid && !u_dut.store_valid
          && (u_dut.u_lines.first_q & u_dut.u_lines.store_match) != '0
          && (u_dut.u_lines.second_q & u_dut.u_lines.load_match) != '0) begin
        idle_matches++;
      end
      if (u_dut.look_go && tag_busy[u_dut.look.tag] && expects[u_dut.look.tag].measured) begin
        hot_lookups++;
        if (u_dut.look_hit) hot_hits++;
      end
      for (int unsigned e = 0; e < EVENTS; e++) event_count[e] += int'(events[EVENTS-1-e]);

      // new traffic
      if (generate_on && ops_left > 0 && !inval_fence) generate_op();
    end

    // drive the heads of the queues
    lbuf.ld_valid <= load_queue.size() > 0;
    if (load_queue.size() > 0) begin
      lbuf.ld_line <= load_queue[0].line;
      lbuf.ld_tag <= load_queue[0].tag;
      lbuf.ld_indexed <= load_queue[0].indexed;
      lbuf.ld_touch <= load_queue[0].touch;
    end
    // a store goes only once every older load is accepted
    lbuf.st_valid <= store_queue.size() > 0
        && (load_queue.size() == 0 || load_queue[0].seq > store_queue[0].seq);
    if (store_queue.size() > 0) begin
      lbuf.st_line <= store_queue[0].line;
      lbuf.st_data <= store_queue[0].data;
      lbuf.st_strb <= store_queue[0].strb;
    end
    inval_valid <= inval_pending;
    inval_all   <= inval_req_all;
    inval_line  <= inval_req_line;
  end

  // Directed loads are queued between clock edges, so the driver presents
  // them on the next edge without racing it.
  task automatic queue_load(line_t line, logic [LOAD_TAG_W-1:0] tag, data_t other);
    load_t ld;
    ld.seq = seq++;
    ld.line = line;
    ld.tag = tag;
    ld.indexed = 1'b1;
    ld.touch = '1;
    tag_busy[tag] = 1'b1;
    expects[tag].line = line;
    expects[tag].touch = ld.touch;
    expects[tag].expect_data = u_mem.read_line(line);
    expects[tag].other_data = other;
    expects[tag].issued = now;
    expects[tag].measured = 1'b0;
    load_queue.push_back(ld);
  endtask

  task automatic queue_request(line_t line, logic [LOAD_TAG_W-1:0] tag, logic indexed,
                               touch_t touch);
    load_t ld;
    ld.seq = seq++;
    ld.line = line;
    ld.tag = tag;
    ld.indexed = indexed;
    ld.touch = touch;
    tag_busy[tag] = 1'b1;
    tag_seq[tag] = ld.seq;
    expects[tag].line = line;
    expects[tag].touch = touch;
    expects[tag].expect_data = u_mem.read_line(line);
    expects[tag].other_data = expects[tag].expect_data;
    expects[tag].issued = now;
    expects[tag].measured = 1'b0;
    load_queue.push_back(ld);
  endtask

  task automatic queue_store(line_t line, touch_t words);
    store_t st;
    st.seq  = seq++;
    st.line = line;
    for (int unsigned w = 0; w < LINE_BITS / 32; w++) st.data[32*w+:32] = $urandom();
    st.strb = touch_bytes(words);
    store_queue.push_back(st);
    stores_open.push_back(st);
  endtask

  // One write of a line, optionally a load of that line behind it, then a
  // stream of three hits to every bypass load, each with its own tag.
  task automatic wait_stream(logic blocked, line_t write_line, line_t waiting_line, line_t hot_base,
                             int unsigned hot_count, line_t bypass_base, int unsigned length,
                             output longint first_seq);
    @(negedge clk);
    queue_store(blocked ? waiting_line : write_line, touch_t'(2));
    repeat (2) @(negedge clk);
    if (blocked) queue_request(waiting_line, 1, 1'b1, touch_t'(1));
    @(negedge clk);
    first_seq = seq;
    for (int unsigned k = 0; k < length; k++) begin
      if (k % 4 == 3) begin
        queue_request(bypass_base + line_t'(k), LOAD_TAG_W'(2 + k), 1'b0, touch_t'(1));
      end else begin
        queue_request(hot_base + line_t'(k % hot_count), LOAD_TAG_W'(2 + k), 1'b1,
                      touch_t'(1) << (k % LINE_WORDS));
      end
    end
    drain();
  endtask

  // The hot table is 1.5 KB on the large build and 384 B on the small one,
  // and the sparse region is 64 KB and 16 KB. Hits are counted from the
  // second pass on.
  task automatic hot_table(string name, int unsigned errors_before);
    hot_mode = 1'b1;
    hot_table_lines = (BUFFER_LINES == 32) ? 24 : 6;
    sparse_lines = (BUFFER_LINES == 32) ? 1024 : 256;
    hot_next = 0;
    sparse_next = 0;
    hot_lookups = 0;
    hot_hits = 0;
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    run_ops(sparse_lines * 2 * 4);
    $display("  fills that waited a cycle for a victim: %0d", victim_retry);
    $display("  hot table hits from the second pass: %0d of %0d (%0d.%01d%%)", hot_hits,
             hot_lookups, hot_hits * 100 / hot_lookups, (hot_hits * 1000 / hot_lookups) % 10);
    finish_test(name, errors_before, hot_hits * 10 >= hot_lookups * 9 && hot_lookups > 0,
                "hot table hit rate below 90%");
  endtask

  // Invalidates every line and waits until each has been dropped, which
  // closes every open tour.
  task automatic close_tours();
    @(negedge clk);
    inval_pending  = 1'b1;
    inval_req_all  = 1'b1;
    inval_req_line = '0;
    drain();
    repeat (BUFFER_LINES + 8) @(posedge clk);
    if (lbuf.drop_pending) fail("drop_pending still high after every line was invalidated");
    if (tours.size() != 0) fail($sformatf("%0d tours open after every line was invalidated", tours.size()));
  endtask

  // TEST SEQUENCE
  int unsigned passed;
  int unsigned failed;
  int unsigned ar_count_start;
  logic count_axi_events;
  int unsigned aw_count_start;

  task automatic set_defaults();
    load_pct = 60;
    indexed_pct = 70;
    store_pct = 30;
    inval_pct = 0;
    inval_all_pct = 0;
    backdoor_pct = 0;
    pool_lines = 64;
    hot_lines = 0;
    touch_words = 2;
    narrow_stores = 1'b0;
    hot_mode = 1'b0;
    hot_fixed = 1'b0;
    hot_run = 1;
    pool_base = line_t'({$urandom(), $urandom()}) & ~line_t'(16'hffff);
    u_mem.latency_min = 4;
    u_mem.latency_max = 40;
    u_mem.ready_pct = 80;
    u_mem.valid_pct = 80;
    u_mem.read_error_pct = 0;
    u_mem.write_error_pct = 0;
    u_mem.in_order = 1'b0;
    record_stream = 1'b0;
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    clear_traffic();
    rst <= 1'b0;
  endtask

  task automatic drain();
    generate_on   = 1'b0;
    last_progress = now;
    while ((load_queue.size() > 0 || store_queue.size() > 0 || stores_open.size() > 0
            || tag_busy != '0 || inval_pending) && now - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
    if (now - last_progress >= WATCHDOG) begin
      fail($sformatf(
           "watchdog: %0d loads queued, %0d tags busy, %0d stores open",
           load_queue.size(),
           $countones(
               tag_busy
           ),
           stores_open.size()
           ));
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic run_ops(int unsigned count);
    ops_left = count;
    generate_on = 1'b1;
    last_progress = now;
    while (ops_left > 0 && now - last_progress < WATCHDOG) @(posedge clk);
    drain();
  endtask

  task automatic finish_test(string name, int unsigned errors_before, logic extra_ok, string extra);
    if (!extra_ok) fail(extra);
    // A handshake in the last cycle before a reset is seen by the memory
    // but its event is cleared, so the reset test skips this comparison.
    if (count_axi_events && (event_count[EV_AXI_READ] != u_mem.ar_count - ar_count_start)
        || count_axi_events && (event_count[EV_AXI_WRITE] != u_mem.aw_count - aw_count_start)) begin
      fail($sformatf(
           "AXI events %0d/%0d, handshakes %0d/%0d",
           event_count[EV_AXI_READ],
           event_count[EV_AXI_WRITE],
           u_mem.ar_count - ar_count_start,
           u_mem.aw_count - aw_count_start
           ));
    end
    // Every allocation, hit and eviction is traced, and every closed tour
    // falls in one class.
    if (trace_count[TRACE_ALLOCATE] != event_count[EV_ALLOCATE]
        || trace_count[TRACE_EVICT] != event_count[EV_EVICT]
        || trace_count[TRACE_HIT] != event_count[EV_HIT] + event_count[EV_STORE_HIT]
        || tour_class.sum() != trace_count[TRACE_EVICT]) begin
      fail($sformatf(
           "traced %0d/%0d/%0d events, counted %0d/%0d/%0d, classified %0d tours",
           trace_count[TRACE_ALLOCATE],
           trace_count[TRACE_HIT],
           trace_count[TRACE_EVICT],
           event_count[EV_ALLOCATE],
           event_count[EV_HIT] + event_count[EV_STORE_HIT],
           event_count[EV_EVICT],
           tour_class.sum()
           ));
    end
    if (errors == errors_before) begin
      passed++;
      $display(
          "PASS %s (loads %0d, stores %0d, traces %0d/%0d/%0d, no victim %0d, parked %0d/%0d, hit pairs %0d)",
          name, loads_done, stores_done, trace_count[TRACE_ALLOCATE], trace_count[TRACE_HIT],
          trace_count[TRACE_EVICT], event_count[EV_ALL_PINNED], parked_write, parked_mshr,
          hit_pairs);
    end else begin
      failed++;
      $display("FAIL %s", name);
      if (stop_at_failure) $fatal(1, "unit-lbuf stops at its first failure");
    end
  endtask

  task automatic start_test();
    loads_done = 0;
    stores_done = 0;
    read_error_rsp = 0;
    bus_error_reads = 0;
    bus_error_writes = 0;
    trace_count = '{default: 0};
    tour_class = '{default: 0};
    second_choice = 0;
    victim_retry = 0;
    idle_matches = 0;
    parked_write = 0;
    parked_mshr = 0;
    store_forwards = 0;
    quads = 0;
    hit_pairs = 0;
    trace_capture = 1'b0;
    captured.delete();
    event_count = '{default: 0};
    set_defaults();
    reset_dut(3);
    ar_count_start   = u_mem.ar_count;
    aw_count_start   = u_mem.aw_count;
    count_axi_events = 1'b1;
  endtask

  int unsigned read_errors_before;
  int unsigned write_errors_before;
  int unsigned errors_before;

  initial begin
    string name;
    stop_at_failure = $test$plusargs("stop_at_failure");
    now = 0;
    seq = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    generate_on = 1'b0;
    tag_busy = '0;
    inval_pending = 1'b0;
    inval_fence = 1'b0;
    probe_valid = 1'b0;
    lbuf.ld_valid = 1'b0;
    lbuf.st_valid = 1'b0;
    inval_valid = 1'b0;
    inval_req_all = 1'b0;
    inval_req_line = '0;
    repeat (2) @(posedge clk);

    // bypass reads and writes only
    errors_before = errors;
    start_test();
    indexed_pct = 0;
    run_ops(2000);
    finish_test("bypass", errors_before, event_count[EV_LOOKUP] == 0,
                "lookup counted for a bypass load");

    // hot lines: hits and joins
    errors_before = errors;
    start_test();
    indexed_pct = 100;
    store_pct = 10;
    load_pct = 90;
    pool_lines = BUFFER_LINES / 2;
    run_ops(3000);
    finish_test("hits", errors_before, event_count[EV_HIT] > 0 && event_count[EV_JOIN] > 0,
                "no hit or no join seen");

    // joins behind a few slow lines, which invalidations keep dropping
    errors_before = errors;
    start_test();
    indexed_pct = 100;
    store_pct = 0;
    load_pct = 97;
    inval_pct = 3;
    inval_all_pct = 100;
    pool_lines = 4;
    u_mem.latency_min = 60;
    u_mem.latency_max = 80;
    run_ops(3000);
    finish_test("joins", errors_before, event_count[EV_JOIN] > 100, "too few joins");

    // read and write races on one or two lines
    errors_before = errors;
    start_test();
    load_pct = 55;
    store_pct = 45;
    pool_lines = 2;
    touch_words = 1;
    narrow_stores = 1'b1;
    u_mem.latency_min = 1;
    u_mem.latency_max = 30;
    run_ops(4000);
    finish_test("races", errors_before, store_forwards > 0,
                "no store merged onto the line of the store before it");

    // sparse lines touched once beside a hot table, with eviction pressure
    errors_before = errors;
    start_test();
    indexed_pct = 100;
    store_pct = 5;
    load_pct = 95;
    pool_lines = BUFFER_LINES * 8;
    hot_lines = BUFFER_LINES / 2;
    touch_words = 1;
    run_ops(6000);
    finish_test("eviction", errors_before,
                event_count[EV_EVICT] > 0 && event_count[EV_NO_ALLOCATE] > 0 && trace_count[TRACE_EVICT] > 0,
                "no eviction or no non-allocating fill");

    // hits and store updates on every line while fills look for victims
    errors_before = errors;
    start_test();
    indexed_pct = 100;
    load_pct = 60;
    store_pct = 40;
    pool_lines = BUFFER_LINES * 2;
    touch_words = 4;
    u_mem.latency_min = 1;
    u_mem.latency_max = 6;
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    run_ops(8000);
    $display("  second victim taken %0d times, no usable victim in %0d cycles", second_choice,
             victim_retry);
    finish_test("pin_pressure", errors_before, event_count[EV_ALLOCATE] > 0 && second_choice > 0,
                "no allocation or no second victim choice");

    // a fill whose two victim choices are the lines that the empty store and
    // lookup registers last named
    errors_before = errors;
    start_test();
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    u_mem.in_order = 1'b1;
    begin
      line_t base;
      base = pool_base + line_t'(4096);
      queue_store(base, '1);
      drain();
      for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
        queue_request(base + line_t'(i), LOAD_TAG_W'(i), 1'b1, '1);
        drain();
      end
      queue_request(base + line_t'(BUFFER_LINES), LOAD_TAG_W'(0), 1'b1, '1);
      queue_request(base + line_t'(1), LOAD_TAG_W'(1), 1'b0, '1);
      drain();
    end
    finish_test("fill_beside_idle_registers", errors_before, idle_matches > 0,
                "the fill's choices never matched the empty registers");

    // invalidations, with memory changed behind the buffer
    errors_before = errors;
    start_test();
    indexed_pct = 90;
    load_pct = 60;
    store_pct = 20;
    inval_pct = 10;
    inval_all_pct = 20;
    backdoor_pct = 10;
    hot_lines = 4;
    pool_lines = BUFFER_LINES;
    run_ops(5000);
    finish_test("invalidate", errors_before, 1'b1, "");

    // read and write errors
    errors_before = errors;
    start_test();
    read_errors_before = u_mem.read_errors;
    write_errors_before = u_mem.write_errors;
    u_mem.read_error_pct = 15;
    u_mem.write_error_pct = 15;
    pool_lines = BUFFER_LINES;
    run_ops(5000);
    finish_test("errors", errors_before,
                bus_error_reads == u_mem.read_errors - read_errors_before
                && bus_error_writes == u_mem.write_errors - write_errors_before
                && bus_error_reads > 0 && bus_error_writes > 0,
                $sformatf(
                "bus errors %0d/%0d, injected %0d/%0d",
                bus_error_reads,
                bus_error_writes,
                u_mem.read_errors - read_errors_before,
                u_mem.write_errors - write_errors_before
                ));

    // reset in mid-traffic, then a load and a store in the first cycle after it
    errors_before = errors;
    start_test();
    first_cycle_loads = 0;
    count_axi_events  = 1'b0;
    for (int unsigned round = 0; round < 6; round++) begin
      load_t  ld;
      store_t st;
      ops_left = 100000;
      generate_on = 1'b1;
      repeat (50 + pick(400)) @(posedge clk);
      generate_on = 1'b0;
      rst <= 1'b1;
      repeat (1 + pick(3)) @(posedge clk);
      clear_traffic();
      st.seq  = seq++;
      st.line = pool_base + line_t'(1000);
      st.data = {LINE_BITS / 32{$urandom()}};
      st.strb = '1;
      store_queue.push_back(st);
      stores_open.push_back(st);
      ld.seq = seq++;
      ld.line = pool_base + line_t'(1001);
      ld.tag = '0;
      ld.indexed = 1'b1;
      ld.touch = '1;
      tag_busy[0] = 1'b1;
      expects[0].line = ld.line;
      expects[0].touch = ld.touch;
      expects[0].expect_data = u_mem.read_line(ld.line);
      expects[0].other_data = expects[0].expect_data;
      expects[0].issued = now;
      expects[0].measured = 1'b0;
      load_queue.push_back(ld);
      // both are driven during the last reset cycle
      @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      if (lbuf.ld_valid && lbuf.ld_ready) first_cycle_loads++;
      drain();
    end
    finish_test("reset", errors_before, first_cycle_loads == 6,
                "load not accepted in the first cycle after reset");

    // Hot table beside a sparse gather that touches each line once per pass.
    errors_before = errors;
    start_test();
    hot_table("hot_table", errors_before);

    // The same measurement in turns of four buffers' worth of requests, as
    // whole gathers of each kind alternate. Aging must not count the sparse
    // allocations between two turns of the hot table.
    errors_before = errors;
    start_test();
    hot_run = 4 * BUFFER_LINES;
    hot_table("hot_table_runs", errors_before);

    // Whole gathers as the top-level program issues them: each hot turn
    // touches 64 distinct elements (16 on the small build) of the table once,
    // so no word is used twice in a turn, and each sparse turn reads 64 new
    // lines (16), twice the buffer.
    errors_before = errors;
    start_test();
    hot_fixed = 1'b1;
    hot_run   = 2 * BUFFER_LINES;
    hot_table("hot_table_gathers", errors_before);

    // A hit in the cycle its line is invalidated pins the line, so the line
    // is still valid when the next load looks it up and must miss.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 2;
    u_mem.latency_max = 4;
    u_mem.ready_pct   = 100;
    u_mem.valid_pct   = 100;
    for (int unsigned round = 0; round < 20; round++) begin
      line_t line;
      data_t value;
      line = pool_base + line_t'(2000 + round);
      @(negedge clk);
      queue_load(line, 1, u_mem.read_line(line));
      drain();
      @(negedge clk);
      value = u_mem.read_line(line);
      queue_load(line, 2, value);
      value[31:0] = ~value[31:0];
      expects[2].other_data = value;
      u_mem.mem[line] = value;
      @(negedge clk);
      inval_pending  = 1'b1;
      inval_req_all  = 1'b0;
      inval_req_line = line;
      @(negedge clk);
      queue_load(line, 3, value);
      expects[3].expect_data = value;
      drain();
    end
    finish_test("inval_race", errors_before, event_count[EV_HIT] >= 20,
                "the first load did not hit");

    // everything at once
    errors_before = errors;
    start_test();
    inval_pct = 3;
    inval_all_pct = 10;
    backdoor_pct = 3;
    hot_lines = BUFFER_LINES / 2;
    pool_lines = BUFFER_LINES * 4;
    u_mem.read_error_pct = 3;
    u_mem.write_error_pct = 3;
    u_mem.ready_pct = 60;
    u_mem.valid_pct = 60;
    run_ops(30000);
    finish_test("random", errors_before, hit_pairs > 0, "no load hit and store hit in one cycle");

    // long latency and heavy backpressure
    errors_before = errors;
    start_test();
    inval_pct = 2;
    inval_all_pct = 10;
    backdoor_pct = 2;
    hot_lines = BUFFER_LINES / 2;
    pool_lines = BUFFER_LINES * 4;
    u_mem.latency_min = 20;
    u_mem.latency_max = 200;
    u_mem.read_error_pct = 2;
    u_mem.write_error_pct = 2;
    u_mem.ready_pct = 30;
    u_mem.valid_pct = 30;
    run_ops(10000);
    finish_test("slow_memory", errors_before, 1'b1, "");

    // A load waits for a 40-cycle write of its line while hits and bypass
    // loads to other lines go on. The stream is run once without the waiting
    // load and once with it, and must be accepted and answered in the same
    // cycles both times.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    u_mem.ready_pct   = 100;
    u_mem.valid_pct   = 100;
    u_mem.in_order    = 1'b1;
    begin
      localparam int unsigned StreamLength = 28;
      line_t hot_base;
      longint first_seq[2];
      longint base[2];
      int unsigned mismatches;
      int unsigned hot_count;
      hot_base  = pool_base + line_t'(3000);
      hot_count = BUFFER_LINES / 2;
      for (int unsigned k = 0; k < hot_count; k++) begin
        @(negedge clk);
        queue_request(hot_base + line_t'(k), 0, 1'b1, touch_t'(1));
        drain();
      end
      accept_at.delete();
      respond_at.delete();
      record_stream = 1'b1;
      for (int unsigned run = 0; run < 2; run++) begin
        base[run] = now;
        wait_stream(run == 1, pool_base + line_t'(4000), pool_base + line_t'(4001), hot_base,
                    hot_count, pool_base + line_t'(5000 + 100 * run), StreamLength, first_seq[run]);
      end
      record_stream = 1'b0;
      mismatches = 0;
      for (int unsigned k = 0; k < StreamLength; k++) begin
        longint reference;
        longint blocked;
        reference = first_seq[0] + k;
        blocked   = first_seq[1] + k;
        if (!accept_at.exists(
                reference
            ) || !accept_at.exists(
                blocked
            ) || !respond_at.exists(
                reference
            ) || !respond_at.exists(
                blocked
            )) begin
          mismatches++;
        end else if (accept_at[reference] - base[0] != accept_at[blocked] - base[1]
                     || respond_at[reference] - base[0] != respond_at[blocked] - base[1]) begin
          if (mismatches < 4) begin
            $display("  request %0d: accepted at %0d and %0d, answered at %0d and %0d", k,
                     accept_at[reference] - base[0], accept_at[blocked] - base[1],
                     respond_at[reference] - base[0], respond_at[blocked] - base[1]);
          end
          mismatches++;
        end
      end
      finish_test("wait_aside", errors_before, mismatches == 0 && respond_at.exists(first_seq[1] - 1
                  ) && respond_at[first_seq[1]-1] - base[1] > 40, $sformatf(
                  "%0d stream requests slowed by the waiting load", mismatches));
    end

    // Hits, store hits, fills with evictions and drops colliding in the same
    // cycles. Every event must be traced and every tour closed in one class.
    errors_before = errors;
    start_test();
    begin
      int unsigned collisions;
      int unsigned triples;
      indexed_pct = 100;
      load_pct = 60;
      store_pct = 36;
      inval_pct = 4;
      inval_all_pct = 10;
      pool_lines = BUFFER_LINES * 2;
      hot_lines = BUFFER_LINES / 2;
      touch_words = 4;
      u_mem.latency_min = 1;
      u_mem.latency_max = 8;
      u_mem.ready_pct = 100;
      u_mem.valid_pct = 100;
      collisions = 0;
      triples = 0;
      fork
        begin
          run_ops(8000);
          close_tours();
        end
        while (generate_on || ops_left > 0 || inval_pending) begin
          @(posedge clk);
          if ($countones(trace_valid) >= 2) collisions++;
          if ($countones(trace_valid) >= 3) triples++;
        end
      join
      $display("  cycles with two or more events %0d, three or more %0d", collisions, triples);
      $display("  tours NTNS %0d NTS %0d TNS %0d TS %0d", tour_class[0], tour_class[1],
               tour_class[2], tour_class[3]);
      finish_test("trace_stress", errors_before,
                  collisions > 50 && triples > 0 && tours.size() == 0
                  && event_count[EV_STORE_LOOKUP] == stores_done
                  && tour_class.sum() == trace_count[TRACE_ALLOCATE]
                  && event_count[EV_STORE_HIT] > 0,
                  $sformatf(
                  "%0d collisions, %0d tours left open, %0d of %0d tours classified",
                  collisions,
                  tours.size(),
                  tour_class.sum(),
                  trace_count[TRACE_ALLOCATE]
                  ));
    end

    // A store hit and a load hit offered together on held lines. On lines of
    // different banks both are traced in one cycle, on one bank the store hit
    // a cycle later. Rounds 2 and 3 of every four invalidate all lines in
    // the cycle of the load hit. Expected touch bits come from the accesses of the round, and
    // the stored line from the testbench's own merge.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    u_mem.ready_pct   = 100;
    u_mem.valid_pct   = 100;
    begin
      int unsigned rounds_done  [2];  // by same bank
      int unsigned timing_wrong;
      int unsigned trace_wrong;
      rounds_done  = '{default: 0};
      timing_wrong = 0;
      trace_wrong  = 0;
      for (int unsigned round = 0; round < 24; round++) begin
        line_t lines[4];
        int index[4];  // of each line in the buffer, or -1
        touch_t first_touch[4];
        logic same_bank;
        logic invalidate;
        int load_pick;
        int store_pick;
        touch_t load_words;
        touch_t store_words;
        data_t old_data;
        data_t stored;
        store_t st;
        longint load_cycle;
        longint store_cycle;
        same_bank  = round % 2;
        invalidate = (round % 4) >= 2;
        for (int unsigned k = 0; k < 4; k++) begin
          lines[k] = pool_base + line_t'(7000 + 8 * round + k);
          first_touch[k] = touch_t'(1) << (k + 4 * (round % 3));
          @(negedge clk);
          queue_request(lines[k], LOAD_TAG_W'(k), 1'b1, first_touch[k]);
          drain();
        end
        foreach (lines[k]) index[k] = line_index(lines[k]);
        load_pick  = -1;
        store_pick = -1;
        for (int a = 0; a < 4 && load_pick < 0; a++) begin
          for (int b = 0; b < 4; b++) begin
            if (a != b && index[a] >= 0 && index[b] >= 0
                && ((index[a] % 2) == (index[b] % 2)) == same_bank) begin
              load_pick  = a;
              store_pick = b;
              break;
            end
          end
        end
        if (load_pick < 0) continue;
        load_words = touch_t'(1) << (LINE_WORDS - 1 - round % 4);
        store_words = touch_t'(3) << 2 * (round % 4);
        old_data = u_mem.read_line(lines[store_pick]);
        captured.delete();
        trace_capture = 1'b1;
        @(negedge clk);
        // the store is older, so the driver offers both in one cycle
        queue_store(lines[store_pick], store_words);
        st = stores_open[$];
        queue_request(lines[load_pick], LOAD_TAG_W'(5), 1'b1, load_words);
        if (invalidate) begin
          @(negedge clk);
          inval_pending  = 1'b1;
          inval_req_all  = 1'b1;
          inval_req_line = '0;
        end
        drain();
        trace_capture = 1'b0;
        load_cycle = -1;
        store_cycle = -1;
        foreach (captured[i]) begin
          if (captured[i].slot == 2 && captured[i].line == lines[load_pick]) begin
            load_cycle = captured[i].cycle;
            if (captured[i].touch != (first_touch[load_pick] | load_words) || !captured[i].temporal)
              trace_wrong++;
          end
          if (captured[i].slot == 3 && captured[i].line == lines[store_pick]) begin
            store_cycle = captured[i].cycle;
            if (captured[i].touch != (first_touch[store_pick] | store_words)
                || !captured[i].temporal)
              trace_wrong++;
          end
        end
        // On one bank the store waits a cycle, and by then an invalidation
        // of the hit cycle has removed its line, so it writes through
        // without a hit.
        if (load_cycle < 0 || (invalidate && inval_at != load_cycle - 1)
            || (invalidate && same_bank ? store_cycle >= 0 :
                store_cycle != load_cycle + longint'(same_bank))) begin
          if (timing_wrong < 4) begin
            $display(
                "  round %0d: load hit traced at %0d, store hit at %0d, same bank %0d, invalidate at %0d",
                round, load_cycle, store_cycle, same_bank, inval_at);
          end
          timing_wrong++;
        end
        stored = merge_bytes(old_data, st.data, st.strb);
        if (u_mem.read_line(lines[store_pick]) != stored) fail("stored line differs in memory");
        // a hit or, after the invalidation, a fill of the stored line
        @(negedge clk);
        queue_request(lines[store_pick], LOAD_TAG_W'(6), 1'b1, '1);
        expects[6].expect_data = stored;
        expects[6].other_data  = stored;
        drain();
        rounds_done[same_bank]++;
      end
      $display("  rounds in two banks %0d, in one bank %0d", rounds_done[0], rounds_done[1]);
      finish_test("bank_pairs", errors_before,
                  rounds_done[0] >= 8 && rounds_done[1] >= 8 && timing_wrong == 0
                  && trace_wrong == 0,
                  $sformatf(
                  "%0d rounds with the wrong hit timing, %0d hit events with wrong touch bits",
                  timing_wrong,
                  trace_wrong
                  ));
    end

    // A load of a line in the cycle after a store hit of it. The load must
    // wait for the write's acknowledge and is then answered from the merged
    // line, which it reads in full.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    u_mem.ready_pct   = 100;
    u_mem.valid_pct   = 100;
    begin
      int unsigned early_answers;
      early_answers = 0;
      for (int unsigned round = 0; round < 8; round++) begin
        line_t  line;
        data_t  stored;
        store_t st;
        longint ack_at;
        line = pool_base + line_t'(8000 + round);
        @(negedge clk);
        queue_request(line, 0, 1'b1, touch_t'(1));
        drain();
        stored = u_mem.read_line(line);
        @(negedge clk);
        queue_store(line, touch_t'(1) << (1 + round % 8));
        st = stores_open[$];
        stored = merge_bytes(stored, st.data, st.strb);
        @(negedge clk);
        queue_request(line, 1, 1'b1, '1);
        expects[1].expect_data = stored;
        expects[1].other_data  = stored;
        accept_at.delete();
        respond_at.delete();
        record_stream = 1'b1;
        tag_seq[1] = seq - 1;
        ack_at = -1;
        fork
          drain();
          while (stores_open.size() > 0) begin
            @(posedge clk);
            if (lbuf.ack_valid && ack_at < 0) ack_at = now;
          end
        join
        record_stream = 1'b0;
        if (!respond_at.exists(seq - 1) || ack_at < 0 || respond_at[seq-1] <= ack_at)
          early_answers++;
      end
      finish_test("store_then_load", errors_before, early_answers == 0 && parked_write >= 8,
                  $sformatf(
                  "%0d loads answered before the store's acknowledge, %0d parked",
                  early_answers,
                  parked_write
                  ));
    end

    // A reset in the cycle that reads a line for a hit and fetches another
    // for a store, with memory of the hit line changed during the reset.
    // After it both lines must come from memory.
    errors_before = errors;
    start_test();
    count_axi_events  = 1'b0;
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    u_mem.ready_pct   = 100;
    u_mem.valid_pct   = 100;
    begin
      int unsigned resets;
      resets = 0;
      for (int unsigned round = 0; round < 6; round++) begin
        line_t lines[4];
        int index[4];
        int load_pick;
        int store_pick;
        data_t value;
        for (int unsigned k = 0; k < 4; k++) begin
          lines[k] = pool_base + line_t'(9000 + 8 * round + k);
          @(negedge clk);
          queue_request(lines[k], LOAD_TAG_W'(k), 1'b1, touch_t'(1));
          drain();
        end
        foreach (lines[k]) index[k] = line_index(lines[k]);
        load_pick  = -1;
        store_pick = -1;
        for (int a = 0; a < 4 && load_pick < 0; a++) begin
          for (int b = 0; b < 4; b++) begin
            if (a != b && index[a] >= 0 && index[b] >= 0 && (index[a] % 2) != (index[b] % 2)) begin
              load_pick  = a;
              store_pick = b;
              break;
            end
          end
        end
        if (load_pick < 0) continue;
        @(negedge clk);
        queue_store(lines[store_pick], '1);
        queue_request(lines[load_pick], LOAD_TAG_W'(5), 1'b1, touch_t'(1));
        // wait for the hit read and the store fetch in one cycle
        begin
          int unsigned waited;
          waited = 0;
          while (!(u_dut.read_valid && u_dut.fetch_valid) && waited < 50) begin
            @(posedge clk);
            waited++;
          end
          if (waited == 50) fail("no cycle read a hit line and fetched a store line together");
        end
        rst <= 1'b1;
        repeat (2) @(posedge clk);
        clear_traffic();
        value = u_mem.read_line(lines[load_pick]);
        value[31:0] = ~value[31:0];
        u_mem.mem[lines[load_pick]] = value;
        rst <= 1'b0;
        resets++;
        @(negedge clk);
        queue_request(lines[load_pick], LOAD_TAG_W'(6), 1'b1, '1);
        queue_request(lines[store_pick], LOAD_TAG_W'(7), 1'b1, '1);
        // the store may or may not have reached memory before the reset
        expects[7].other_data = u_mem.read_line(lines[store_pick]);
        drain();
      end
      finish_test("reset_in_bank_pair", errors_before, resets >= 4, $sformatf(
                  "%0d resets placed", resets));
    end

    // Hits on both banks, store hits and fills with evictions meet in one
    // cycle. Every trace event is checked against the port traffic, and at
    // least one cycle must carry all four slots.
    errors_before = errors;
    start_test();
    indexed_pct = 100;
    load_pct = 62;
    store_pct = 38;
    pool_lines = BUFFER_LINES * 2;
    hot_lines = BUFFER_LINES;
    touch_words = 2;
    u_mem.latency_min = 1;
    u_mem.latency_max = 6;
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    run_ops(12000);
    close_tours();
    $display("  cycles with all four trace slots %0d", quads);
    finish_test("every_slot", errors_before, quads > 0 && tours.size() == 0,
                "no cycle with all four trace slots");

    // Histogram: gather a bin, add, scatter it back, over a table that fits
    // the buffer. Each word is read once, so only the stores make lines
    // temporal.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 4;
    u_mem.latency_max = 10;
    begin
      int unsigned table_lines;
      int unsigned elements[$];
      int unsigned stores_before;
      table_lines = BUFFER_LINES / 2;
      for (int unsigned b = 0; b < table_lines * LINE_WORDS; b++) elements.push_back(b);
      elements.shuffle();
      foreach (elements[i]) begin
        line_t  line;
        touch_t word;
        line = pool_base + line_t'(6000 + elements[i] / LINE_WORDS);
        word = touch_t'(1) << (elements[i] % LINE_WORDS);
        @(negedge clk);
        queue_request(line, 0, 1'b1, word);
        while (tag_busy[0]) @(negedge clk);
        queue_store(line, word);
      end
      drain();
      stores_before = event_count[EV_STORE_HIT];
      close_tours();
      $display("  store hits %0d, tours NTNS %0d NTS %0d TNS %0d TS %0d", stores_before,
               tour_class[0], tour_class[1], tour_class[2], tour_class[3]);
      finish_test("histogram", errors_before,
                  tour_class[3] == table_lines && tour_class.sum() == table_lines
                  && stores_before == table_lines * LINE_WORDS,
                  "histogram lines not classified temporal and spatial");
    end

    // The hot-table measurement again, starting from a buffer full of
    // temporal lines of an older table that is never used again.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 4;
    u_mem.latency_max = 10;
    for (int unsigned k = 0; k < BUFFER_LINES; k++) begin
      for (int unsigned pass = 0; pass < 2; pass++) begin
        @(negedge clk);
        queue_request(pool_base + line_t'(200000 + k), 0, 1'b1, touch_t'(1));
        drain();
      end
    end
    if (u_dut.u_lines.valid != '1 || u_dut.u_lines.temporal != '1) begin
      fail("the old table does not fill the buffer with temporal lines");
    end
    hot_table("hot_table_aged", errors_before);

    // One request at a time, so no request joins a miss: half the buffer of
    // new hot lines, always on the same word, alternating with sparse lines,
    // behind a buffer full of old temporal lines. The hot lines become
    // resident only once the old lines have aged.
    errors_before = errors;
    start_test();
    u_mem.latency_min = 4;
    u_mem.latency_max = 10;
    begin
      int unsigned hot_count;
      int unsigned rounds;
      int unsigned late_hits;
      int unsigned late_lookups;
      hot_count = BUFFER_LINES / 2;
      rounds = 24 * BUFFER_LINES;
      for (int unsigned k = 0; k < BUFFER_LINES; k++) begin
        for (int unsigned pass = 0; pass < 2; pass++) begin
          @(negedge clk);
          queue_request(pool_base + line_t'(300000 + k), 0, 1'b1, touch_t'(1));
          drain();
        end
      end
      late_hits = 0;
      late_lookups = 0;
      for (int unsigned r = 0; r < rounds; r++) begin
        int unsigned hits_before;
        @(negedge clk);
        queue_request(pool_base + line_t'(310000 + r), 0, 1'b1, touch_t'(1));
        drain();
        hits_before = event_count[EV_HIT];
        @(negedge clk);
        queue_request(pool_base + line_t'(320000 + r % hot_count), 0, 1'b1, touch_t'(1));
        drain();
        if (r >= rounds / 2) begin
          late_lookups++;
          late_hits += event_count[EV_HIT] - hits_before;
        end
      end
      $display("  hot hits in the second half: %0d of %0d", late_hits, late_lookups);
      finish_test("aging", errors_before, late_hits * 10 >= late_lookups * 9,
                  "new hot lines did not displace the old temporal lines");
    end

    if (u_mem.protocol_errors != 0) begin
      $display("ERROR: %0d AXI protocol errors seen by the memory", u_mem.protocol_errors);
      failed++;
    end
    $display("unit-lbuf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit-lbuf failed");
    $finish;
  end

endmodule
