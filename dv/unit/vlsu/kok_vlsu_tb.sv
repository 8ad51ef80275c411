// Unit testbench of the load-store unit against an element-wise reference.
module kok_vlsu_tb;

  import kok_pkg::*;

  localparam int unsigned REGB = VLENB;
  localparam longint unsigned PAGE = 4096;
  localparam longint unsigned BIG_PAGE = 2 * 1024 * 1024;
  localparam longint unsigned SMALL_BASE = 64'h0000_0000_1000_0000;  // 4K pages
  localparam longint unsigned BIG_BASE = 64'h0000_0000_4000_0000;  // 2M pages
  localparam int unsigned SMALL_PAGES = 16;
  localparam int unsigned BIG_PAGES = 2;
  localparam int unsigned WATCHDOG = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  // DEVICE UNDER TEST
  kok_mem_uop_if mem_uop ();
  kok_vrf_if vrf ();
  kok_lbuf_if lbuf ();
  kok_mem_done_if mem_done ();
  kok_preg_if preg ();
  kok_ctrl_if ctrl ();

  logic                     mmu_req_valid;
  logic                     mmu_req_ready;
  logic         [VPN_W-1:0] mmu_req_vpn;
  logic                     mmu_req_store;
  logic                     mmu_resp_valid;
  logic         [PPN_W-1:0] mmu_resp_ppn;
  logic         [      1:0] mmu_resp_size;
  logic                     mmu_resp_readable;
  logic                     mmu_resp_writable;
  logic         [      1:0] mmu_resp_fault;
  logic                     mmu_flush_valid;
  logic                     mmu_flush_ready;
  logic                     status_stores_pending;
  logic                     status_loads_pending;
  vlsu_events_t             events;

  kok_vlsu dut (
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
      .events               (events)
  );

  // RESULTS
  longint unsigned cycle;
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    errors++;
  endfunction

  // STIMULUS KNOBS
  int ready_percent;  // line buffer and register file ready
  int random_percent;  // length of the random programs
  bit stop_at_failure;
  int st_block_cycles;  // store writes refused until this cycle
  int ld_block_cycles;  // load requests refused until this cycle
  int max_latency;
  int min_latency;  // equal to max_latency for a fixed latency
  int commit_max;
  bit commit_full;  // commit as many as allowed every cycle
  int error_percent;
  int flush_percent;

  // PAGE TABLES
  typedef struct {
    longint unsigned ppn;
    bit readable;
    bit writable;
    bit dirty;
    bit access_fault;
  } pte_t;

  pte_t small_pages[longint unsigned];  // by VPN
  pte_t big_pages  [longint unsigned];  // by VPN >> 9
  bit   bad_lines  [longint unsigned];  // physical lines that return a read error

  function automatic bit canonical(longint unsigned va);
    return (va[63:38] == '0) || (va[63:38] == '1);
  endfunction

  // 0 translated, otherwise the exception cause
  function automatic int translate(longint unsigned va, bit store, output longint unsigned pa);
    longint unsigned vpn;
    pte_t pte;
    pa = 0;
    if (!canonical(va)) return store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
    vpn = va[38:12];
    if (small_pages.exists(vpn)) begin
      pte = small_pages[vpn];
      pa  = (pte.ppn << 12) | (va & 64'hfff);
    end else if (big_pages.exists(vpn >> 9)) begin
      pte = big_pages[vpn>>9];
      pa  = (pte.ppn << 12) | (va & 64'h1f_ffff);
    end else begin
      return store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
    end
    if (pte.access_fault) return store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    if (store ? !pte.writable : !pte.readable)
      return store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
    return 0;
  endfunction

  // MEMORY
  byte unsigned memory[longint unsigned];  // behind the line buffer
  byte unsigned ref_memory[longint unsigned];  // reference

  function automatic byte unsigned initial_byte(longint unsigned pa);
    longint unsigned h;
    h = pa * 64'h9e37_79b9_7f4a_7c15;
    return h[47:40] ^ h[15:8];
  endfunction

  function automatic byte unsigned read_memory(longint unsigned pa);
    return memory.exists(pa) ? memory[pa] : initial_byte(pa);
  endfunction

  function automatic byte unsigned read_ref(longint unsigned pa);
    return ref_memory.exists(pa) ? ref_memory[pa] : initial_byte(pa);
  endfunction

  // PROGRAM
  typedef byte unsigned reg_bytes_t[REGB];

  class insn_c;
    int id;
    bit store;
    int second_delay;  // cycles from micro-op 0 to the offer of micro-op 1
    longint unsigned first_cycle;
    int fields;  // segment fields, one for a plain access
    int regs;  // registers of one field
    int data_regs[$];  // field registers of a segment store, field-major
    reg_bytes_t field_data[$];
    bit fof;
    mop_e mop;
    umop_e umop;
    longint stride;
    int index_eew_log;
    longint unsigned index[];  // byte offset of every element, indexed accesses
    int index_regs[$];
    int eew_log;
    int uops;
    int vl;
    int vstart;
    bit masked;
    longint unsigned base;
    byte unsigned v0[REGB];
    // expected outcome
    bit stopped;
    bit trim;
    int stop_element;
    int stop_field;
    int cause;
    longint unsigned tval;
    // progress
    int issued;
    int committed;
    int mask_reg;
    bit mask_shared;  // v0 register kept by the test, as in a loop
  endclass

  class uop_c;
    insn_c insn;
    int k;
    int rob;
    int pdst;
    int pold;
    int pdata;
    byte unsigned old_data[REGB];
    byte unsigned src_data[REGB];
    byte unsigned expect_data[REGB];
    bit reported;
    bit committed;
    bit done;
    bit checked;
  endclass

  insn_c insns[$];
  int mask_sharing;  // percent of masked instructions that share one v0 register
  int shared_mask_reg;
  byte unsigned shared_v0[REGB];
  int mask_reads;  // v0 beats read by the unit
  uop_c rob_list[$];
  int next_insn;
  int next_uop;
  int rob_next;
  longint unsigned last_progress;

  function automatic int elements_per_reg(insn_c insn);
    return REGB >> insn.eew_log;
  endfunction

  function automatic bit is_indexed(insn_c insn);
    return insn.mop == MOP_INDEX_UNORD || insn.mop == MOP_INDEX_ORD;
  endfunction

  // virtual address of field f of element (segment) e
  function automatic longint unsigned field_address(insn_c insn, int e, int f);
    longint unsigned field_offset;
    field_offset = longint'(f << insn.eew_log);
    case (insn.mop)
      MOP_STRIDE: return insn.base + longint'(e) * insn.stride + field_offset;
      MOP_INDEX_UNORD, MOP_INDEX_ORD: return insn.base + insn.index[e] + field_offset;
      default: return insn.base + longint'((e * insn.fields) << insn.eew_log) + field_offset;
    endcase
  endfunction

  function automatic longint unsigned element_address(insn_c insn, int e);
    return field_address(insn, e, 0);
  endfunction

  // Segments per store micro-op: the largest power of two whose element
  // parts (fields rounded up to a power of two, two parts per element wider
  // than a byte) fit half the store address queue, within one data register
  // and one index register.
  function automatic int store_range(insn_c insn);
    int parts;
    int range;
    if (insn.fields == 1) return elements_per_reg(insn);
    parts = 1;
    while (parts < insn.fields) parts *= 2;
    if (insn.eew_log > 0) parts *= 2;
    range = (STORE_QUEUE / 2) / parts;
    if (range > elements_per_reg(insn)) range = elements_per_reg(insn);
    if (is_indexed(insn) && range > (REGB >> insn.index_eew_log)) range = REGB >> insn.index_eew_log;
    return range;
  endfunction

  function automatic int uop_count(insn_c insn);
    if (insn.store) return insn.regs * elements_per_reg(insn) / store_range(insn);
    return insn.regs * insn.fields;
  endfunction

  // first element after the range of micro-op k
  function automatic int uop_end(insn_c insn, int k);
    if (insn.store) return (k + 1) * store_range(insn);
    return (k % insn.regs + 1) * elements_per_reg(insn);
  endfunction

  // index registers of the instruction, and those of micro-op k
  function automatic int index_reg_count(insn_c insn);
    int bytes;
    bytes = insn.regs * elements_per_reg(insn) << insn.index_eew_log;
    return (bytes + REGB - 1) / REGB;
  endfunction

  function automatic int index_first_reg(insn_c insn, int k);
    return (k * elements_per_reg(insn) << insn.index_eew_log) / REGB;
  endfunction

  function automatic int index_last_reg(insn_c insn, int k);
    return (((k + 1) * elements_per_reg(insn) << insn.index_eew_log) - 1) / REGB;
  endfunction

  function automatic bit element_active(insn_c insn, int e);
    if (e < insn.vstart || e >= insn.vl) return 0;
    if (insn.masked && !insn.v0[e/8][e%8]) return 0;
    return 1;
  endfunction

  // first fault in element order, from the page tables alone
  function automatic void predict(insn_c insn);
    int bytes;
    longint unsigned pa;
    int cause;
    insn.stopped = 0;
    insn.trim = 0;
    bytes = 1 << insn.eew_log;
    for (int e = 0; e < insn.vl && !insn.stopped; e++) begin
      if (!element_active(insn, e)) continue;
      for (int f = 0; f < insn.fields && !insn.stopped; f++) begin
        for (int b = 0; b < bytes; b++) begin
          longint unsigned va;
          va = field_address(insn, e, f) + longint'(b);
          cause = translate(va, insn.store, pa);
          if (cause != 0) begin
            insn.stopped = 1;
            insn.stop_element = e;
            insn.stop_field = f;
            insn.cause = cause;
            insn.tval = va;
            insn.trim = insn.fof && !insn.store && e != 0;
            break;
          end
        end
      end
    end
  endfunction

  // field f of element e is performed
  function automatic bit element_kept(insn_c insn, int e, int f);
    if (!element_active(insn, e)) return 0;
    if (!insn.stopped) return 1;
    return e < insn.stop_element || (e == insn.stop_element && f < insn.stop_field);
  endfunction

  // REGISTER FILE MODEL
  byte unsigned vrf_bytes[PHYS_REGS][REGB];
  bit reg_free[PHYS_REGS];
  bit reg_pending_free[PHYS_REGS];
  bit reg_written[PHYS_REGS];
  int reg_written_at[PHYS_REGS];
  int reg_writer[PHYS_REGS];  // index of the load micro-op that may write it, or -1
  uop_c reg_owner[PHYS_REGS];

  function automatic int free_count();
    int n = 0;
    for (int p = 0; p < PHYS_REGS; p++) if (reg_free[p]) n++;
    return n;
  endfunction

  function automatic int take_reg();
    int choices[$];
    for (int p = 0; p < PHYS_REGS; p++) if (reg_free[p]) choices.push_back(p);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void fill_reg(int p, int delay);
    reg_free[p] = 0;
    reg_written[p] = 0;
    reg_written_at[p] = int'(cycle) + delay;
    reg_owner[p] = null;
    for (int j = 0; j < REGB; j++) vrf_bytes[p][j] = 8'($urandom);
  endfunction

  function automatic void release_reg(int p);
    if (p >= 0) reg_pending_free[p] = 1;
  endfunction

  // DRIVEN SIGNALS
  logic                   n_uop_valid;
  ruop_t                  n_uop;
  logic                   n_rd_ready;
  logic                   n_wr_ready;
  logic  [           1:0] rd_pipe_valid;
  logic  [      DLEN-1:0] rd_pipe_data     [2];
  logic                   n_ld_ready;
  logic                   n_st_ready;
  logic                   n_rsp_valid;
  logic  [LOAD_TAG_W-1:0] n_rsp_tag;
  logic  [ LINE_BITS-1:0] n_rsp_data;
  logic                   n_rsp_error;
  logic                   n_ack_valid;
  logic                   n_drop_pending;
  logic                   n_squash;
  logic  [           1:0] n_commit_mem;
  logic                   n_mmu_req_ready;
  logic                   n_mmu_resp_valid;
  logic  [     PPN_W-1:0] n_mmu_ppn;
  logic  [           1:0] n_mmu_size;
  logic                   n_mmu_readable;
  logic                   n_mmu_writable;
  logic  [           1:0] n_mmu_fault;
  logic                   n_flush_valid;

  // LINE BUFFER MODEL STATE
  typedef struct {
    int tag;
    longint unsigned due;
    logic [LINE_BITS-1:0] data;
    bit error;
  } read_t;

  read_t reads[$];
  bit tag_busy[LOAD_TAGS];
  longint unsigned ack_due[$];

  typedef struct {
    longint unsigned line;
    logic [LINE_BYTES-1:0] strb;
    byte unsigned data[LINE_BYTES];
  } write_t;

  write_t expected_writes[$];

  // STORE WRITE LOG
  // Every line write and every committed strided or indexed store element,
  // in order, for the tests that check how elements are grouped into writes.
  typedef struct {
    longint unsigned line;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0] data;
  } line_write_t;

  typedef struct {
    int insn;
    int element;
    int size;
    longint unsigned pa[8];
    byte unsigned value[8];
  } element_write_t;

  line_write_t write_log[$];
  element_write_t element_log[$];

  // Every committed store byte, in program and element order, per physical
  // address. A write must carry a value at or after the last one matched,
  // so a byte is never written out of element order, while writes that a
  // later element overwrites may be merged away.
  byte unsigned byte_values[longint unsigned][$];
  int byte_matched[longint unsigned];
  int ld_requests;
  int st_writes;
  longint unsigned first_write;
  longint unsigned last_write;
  longint unsigned first_done;
  longint unsigned last_done;
  int registers_done;
  int uop_waits;  // micro-op offered and refused
  int uop_gaps;  // no micro-op offered
  int indexed_requests;
  bit any_indexed;

  function automatic void check_write_byte(longint unsigned pa, byte unsigned value);
    int found;
    if (!byte_values.exists(pa)) begin
      fail($sformatf("write to byte %0h that no committed store covers", pa));
      return;
    end
    found = -1;
    for (int i = byte_matched[pa]; i < byte_values[pa].size(); i++) begin
      if (byte_values[pa][i] == value) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("byte %0h written with %02h, out of element order or never stored", pa, value
           ));
    end else begin
      byte_matched[pa] = found + 1;
    end
  endfunction

  // MMU MODEL STATE
  bit mmu_outstanding;
  longint unsigned mmu_due;
  logic [VPN_W-1:0] mmu_vpn;
  bit mmu_store;
  int tlb_misses;

  // CONTROL STATE
  bit squash_pending;
  int squash_delay;  // cycles from the trapping commit to the squash
  longint unsigned squash_at;
  longint unsigned squash_cycle;
  insn_c trap_insn;
  bit hold_dispatch;  // fault-only-first or trap in progress
  insn_c hold_insn;
  bit uop_presented;
  uop_c presented;

  // SCENARIO COUNTERS
  // Directed tests require their scenario to have happened, read from
  // inside the unit, so a test cannot pass without exercising it.
  int load_waits;
  int store_holds;
  int overflows;
  int tag_ring_full;
  int segment_probes;  // segment translations with no bytes
  int segment_kept_stops;  // stops that keep the field's own element
  int squashes;
  int trims;
  int traps;
  int early_picks;  // entries read out of order
  int shared_lines;  // micro-ops that take their first line from the one before
  int share_releases;  // shared lines whose next reader a squash removed
  int late_claims;  // shared lines claimed after every older entry left the queue
  int first_read_latency;  // latency of the first load request, when set
  int done_order[$];  // instruction x 8 + micro-op, in the order of done
  longint unsigned last_write_cycle[PHYS_REGS];
  longint unsigned done_write_cycle[$];  // last register write of each done

  // write-back record per destination, printed when a load mismatches
  longint unsigned wb_tag_line[PHYS_REGS][4];
  int wb_lines[PHYS_REGS];
  int wb_offset[PHYS_REGS];
  longint unsigned tag_line_sent[LOAD_TAGS];

  function automatic void record_writeback();
    if (dut.u_ldq.w_finish) begin
      int idx, p;
      idx = dut.u_ldq.w_idx;
      p = dut.u_ldq.pdst[idx];
      wb_lines[p] = dut.u_ldq.lines[idx];
      wb_offset[p] = dut.u_ldq.offset[idx];
      for (int k = 0; k < 3; k++) begin
        int t;
        t = (dut.u_ldq.first_tag[idx] + k) % LOAD_TAGS;
        wb_tag_line[p][k] = tag_line_sent[t] | (longint'(t) << 56) | (longint'(dut.u_ldq.slot_line[t]) << 52);
      end
    end
  endfunction

  function automatic void count_scenarios();
    record_writeback();
    if (dut.u_agen.mask_rd_valid && dut.u_agen.mask_rd_ready) mask_reads++;
    if (dut.u_ldreq.requested[dut.u_ldreq.send_tag] && dut.u_ldreq.wait_valid[dut.u_ldreq.send_tag]
        && dut.u_ldreq.store_outstanding && dut.u_ldreq.send_ptr != dut.u_ldreq.tail) begin
      load_waits++;
    end
    if (dut.u_stq.s_valid && dut.u_stq.s_entry_valid && !dut.u_stq.s_order_ok
        && dut.u_stq.s_line_strb != '0) begin
      store_holds++;
    end
    if (dut.u_stq.push && !dut.u_stq.push_match && !dut.u_stq.push_free) overflows++;
    if (dut.u_ldreq.tags_free == 0) tag_ring_full++;
    if (dut.u_agen.probe_pass) segment_probes++;
    if (dut.u_ldq.o_pick && !dut.u_ldq.o_valid) early_picks++;
    if (dut.u_ldq.share_claim) shared_lines++;
    if (dut.u_ldq.share_release) share_releases++;
    if (dut.u_ldq.share_claim && dut.u_ldq.head == dut.u_ldq.tail) late_claims++;
    if (dut.u_agen.completing && dut.u_agen.finish_fault && dut.u_agen.g_fault_after) begin
      segment_kept_stops++;
    end
  endfunction

  // STEP: sample at the falling edge, decide the next drive
  task automatic step();
    bit rd_fire, wr_fire, ld_fire, st_fire, uop_fire, req_fire;
    cycle++;
    count_scenarios();

    uop_fire = mem_uop.valid && mem_uop.ready;
    if (mem_uop.valid && !mem_uop.ready) uop_waits++;
    if (!mem_uop.valid && next_insn < insns.size()) uop_gaps++;
    rd_fire = vrf.rd_valid && vrf.rd_ready;
    wr_fire = vrf.wr_valid && vrf.wr_ready;
    ld_fire = lbuf.ld_valid && lbuf.ld_ready;
    st_fire = lbuf.st_valid && lbuf.st_ready;
    req_fire = mmu_req_valid && mmu_req_ready;

    // register file
    rd_pipe_valid[1] = rd_pipe_valid[0];
    rd_pipe_data[1] = rd_pipe_data[0];
    rd_pipe_valid[0] = rd_fire;
    if (rd_fire) begin
      int p;
      p = vrf.rd_preg;
      if (reg_free[p]) fail($sformatf("read of free register %0d", p));
      if (!mem_uop.written[p]) fail($sformatf("read of unwritten register %0d", p));
      for (int l = 0; l < LANES; l++) begin
        for (int i = 0; i < 8; i++) begin
          rd_pipe_data[0][64*l+8*i+:8] = vrf_bytes[p][16*l+8*vrf.rd_beat+i];
        end
      end
    end
    if (wr_fire) begin
      int p;
      p = vrf.wr_preg;
      if (reg_writer[p] < 0) fail($sformatf("write to register %0d that no load owns", p));
      for (int l = 0; l < LANES; l++) begin
        for (int i = 0; i < 8; i++) begin
          if (vrf.wr_strb[8*l+i]) vrf_bytes[p][16*l+8*vrf.wr_beat+i] = vrf.wr_data[64*l+8*i+:8];
        end
      end
      last_write_cycle[p] = cycle;
    end
    if (vrf.done_valid) begin
      record_done_order(vrf.done_preg);
      handle_done(vrf.done_preg);
      if (registers_done == 0) first_done = cycle;
      last_done = cycle;
      registers_done++;
    end

    // line buffer reads
    if (ld_fire) begin
      read_t r;
      longint unsigned line;
      line = lbuf.ld_line;
      if (tag_busy[lbuf.ld_tag])
        fail($sformatf("load tag %0d reused before its response", lbuf.ld_tag));
      if (lbuf.ld_indexed && !any_indexed) fail("request marked indexed with no indexed load");
      ld_requests++;
      if (lbuf.ld_indexed) indexed_requests++;
      tag_busy[lbuf.ld_tag] = 1;
      tag_line_sent[lbuf.ld_tag] = line;
      r.tag = lbuf.ld_tag;
      r.due = cycle + longint'($urandom_range(max_latency, min_latency));
      if (first_read_latency > 0 && ld_requests == 1) r.due = cycle + longint'(first_read_latency);
      r.error = bad_lines.exists(line);
      for (int b = 0; b < LINE_BYTES; b++) begin
        r.data[8*b+:8] = r.error ? 8'($urandom) : read_memory(line * LINE_BYTES + longint'(b));
      end
      reads.push_back(r);
    end
    n_rsp_valid = 1'b0;
    begin
      int ready_reads[$];
      foreach (reads[i]) if (reads[i].due <= cycle) ready_reads.push_back(i);
      if (ready_reads.size() > 0) begin
        int pick;
        pick = ready_reads[$urandom_range(ready_reads.size()-1)];
        n_rsp_valid = 1'b1;
        n_rsp_tag = LOAD_TAG_W'(reads[pick].tag);
        n_rsp_data = reads[pick].data;
        n_rsp_error = reads[pick].error;
        tag_busy[reads[pick].tag] = 0;
        reads.delete(pick);
      end
    end

    // line buffer writes
    if (st_fire) begin
      write_t w;
      longint unsigned line;
      logic element_write;
      line = lbuf.st_line;
      if (st_writes == 0) first_write = cycle;
      last_write = cycle;
      st_writes++;
      write_log.push_back('{line: line, strb: lbuf.st_strb, data: lbuf.st_data});
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (lbuf.st_strb[b])
          check_write_byte(line * LINE_BYTES + longint'(b), lbuf.st_data[8*b+:8]);
      end
      // strided, indexed and segment writes are checked byte by byte alone
      element_write = dut.u_stq.out_valid || dut.u_stq.sq_rd_data.element;
      if (!element_write && expected_writes.size() == 0) begin
        fail($sformatf("store write to line %0h not expected", line));
      end else if (!element_write) begin
        w = expected_writes.pop_front();
        if (w.line != line || w.strb != lbuf.st_strb) begin
          fail($sformatf(
               "store write line %0h strobes %0h, expected line %0h strobes %0h",
               line,
               lbuf.st_strb,
               w.line,
               w.strb
               ));
        end
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (w.strb[b] && lbuf.st_data[8*b+:8] != w.data[b]) begin
            fail($sformatf("store data byte %0d of line %0h", b, line));
            break;
          end
        end
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (lbuf.st_strb[b]) memory[line*LINE_BYTES+longint'(b)] = lbuf.st_data[8*b+:8];
      end
      ack_due.push_back(cycle + longint'($urandom_range(max_latency, min_latency)));
    end
    n_ack_valid = 1'b0;
    if (ack_due.size() > 0 && ack_due[0] <= cycle) begin
      n_ack_valid = 1'b1;
      void'(ack_due.pop_front());
    end

    // line buffer drops, in short runs
    if (n_drop_pending) n_drop_pending = ($urandom_range(99) < 70);
    else n_drop_pending = ($urandom_range(99) < 3);

    if (expected_writes.size() > 0 && !status_stores_pending) begin
      fail("stores pending but status_stores_pending is low");
    end

    // mmu
    n_mmu_resp_valid = 1'b0;
    if (req_fire) begin
      if (mmu_outstanding) fail("second MMU request while one is outstanding");
      mmu_outstanding = 1;
      mmu_due = cycle + longint'($urandom_range(8, 1));
      mmu_vpn = mmu_req_vpn;
      mmu_store = mmu_req_store;
      tlb_misses++;
    end else if (mmu_outstanding && mmu_due <= cycle) begin
      longint unsigned vpn;
      mmu_outstanding = 0;
      n_mmu_resp_valid = 1'b1;
      vpn = mmu_vpn;
      n_mmu_fault = MMU_OK;
      n_mmu_readable = 1'b0;
      n_mmu_writable = 1'b0;
      n_mmu_ppn = '0;
      n_mmu_size = PAGE_4K;
      if (small_pages.exists(vpn)) begin
        if (mmu_store && small_pages[vpn].writable) small_pages[vpn].dirty = 1;
        n_mmu_ppn = PPN_W'(small_pages[vpn].ppn);
        n_mmu_readable = small_pages[vpn].readable;
        n_mmu_writable = small_pages[vpn].writable && small_pages[vpn].dirty;
        if (small_pages[vpn].access_fault) n_mmu_fault = MMU_ACCESS_FAULT;
      end else if (big_pages.exists(vpn >> 9)) begin
        if (mmu_store && big_pages[vpn>>9].writable) big_pages[vpn>>9].dirty = 1;
        n_mmu_size = PAGE_2M;
        n_mmu_ppn = PPN_W'(big_pages[vpn>>9].ppn);
        n_mmu_readable = big_pages[vpn>>9].readable;
        n_mmu_writable = big_pages[vpn>>9].writable && big_pages[vpn>>9].dirty;
        if (big_pages[vpn>>9].access_fault) n_mmu_fault = MMU_ACCESS_FAULT;
      end else begin
        n_mmu_fault = MMU_PAGE_FAULT;
      end
    end
    if (mmu_flush_valid && mmu_flush_ready) begin
      if (mmu_outstanding || mmu_req_valid) fail("flush accepted during a translation");
      n_flush_valid = 1'b0;
    end else if (!mmu_flush_valid && $urandom_range(999) < flush_percent) begin
      n_flush_valid = 1'b1;
    end

    // reports
    if (mem_done.valid) handle_report(mem_done.done);

    // commit and squash
    n_squash = 1'b0;
    n_commit_mem = '0;
    if (squash_pending) begin
      if (cycle >= squash_at) begin
        do_squash();
        n_squash = 1'b1;
        squash_pending = 0;
      end
    end else begin
      commit_some();
    end

    // micro-op dispatch
    if (uop_fire) begin
      uop_presented = 0;
      last_progress = cycle;
    end
    if (!uop_presented && !n_squash && !squash_pending) present_next();
    n_uop_valid = uop_presented;

    // registers that became readable, and releases
    for (int p = 0; p < PHYS_REGS; p++) begin
      if (!reg_free[p] && !reg_written[p] && reg_writer[p] < 0 && int'(cycle) >= reg_written_at[p]) begin
        reg_written[p] = 1;
      end
      if (reg_pending_free[p] && !preg.vlsu_busy[p]) begin
        reg_pending_free[p] = 0;
        reg_free[p] = 1;
        reg_written[p] = 0;
        reg_writer[p] = -1;
        for (int j = 0; j < REGB; j++) vrf_bytes[p][j] = 8'($urandom);
      end
    end

    // ready and backpressure
    n_rd_ready = ($urandom_range(99) < ready_percent);
    n_wr_ready = ($urandom_range(99) < ready_percent);
    n_ld_ready = ($urandom_range(99) < ready_percent) && (cycle >= longint'(ld_block_cycles));
    n_st_ready = ($urandom_range(99) < ready_percent) && (cycle >= longint'(st_block_cycles));
    n_mmu_req_ready = ($urandom_range(99) < 70);
  endtask

  task automatic drive();
    mem_uop.valid = n_uop_valid;
    mem_uop.ruop  = n_uop;
    for (int p = 0; p < PHYS_REGS; p++) mem_uop.written[p] = reg_written[p];
    vrf.rd_ready = n_rd_ready;
    vrf.wr_ready = n_wr_ready;
    vrf.rd_data_valid = rd_pipe_valid[1];
    vrf.rd_data = rd_pipe_data[1];
    lbuf.ld_ready = n_ld_ready;
    lbuf.st_ready = n_st_ready;
    lbuf.rsp_valid = n_rsp_valid;
    lbuf.rsp_tag = n_rsp_tag;
    lbuf.rsp_data = n_rsp_data;
    lbuf.rsp_error = n_rsp_error;
    lbuf.ack_valid = n_ack_valid;
    lbuf.ack_error = 1'b0;
    lbuf.drop_pending = n_drop_pending;
    ctrl.squash = n_squash;
    ctrl.commit_mem = n_commit_mem;
    ctrl.commit_valid = '0;
    mmu_req_ready = n_mmu_req_ready;
    mmu_resp_valid = n_mmu_resp_valid;
    mmu_resp_ppn = n_mmu_ppn;
    mmu_resp_size = n_mmu_size;
    mmu_resp_readable = n_mmu_readable;
    mmu_resp_writable = n_mmu_writable;
    mmu_resp_fault = n_mmu_fault;
    mmu_flush_valid = n_flush_valid;
  endtask

  // DISPATCH
  function automatic void present_next();
    insn_c insn;
    uop_c u;
    int need;
    if (next_insn >= insns.size()) return;
    if (rob_list.size() >= ROB_ENTRIES) return;
    insn = insns[next_insn];
    if (hold_dispatch && insn != hold_insn) return;
    if (next_uop == 1 && cycle < insn.first_cycle + longint'(insn.second_delay)) return;
    need = insn.store ? 1 : 2;
    if (next_uop == 0 && insn.masked) need++;
    if (next_uop == 0 && is_indexed(insn)) need += index_reg_count(insn);
    if (next_uop == 0 && insn.store && insn.fields > 1) need += insn.fields * insn.regs;
    if (free_count() < need) return;

    if (next_uop == 0) begin
      insn.first_cycle = cycle;
      insn.issued = 0;
      insn.committed = 0;
      insn.mask_reg = -1;
      insn.mask_shared = insn.masked && $urandom_range(99) < mask_sharing;
      if (insn.mask_shared) begin
        if (shared_mask_reg < 0) begin
          shared_mask_reg = take_reg();
          fill_reg(shared_mask_reg, $urandom_range(6));
          for (int j = 0; j < REGB; j++) vrf_bytes[shared_mask_reg][j] = shared_v0[j];
        end
        insn.mask_reg = shared_mask_reg;
        for (int j = 0; j < REGB; j++) insn.v0[j] = shared_v0[j];
      end
      predict(insn);
      if (insn.masked && !insn.mask_shared) begin
        insn.mask_reg = take_reg();
        fill_reg(insn.mask_reg, $urandom_range(6));
        for (int j = 0; j < REGB; j++) vrf_bytes[insn.mask_reg][j] = insn.v0[j];
      end
      insn.index_regs.delete();
      if (is_indexed(insn)) begin
        int ib;
        ib = 1 << insn.index_eew_log;
        for (int r = 0; r < index_reg_count(insn); r++) begin
          int p;
          p = take_reg();
          fill_reg(p, $urandom_range(8));
          insn.index_regs.push_back(p);
        end
        for (int e = 0; e < insn.regs * elements_per_reg(insn); e++) begin
          for (int b = 0; b < ib; b++) begin
            int position;
            position = e * ib + b;
            vrf_bytes[insn.index_regs[position/REGB]][position%REGB] = insn.index[e][8*b+:8];
          end
        end
      end
      if (insn.fof) begin
        hold_dispatch = 1;
        hold_insn = insn;
      end
      insn.data_regs.delete();
      insn.field_data.delete();
      if (insn.store && insn.fields > 1) begin
        for (int r = 0; r < insn.fields * insn.regs; r++) begin
          int p;
          reg_bytes_t image;
          p = take_reg();
          fill_reg(p, $urandom_range(10));
          for (int j = 0; j < REGB; j++) image[j] = vrf_bytes[p][j];
          insn.data_regs.push_back(p);
          insn.field_data.push_back(image);
        end
      end
    end

    u = new();
    u.insn = insn;
    u.k = next_uop;
    u.rob = rob_next;
    u.pdst = -1;
    u.pold = -1;
    u.pdata = -1;
    if (insn.store && insn.fields > 1) begin
      u.pdata = -1;
    end else if (insn.store) begin
      u.pdata = take_reg();
      fill_reg(u.pdata, $urandom_range(10));
      for (int j = 0; j < REGB; j++) u.src_data[j] = vrf_bytes[u.pdata][j];
    end else begin
      u.pold = take_reg();
      fill_reg(u.pold, $urandom_range(10));
      for (int j = 0; j < REGB; j++) u.old_data[j] = vrf_bytes[u.pold][j];
      u.pdst = take_reg();
      fill_reg(u.pdst, 0);
      reg_writer[u.pdst] = 1;
      reg_owner[u.pdst]  = u;
    end
    rob_list.push_back(u);
    rob_next = (rob_next + 1) % ROB_ENTRIES;

    n_uop = '0;
    n_uop.uop.op = insn.store ? OP_STORE : OP_LOAD;
    n_uop.uop.unit = UNIT_MEM;
    n_uop.uop.first = (next_uop == 0);
    n_uop.uop.last = (next_uop == insn.uops - 1);
    n_uop.uop.index = UOP_IDX_W'(next_uop);
    n_uop.uop.dst_valid = !insn.store;
    n_uop.uop.src3_valid = insn.store && insn.fields == 1;
    n_uop.uop.fields = 3'(insn.fields - 1);
    n_uop.uop.old_valid = !insn.store;
    n_uop.uop.mask_valid = insn.masked;
    n_uop.uop.sew = sew_e'(insn.eew_log);
    n_uop.uop.dst_eew = sew_e'(insn.eew_log);
    n_uop.uop.lmul = insn.regs == 8 ? LMUL_8 : insn.regs == 4 ? LMUL_4 : insn.regs == 2 ? LMUL_2 : LMUL_1;
    n_uop.uop.vl = VL_W'(insn.vl);
    n_uop.uop.vstart = VL_W'(insn.vstart);
    n_uop.uop.elem_base = VL_W'(next_uop * elements_per_reg(insn));
    if (insn.fields > 1 && !insn.store) begin
      n_uop.uop.field = 3'(next_uop / insn.regs);
      n_uop.uop.elem_base = VL_W'((next_uop % insn.regs) * elements_per_reg(insn));
    end
    n_uop.uop.scalar = insn.base;
    n_uop.uop.scalar2 = insn.stride;
    n_uop.uop.store = insn.store;
    n_uop.uop.mop = insn.mop;
    n_uop.uop.src_eew = sew_e'(insn.index_eew_log);
    if (insn.fields > 1 && insn.store) begin
      int range;
      int position;
      range = store_range(insn);
      position = next_uop * range / elements_per_reg(insn);
      n_uop.uop.elem_base = VL_W'(next_uop * range);
      if (insn.vl > (next_uop + 1) * range) n_uop.uop.vl = VL_W'((next_uop + 1) * range);
      n_uop.uop.group_valid = 1'b1;
      n_uop.uop.group_count = (UOP_IDX_W + 1)'((insn.fields - 1) * insn.regs + 1);
      for (int r = 0; r < (insn.fields - 1) * insn.regs + 1; r++) begin
        n_uop.pgroup_valid[r] = 1'b1;
        n_uop.pgroup[r] = PREG_W'(insn.data_regs[position+r]);
      end
      if (is_indexed(insn)) begin
        n_uop.uop.src1_valid = 1'b1;
        n_uop.psrc1 = PREG_W'(insn.index_regs[(next_uop * range << insn.index_eew_log) / REGB]);
      end
    end else if (is_indexed(insn)) begin
      int first;
      first = index_first_reg(insn, next_uop % insn.regs);
      n_uop.uop.src1_valid = 1'b1;
      n_uop.uop.group_valid = 1'b1;
      n_uop.uop.group_count = (UOP_IDX_W + 1)'(index_last_reg(insn, next_uop % insn.regs) - first + 1);
      for (int r = 0; r <= index_last_reg(insn, next_uop % insn.regs) - first; r++) begin
        n_uop.pgroup_valid[r] = 1'b1;
        n_uop.pgroup[r] = PREG_W'(insn.index_regs[first+r]);
      end
    end
    n_uop.uop.umop = insn.fof ? UMOP_FOF : insn.umop;
    n_uop.pdst = PREG_W'(u.pdst < 0 ? 0 : u.pdst);
    n_uop.pold = PREG_W'(u.pold < 0 ? 0 : u.pold);
    n_uop.psrc3 = PREG_W'(u.pdata < 0 ? 0 : u.pdata);
    n_uop.pmask = PREG_W'(insn.mask_reg < 0 ? 0 : insn.mask_reg);
    n_uop.rob_idx = ROB_IDX_W'(u.rob);
    uop_presented = 1;
    presented = u;

    insn.issued++;
    next_uop++;
    if (next_uop == insn.uops) begin
      next_uop = 0;
      next_insn++;
    end
  endfunction

  // REPORTS FROM THE UNIT
  function automatic void handle_report(mem_done_t d);
    uop_c last;
    insn_c insn;
    int first_k;
    int count;
    last = null;
    foreach (rob_list[i]) if (rob_list[i].rob == int'(d.rob_idx)) last = rob_list[i];
    if (last == null) begin
      // the unit may report a micro-op in the cycle the squash reaches it
      if (cycle != squash_cycle + 1)
        fail($sformatf("report for unknown reorder-buffer entry %0d", d.rob_idx));
      return;
    end
    insn = last.insn;
    count = int'(d.count);
    first_k = last.k - count + 1;
    if (!insn.store && (last.k != insn.uops - 1 || count != insn.uops)) begin
      fail($sformatf(
           "load report covers %0d micro-ops ending at %0d of %0d", count, last.k, insn.uops));
    end
    if (insn.store && count != 1) fail("store report covers more than one micro-op");
    begin
      bit expect_stop;
      expect_stop = insn.stopped && (insn.store ? (insn.stop_element < uop_end(insn, last.k)) : 1);
      if (insn.stopped && insn.trim) begin
        if (!d.trim || d.fault || int'(d.vstart) != insn.stop_element) begin
          fail($sformatf(
               "fault-only-first trim expected at %0d, got trim %0b fault %0b vstart %0d",
               insn.stop_element,
               d.trim,
               d.fault,
               d.vstart
               ));
        end
      end else if (expect_stop) begin
        if (!d.fault || d.trim || int'(d.vstart) != insn.stop_element || int'(d.cause) != insn.cause
            || d.tval != insn.tval) begin
          fail($sformatf(
               "insn %0d micro-op %0d: fault expected element %0d cause %0d tval %0h, got fault %0b element %0d cause %0d tval %0h",
               insn.id,
               last.k,
               insn.stop_element,
               insn.cause,
               insn.tval,
               d.fault,
               d.vstart,
               d.cause,
               d.tval
               ));
        end
      end else if (d.fault || d.trim) begin
        fail($sformatf(
             "insn %0d micro-op %0d: unexpected fault at element %0d cause %0d tval %0h", insn.id,
             last.k, d.vstart, d.cause, d.tval));
      end
    end
    foreach (rob_list[i]) begin
      if (rob_list[i].insn == insn && rob_list[i].k >= first_k && rob_list[i].k <= last.k) begin
        if (rob_list[i].reported) fail("micro-op reported twice");
        rob_list[i].reported = 1;
      end
    end
    last_progress = cycle;
  endfunction

  function automatic void record_done_order(int p);
    if (reg_owner[p] == null || reg_writer[p] < 0) return;
    done_order.push_back(reg_owner[p].insn.id * 8 + reg_owner[p].k);
    done_write_cycle.push_back(last_write_cycle[p]);
  endfunction

  function automatic void handle_done(int p);
    uop_c u;
    u = reg_owner[p];
    if (u == null || reg_writer[p] < 0) begin
      // a load that finishes as the squash reaches the unit may still report done
      if (cycle > squash_cycle + 2) begin
        fail($sformatf(
             "done for register %0d with no live load (last squash at %0d, free %0b pending %0b, w_idx %0d squashed %0b)",
             p,
             squash_cycle,
             reg_free[p],
             reg_pending_free[p],
             dut.u_ldq.w_idx,
             dut.u_ldq.squashed[dut.u_ldq.w_idx]
             ));
      end
      return;
    end
    if (u.done) fail($sformatf("second done for register %0d", p));
    u.done = 1;
    check_load(u);
  endfunction

  // COMMIT
  function automatic void commit_some();
    int budget;
    int n;
    budget = commit_full ? commit_max : $urandom_range(commit_max);
    n = 0;
    while (n < budget && rob_list.size() > 0) begin
      uop_c u;
      u = rob_list[0];
      // A store micro-op commits as soon as its own range has translated,
      // while later micro-ops of the instruction may still wait to enter.
      if (!u.reported || (!u.insn.store && u.insn.issued != u.insn.uops)) break;
      execute(u);
      u.committed = 1;
      u.insn.committed++;
      void'(rob_list.pop_front());
      n++;
      if (u.insn.store) release_reg(u.pdata);
      else release_reg(u.pold);
      check_load(u);
      if (u.insn.committed == u.insn.uops) begin
        if (!u.insn.mask_shared) release_reg(u.insn.mask_reg);
        foreach (u.insn.index_regs[r]) release_reg(u.insn.index_regs[r]);
        foreach (u.insn.data_regs[r]) release_reg(u.insn.data_regs[r]);
        if (u.insn.stopped && u.insn.trim) trims++;
        if (u.insn.stopped && !u.insn.trim) begin
          traps++;
          squash_pending = 1;
          squash_at = cycle + longint'(squash_delay);
          trap_insn = u.insn;
          break;
        end
        if (hold_dispatch && hold_insn == u.insn) hold_dispatch = 0;
      end
    end
    n_commit_mem = 2'(n);
    if (n > 0) last_progress = cycle;
  endfunction

  // element-wise reference of one micro-op at its commit
  function automatic void execute(uop_c u);
    insn_c insn;
    int bytes;
    int per_reg;
    int limit;
    element_write_t element_record;
    insn = u.insn;
    bytes = 1 << insn.eew_log;
    per_reg = elements_per_reg(insn);
    limit = insn.stopped ? insn.stop_element : insn.vl;
    if (!insn.store) begin
      for (int j = 0; j < REGB; j++) begin
        int e;
        int f;
        longint unsigned pa;
        e = (u.k % insn.regs) * per_reg + j / bytes;
        f = u.k / insn.regs;
        if (e < insn.vl && element_kept(insn, e, f)) begin
          void'(translate(field_address(insn, e, f) + longint'(j % bytes), 0, pa));
          u.expect_data[j] = bad_lines.exists(pa / LINE_BYTES) ? 8'h00 : read_ref(pa);
        end else begin
          u.expect_data[j] = u.old_data[j];
        end
      end
    end else if (insn.fields > 1) begin
      for (int e = uop_end(insn, u.k) - store_range(insn); e < uop_end(insn, u.k) && e < insn.vl; e++) begin
        for (int f = 0; f < insn.fields; f++) begin
          if (!element_kept(insn, e, f)) continue;
          for (int b = 0; b < bytes; b++) begin
            longint unsigned pa;
            byte unsigned value;
            void'(translate(field_address(insn, e, f) + longint'(b), 1, pa));
            value = insn.field_data[f*insn.regs+e/per_reg][(e%per_reg)*bytes+b];
            ref_memory[pa] = value;
            byte_values[pa].push_back(value);
          end
        end
      end
    end else if (insn.mop != MOP_UNIT) begin
      for (int e = u.k * per_reg; e < (u.k + 1) * per_reg; e++) begin
        if (!(e < limit && element_active(insn, e))) continue;
        for (int b = 0; b < bytes; b++) begin
          longint unsigned pa;
          byte unsigned value;
          void'(translate(element_address(insn, e) + longint'(b), 1, pa));
          value = u.src_data[(e-u.k*per_reg)*bytes+b];
          ref_memory[pa] = value;
          byte_values[pa].push_back(value);
          element_record.pa[b] = pa;
          element_record.value[b] = value;
        end
        element_record.insn = insn.id;
        element_record.element = e;
        element_record.size = bytes;
        element_log.push_back(element_record);
      end
    end else begin
      write_t w;
      bit open;
      longint unsigned va_line;
      open = 0;
      for (int j = 0; j < REGB; j++) begin
        int e;
        longint unsigned va;
        longint unsigned pa;
        e  = u.k * per_reg + j / bytes;
        va = insn.base + longint'(u.k * REGB + j);
        if (!(e < limit && element_active(insn, e))) continue;
        void'(translate(va, 1, pa));
        ref_memory[pa] = u.src_data[j];
        byte_values[pa].push_back(u.src_data[j]);
        if (open && (va / LINE_BYTES) != va_line) begin
          expected_writes.push_back(w);
          open = 0;
        end
        if (!open) begin
          open = 1;
          va_line = va / LINE_BYTES;
          w.line = pa / LINE_BYTES;
          w.strb = '0;
        end
        w.strb[pa%LINE_BYTES] = 1'b1;
        w.data[pa%LINE_BYTES] = u.src_data[j];
      end
      if (open) expected_writes.push_back(w);
    end
  endfunction

  function automatic void check_load(uop_c u);
    if (u.insn.store || !u.done || !u.committed || u.checked) return;
    u.checked = 1;
    for (int j = 0; j < REGB; j++) begin
      if (vrf_bytes[u.pdst][j] != u.expect_data[j]) begin
        string bad;
        bad = "";
        for (int i = 0; i < REGB; i++) begin
          bad = {
            bad,
            (vrf_bytes[u.pdst][i] == u.expect_data[i]) ? "." :
                      (vrf_bytes[u.pdst][i] == u.old_data[i]) ? "o" : "x"
          };
        end
        fail($sformatf(
             "load %0d micro-op %0d byte %0d is %02h, expected %02h (eew %0d vl %0d vstart %0d masked %0b base %0h) %s",
             u.insn.id,
             u.k,
             j,
             vrf_bytes[u.pdst][j],
             u.expect_data[j],
             8 << u.insn.eew_log,
             u.insn.vl,
             u.insn.vstart,
             u.insn.masked,
             u.insn.base,
             bad
             ));
        begin
          longint unsigned pa;
          void'(translate(u.insn.base + longint'(u.k * REGB), 0, pa));
          $display("  wb lines %0d offset %0d tags %h %h %h, expected first line %h",
                   wb_lines[u.pdst], wb_offset[u.pdst], wb_tag_line[u.pdst][0],
                   wb_tag_line[u.pdst][1], wb_tag_line[u.pdst][2], pa / 64);
        end
        break;
      end
    end
    reg_owner[u.pdst]  = null;
    reg_writer[u.pdst] = -1;
    release_reg(u.pdst);
  endfunction

  // SQUASH
  // Everything younger than the trapping instruction is dropped and
  // dispatched again, as software would after handling the trap.
  function automatic void do_squash();
    int resume;
    squash_cycle = cycle;
    if (rob_list.size() > 0 || uop_presented) squashes++;
    foreach (rob_list[i]) begin
      uop_c u;
      u = rob_list[i];
      if (u.insn.store) release_reg(u.pdata);
      else begin
        // in-flight data of a squashed load may still land, so the register
        // stays writable until it is freed
        release_reg(u.pold);
        reg_owner[u.pdst] = null;
        release_reg(u.pdst);
      end
      if (u.k == 0) begin
        if (!u.insn.mask_shared) release_reg(u.insn.mask_reg);
        foreach (u.insn.index_regs[r]) release_reg(u.insn.index_regs[r]);
        foreach (u.insn.data_regs[r]) release_reg(u.insn.data_regs[r]);
      end
    end
    rob_list.delete();
    uop_presented = 0;
    resume = 0;
    foreach (insns[i]) if (insns[i] == trap_insn) resume = i + 1;
    next_insn = resume;
    next_uop = 0;
    hold_dispatch = 0;
  endfunction

  // TEST SETUP
  function automatic void reset_model();
    insns.delete();
    rob_list.delete();
    reads.delete();
    ack_due.delete();
    expected_writes.delete();
    write_log.delete();
    element_log.delete();
    small_pages.delete();
    big_pages.delete();
    bad_lines.delete();
    memory.delete();
    ref_memory.delete();
    byte_values.delete();
    byte_matched.delete();
    mask_sharing = 0;
    shared_mask_reg = -1;
    mask_reads = 0;
    for (int j = 0; j < REGB; j++) shared_v0[j] = 8'($urandom);
    ld_requests = 0;
    st_writes = 0;
    early_picks = 0;
    shared_lines = 0;
    share_releases = 0;
    late_claims = 0;
    first_read_latency = 0;
    done_order.delete();
    done_write_cycle.delete();
    registers_done = 0;
    uop_waits = 0;
    uop_gaps = 0;
    indexed_requests = 0;
    any_indexed = 0;
    for (int p = 0; p < PHYS_REGS; p++) begin
      reg_free[p] = 1;
      reg_pending_free[p] = 0;
      reg_written[p] = 0;
      reg_writer[p] = -1;
      reg_owner[p] = null;
    end
    for (int t = 0; t < LOAD_TAGS; t++) tag_busy[t] = 0;
    next_insn = 0;
    next_uop = 0;
    rob_next = 0;
    squash_pending = 0;
    squash_delay = 0;
    hold_dispatch = 0;
    uop_presented = 0;
    mmu_outstanding = 0;
    rd_pipe_valid = '0;
    n_uop_valid = 0;
    n_rsp_valid = 0;
    n_ack_valid = 0;
    n_drop_pending = 0;
    n_squash = 0;
    n_commit_mem = 0;
    n_mmu_resp_valid = 0;
    n_flush_valid = 0;
    n_rd_ready = 0;
    n_wr_ready = 0;
    n_ld_ready = 0;
    n_st_ready = 0;
    n_mmu_req_ready = 0;
    n_uop = '0;
    n_rsp_tag = '0;
    n_rsp_data = '0;
    n_rsp_error = 0;
    n_mmu_ppn = '0;
    n_mmu_size = '0;
    n_mmu_readable = 0;
    n_mmu_writable = 0;
    n_mmu_fault = '0;
    ready_percent = 80;
    st_block_cycles = 0;
    ld_block_cycles = 0;
    max_latency = 20;
    min_latency = 1;
    commit_max = 2;
    commit_full = 0;
    error_percent = 0;
    flush_percent = 2;
    errors = 0;
    tlb_misses = 0;
    load_waits = 0;
    store_holds = 0;
    overflows = 0;
    tag_ring_full = 0;
    segment_probes = 0;
    segment_kept_stops = 0;
    squashes = 0;
    trims = 0;
    traps = 0;
  endfunction

  // map every page readable and writable, dirty unless asked
  function automatic void map_pages(int fault_pages);
    for (int p = 0; p < SMALL_PAGES; p++) begin
      pte_t pte;
      pte.ppn = 64'h8_0000 + longint'(p * 7 + 3);
      pte.readable = 1;
      pte.writable = 1;
      pte.dirty = ($urandom_range(3) != 0);
      pte.access_fault = 0;
      small_pages[(SMALL_BASE>>12)+longint'(p)] = pte;
    end
    for (int p = 0; p < BIG_PAGES; p++) begin
      pte_t pte;
      pte.ppn = 64'h40_0000 + longint'(p * 512);
      pte.readable = 1;
      pte.writable = 1;
      pte.dirty = 1;
      pte.access_fault = 0;
      big_pages[(BIG_BASE>>21)+longint'(p)] = pte;
    end
    for (int f = 0; f < fault_pages; f++) begin
      longint unsigned vpn;
      vpn = (SMALL_BASE >> 12) + longint'($urandom_range(SMALL_PAGES - 1));
      case ($urandom_range(
          3
      ))
        0: small_pages.delete(vpn);
        1: small_pages[vpn].access_fault = 1;
        2: small_pages[vpn].readable = 0;
        default: small_pages[vpn].writable = 0;
      endcase
    end
  endfunction

  function automatic insn_c make_insn(bit store, int eew_log, int uops, int vl, int vstart,
                                      bit masked, longint unsigned base, bit fof);
    insn_c insn;
    insn = new();
    insn.id = insns.size();
    insn.store = store;
    insn.eew_log = eew_log;
    insn.uops = uops;
    insn.regs = uops;
    insn.fields = 1;
    insn.vl = vl;
    insn.vstart = vstart;
    insn.masked = masked;
    insn.base = base;
    insn.fof = fof && !store;
    insn.mop = MOP_UNIT;
    insn.umop = UMOP_NORMAL;
    insn.stride = 0;
    insn.index_eew_log = 0;
    for (int j = 0; j < REGB; j++) insn.v0[j] = masked ? 8'($urandom) : 8'hff;
    insns.push_back(insn);
    return insn;
  endfunction

  function automatic insn_c make_strided(bit store, int eew_log, int uops, int vl, bit masked,
                                         longint unsigned base, longint stride);
    insn_c insn;
    insn = make_insn(store, eew_log, uops, vl, 0, masked, base, 0);
    insn.mop = MOP_STRIDE;
    insn.stride = stride;
    return insn;
  endfunction

  // indices are byte offsets from the base, truncated to the index EEW
  function automatic insn_c make_indexed(bit store, bit ordered, int eew_log, int index_eew_log,
                                         int uops, int vl, bit masked, longint unsigned base,
                                         longint unsigned targets[$]);
    insn_c insn;
    int total;
    insn = make_insn(store, eew_log, uops, vl, 0, masked, base, 0);
    insn.mop = ordered ? MOP_INDEX_ORD : MOP_INDEX_UNORD;
    insn.index_eew_log = index_eew_log;
    total = insn.regs * elements_per_reg(insn);
    insn.index = new[total];
    for (int e = 0; e < total; e++) begin
      longint unsigned offset;
      offset = (e < targets.size()) ? targets[e] - base : longint'($urandom_range(255));
      if (index_eew_log < 3) offset = offset & ((64'd1 << (8 << index_eew_log)) - 1);
      insn.index[e] = offset;
    end
    any_indexed = 1;
    return insn;
  endfunction

  function automatic longint unsigned random_base(int eew_log, int span);
    longint unsigned base;
    case ($urandom_range(
        9
    ))
      0, 1: base = BIG_BASE + longint'($urandom_range(2 * 1024 * 1024 - 1));
      2:
      base = SMALL_BASE + longint'($urandom_range(SMALL_PAGES - 2)) * PAGE + PAGE -
          longint'($urandom_range(span));  // ends across a page
      3:
      base = SMALL_BASE + longint'($urandom_range(SMALL_PAGES - 2)) * PAGE +
          longint'($urandom_range(63)) * 64 + 64 - longint'($urandom_range(8));  // near a line end
      default: base = SMALL_BASE + longint'($urandom_range((SMALL_PAGES - 1) * 4096 - 1));
    endcase
    if ($urandom_range(3) != 0) base = base & ~((64'd1 << eew_log) - 1);
    return base;
  endfunction

  function automatic void random_program(int count, bit allow_fof);
    for (int i = 0; i < count; i++) begin
      int eew_log, uops, vlmax, vl, vstart;
      bit store, masked, fof;
      eew_log = $urandom_range(3);
      uops = 1 << $urandom_range(3);
      vlmax = uops * (REGB >> eew_log);
      case ($urandom_range(
          5
      ))
        0: vl = 0;
        1, 2: vl = vlmax;
        default: vl = $urandom_range(vlmax);
      endcase
      vstart = ($urandom_range(5) == 0 && vl > 0) ? $urandom_range(vl - 1) : 0;
      store = 1'($urandom_range(1));
      masked = $urandom_range(2) == 0;
      fof = allow_fof && !store && $urandom_range(7) == 0;
      void'(make_insn(
          store, eew_log, uops, vl, vstart, masked, random_base(eew_log, vlmax << eew_log), fof
      ));
    end
  endfunction

  function automatic int loads_unchecked();
    int n = 0;
    for (int p = 0; p < PHYS_REGS; p++) if (reg_owner[p] != null) n++;
    return n;
  endfunction

  // Cases named here run and are reported but do not fail the testbench.
  // No case is listed.
  int known;

  function automatic string known_failing(string name);
    return "";
  endfunction

  // RUN
  string only_test;  // +test=NAME runs that case alone
  bit skipped;

  task automatic run_test(string name, int reset_cycles = 3);
    longint unsigned start;
    bit finished;
    test_name = name;
    skipped = only_test != "" && only_test != name;
    if (skipped) return;
    reset_dut(reset_cycles);
    // the first micro-op is offered in the first cycle after reset
    present_next();
    n_uop_valid = uop_presented;
    drive();
    start = cycle;
    last_progress = cycle;
    finished = 0;
    while (!finished) begin
      @(negedge clk);
      step();
      @(posedge clk);
      #1;
      if (lbuf.drop_pending && ctrl.vlsu_idle) fail("vlsu_idle high with a line buffer drop pending");
      drive();
      if (next_insn >= insns.size() && rob_list.size() == 0 && !uop_presented && !squash_pending
          && loads_unchecked() == 0
          && expected_writes.size() == 0 && ctrl.vlsu_idle && !status_stores_pending
          && !status_loads_pending && preg.vlsu_busy == '0) begin
        finished = 1;
      end
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf(
             "watchdog: no progress for %0d cycles (insn %0d of %0d, rob %0d, writes %0d, unchecked %0d, idle %0b, loads %0b, stores %0b, busy %0h)",
             WATCHDOG,
             next_insn,
             insns.size(),
             rob_list.size(),
             expected_writes.size(),
             loads_unchecked(),
             ctrl.vlsu_idle,
             status_loads_pending,
             status_stores_pending,
             preg.vlsu_busy
             ));
        for (int p = 0; p < PHYS_REGS; p++) begin
          if (reg_owner[p] != null) begin
            $display(
                "  unchecked p%0d insn %0d k %0d done %0b committed %0b reported %0b stopped %0b trim %0b fof %0b vl %0d",
                p, reg_owner[p].insn.id, reg_owner[p].k, reg_owner[p].done, reg_owner[p].committed,
                reg_owner[p].reported, reg_owner[p].insn.stopped, reg_owner[p].insn.trim,
                reg_owner[p].insn.fof, reg_owner[p].insn.vl);
          end
        end
        finished = 1;
      end
    end
    // final memory
    foreach (ref_memory[a]) begin
      if (read_memory(a) != ref_memory[a]) begin
        fail($sformatf("memory %0h is %02h, expected %02h", a, read_memory(a), ref_memory[a]));
        break;
      end
    end
    foreach (memory[a]) begin
      if (memory[a] != read_ref(a)) begin
        fail($sformatf("memory %0h written with %02h, expected %02h", a, memory[a], read_ref(a)));
        break;
      end
    end
    if (errors != 0 && known_failing(name) != "") begin
      known++;
      $display("KNOWN %s (%0d errors), listed as failing: %s", name, errors, known_failing(name));
    end else if (errors == 0) begin
      passed++;
      $display(
          "PASS %s (%0d instructions, %0d cycles, %0d MMU requests, %0d load wait cycles, %0d store hold cycles, %0d filter overflows, %0d traps, %0d squashes with younger work, %0d trims)",
          name, insns.size(), cycle - start, tlb_misses, load_waits, store_holds, overflows, traps,
          squashes, trims);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
      if (stop_at_failure) $fatal(1, "unit-vlsu stops at its first failure");
    end
  endtask

  task automatic reset_dut(int cycles);
    rst = 1'b1;
    drive();
    repeat (cycles) @(posedge clk);
    #1;
    rst = 1'b0;
  endtask

  function automatic void require(bit condition, string message);
    if (skipped) return;
    if (!condition && errors == 0) begin
      errors++;
      passed--;
      if (known_failing(test_name) != "") begin
        $display("KNOWN %s: %s, listed as failing: %s", test_name, message,
                 known_failing(test_name));
        known++;
      end else begin
        $display("FAIL %s: %s", test_name, message);
        failed++;
      end
    end
  endfunction

  task automatic test_tags_full();
    reset_model();
    map_pages(0);
    max_latency = 400;
    for (int i = 0; i < 6; i++) begin
      void'(make_insn(0, 0, 8, 8 * REGB, 0, 0, SMALL_BASE + longint'(i * 8 * REGB + 7), 0));
    end
    // Unit-stride registers share their lines, so strided loads with a
    // line per element fill the ring on the small build.
    for (int i = 0; i < 2; i++) begin
      void'(make_strided(0, 0, 1, REGB, 0, SMALL_BASE + longint'(i * 32 + 5), 64'd64));
    end
    run_test("load_tags_full");
    // the small build runs out of load queue entries before it runs out of tags
    if (kok_vlsu_pkg::LMQ_DEPTH * kok_vlsu_pkg::UOP_LINES > LOAD_TAGS) begin
      require(tag_ring_full > 0, "the load tag ring never filled");
    end
  endtask

  task automatic test_overflow();
    reset_model();
    map_pages(0);
    st_block_cycles = int'(cycle) + 400;
    for (int i = 0; i < STORE_FILTER / 2 + 4; i++) begin
      void'(make_insn(1, 0, 1, REGB, 0, 0, SMALL_BASE + longint'(i * 256 + 48), 0));
    end
    void'(make_insn(
        0, 0, 1, REGB, 0, 0, SMALL_BASE + longint'((STORE_FILTER / 2 + 3) * 256 + 8), 0
    ));
    void'(make_insn(0, 0, 1, REGB, 0, 0, SMALL_BASE + 64'h10, 0));
    run_test("store_filter_overflow");
    require(overflows > 0, "the store filter never overflowed");
    require(load_waits > 0, "no load waited behind the overflow");
  endtask

  // DIRECTED TESTS
  task automatic test_basic();
    reset_model();
    map_pages(0);
    for (int eew_log = 0; eew_log < 4; eew_log++) begin
      void'(make_insn(1, eew_log, 2, 2 * (REGB >> eew_log), 0, 0, SMALL_BASE + 64'h100, 0));
      void'(make_insn(0, eew_log, 2, 2 * (REGB >> eew_log), 0, 0, SMALL_BASE + 64'h100, 0));
      void'(make_insn(0, eew_log, 1, (REGB >> eew_log) - 3, 1, 1, SMALL_BASE + 64'h13, 0));
    end
    run_test("basic");
  endtask

  task automatic test_store_then_load();
    reset_model();
    map_pages(0);
    st_block_cycles = int'(cycle) + 300;
    void'(make_insn(1, 3, 1, REGB / 8, 0, 0, SMALL_BASE + 64'h2000, 0));
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, SMALL_BASE + 64'h2000 + 64'd8, 0));
    void'(make_insn(0, 0, 1, REGB, 0, 1, SMALL_BASE + 64'h2000 - 64'd5, 0));
    run_test("load_waits_for_older_store");
    require(load_waits > 0, "no load waited for a store");
  endtask

  task automatic test_load_then_store();
    reset_model();
    map_pages(0);
    ld_block_cycles = int'(cycle) + 300;
    void'(make_insn(0, 2, 2, 2 * REGB / 4, 0, 0, SMALL_BASE + 64'h3000, 0));
    void'(make_insn(1, 2, 2, 2 * REGB / 4, 0, 0, SMALL_BASE + 64'h3000, 0));
    void'(make_insn(0, 2, 2, 2 * REGB / 4, 0, 0, SMALL_BASE + 64'h3000, 0));
    run_test("store_behind_older_load");
    require(store_holds > 0, "no store write waited for an older load");
  endtask

  task automatic test_straddle();
    reset_model();
    map_pages(0);
    void'(make_insn(1, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h3c, 0));
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h3c, 0));
    void'(make_insn(1, 3, 1, REGB / 8, 0, 0, SMALL_BASE + PAGE - 64'd4, 0));
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, SMALL_BASE + PAGE - 64'd4, 0));
    void'(make_insn(0, 2, 4, 4 * REGB / 4, 0, 1, BIG_BASE + BIG_PAGE - 64'd6, 0));
    run_test("straddling_elements");
  endtask

  task automatic test_faults();
    longint unsigned hole;
    reset_model();
    map_pages(0);
    hole = (SMALL_BASE >> 12) + 5;
    small_pages.delete(hole);
    small_pages[hole+2].access_fault = 1;
    small_pages[hole+4].writable = 0;
    small_pages[hole+6].dirty = 0;
    // element 0
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, (hole << 12) + 64'h10, 0));
    // later element, element split across the page
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, (hole << 12) - 64'd60, 0));
    void'(make_insn(1, 3, 2, 2 * REGB / 8, 0, 1, (hole << 12) - 64'd52, 0));
    // access fault
    void'(make_insn(0, 1, 1, REGB / 2, 0, 0, ((hole + 2) << 12) - 64'd20, 0));
    // store to a read-only page, and to a clean writable page
    void'(make_insn(1, 0, 1, REGB, 0, 0, ((hole + 4) << 12) - 64'd9, 0));
    void'(make_insn(0, 0, 1, REGB, 0, 0, (hole + 6) << 12, 0));
    void'(make_insn(1, 0, 1, REGB, 0, 0, (hole + 6) << 12, 0));
    // non-canonical
    void'(make_insn(0, 2, 1, REGB / 4, 0, 0, 64'h0000_0040_0000_0000, 0));
    // fault-only-first at element 0 and later
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, (hole << 12) + 64'h8, 1));
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, (hole << 12) - 64'd24, 1));
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, SMALL_BASE, 0));
    run_test("faults");
    require(traps >= 5 && trims == 1, "fault cases did not all occur");
  endtask

  task automatic test_squash();
    longint unsigned hole;
    reset_model();
    map_pages(0);
    hole = (SMALL_BASE >> 12) + 9;
    small_pages.delete(hole);
    max_latency = 60;
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h40, 0));
    void'(make_insn(1, 3, 1, REGB / 8, 0, 0, SMALL_BASE + 64'h1040, 0));
    void'(make_insn(0, 3, 4, 4 * REGB / 8, 0, 0, (hole << 12) - longint'(REGB * 3 / 2) - 64'd8, 0));
    void'(make_insn(0, 0, 2, 2 * REGB, 0, 1, SMALL_BASE + 64'h40, 0));
    void'(make_insn(1, 0, 2, 2 * REGB, 0, 0, SMALL_BASE + 64'h2040, 0));
    void'(make_insn(0, 1, 4, 4 * REGB / 2, 0, 0, SMALL_BASE + 64'h2040, 0));
    run_test("squash_after_fault");
    require(squashes > 0, "no squash dropped younger work");
  endtask

  task automatic test_errors();
    reset_model();
    map_pages(0);
    bad_lines[(64'h8_0000+3*7+3)*64+2] = 1;
    void'(make_insn(0, 0, 2, 2 * REGB, 0, 0, SMALL_BASE + 3 * PAGE + 64'h70, 0));
    void'(make_insn(0, 3, 1, REGB / 8, 0, 1, SMALL_BASE + 3 * PAGE + 64'h88, 0));
    run_test("read_errors");
  endtask

  task automatic test_edges();
    reset_model();
    map_pages(0);
    void'(make_insn(0, 0, 1, 0, 0, 0, SMALL_BASE, 0));  // vl = 0
    void'(make_insn(1, 0, 1, 0, 0, 0, SMALL_BASE, 0));
    void'(make_insn(
        0, 1, 2, 2 * REGB / 2, 2 * REGB / 2 - 1, 0, SMALL_BASE + 64'h31, 0
    ));  // vstart near vl
    begin
      insn_c insn;
      insn = make_insn(0, 2, 1, REGB / 4, 0, 1, SMALL_BASE + 64'h500, 0);  // fully masked
      for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
      insn = make_insn(1, 2, 1, REGB / 4, 0, 1, SMALL_BASE + 64'h500, 0);
      for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
    end
    run_test("vl_vstart_mask_edges");
  endtask

  // V0 HELD ACROSS INSTRUCTIONS
  // Masked instructions that name the same v0 register read it once, with
  // unmasked instructions in between.
  task automatic test_v0_held();
    reset_model();
    map_pages(0);
    mask_sharing = 100;
    for (int i = 0; i < 6; i++) begin
      longint unsigned targets[$];
      void'(make_insn(
          i % 2, i % 4, 2, 2 * REGB >> (i % 4), 0, 1, SMALL_BASE + longint'(i * 64'h400), 0
      ));
      void'(make_insn(0, 0, 1, REGB, 0, 0, SMALL_BASE + longint'(i * 64'h400 + 64'h200), 0));
      void'(make_strided(1, 2, 1, REGB / 4, 1, SMALL_BASE + longint'(i * 64'h400 + 64'h8000), 12));
    end
    run_test("v0_held_across_instructions");
    require(mask_reads == 2, $sformatf("v0 was read %0d times, expected both beats once", mask_reads
            ));
  endtask

  // WHOLE-REGISTER AND MASK ACCESSES
  // The sequencer sends these as unit-stride micro-ops with vl = evl, EEW 8
  // and vl = ceil(vl / 8) for vlm.v and vsm.v, and no mask.
  task automatic test_whole_and_mask();
    insn_c insn;
    reset_model();
    map_pages(0);
    for (int regs = 1; regs <= 8; regs = regs * 2) begin
      int eew_log;
      eew_log = $urandom_range(3);
      insn = make_insn(
          1,
          eew_log,
          regs,
          regs * REGB >> eew_log,
          0,
          0,
          SMALL_BASE + longint'(regs * 64'h300) + 64'h8,
          0
      );
      insn.umop = UMOP_WHOLE;
      insn = make_insn(
          0,
          eew_log,
          regs,
          regs * REGB >> eew_log,
          0,
          0,
          SMALL_BASE + longint'(regs * 64'h300) + 64'h10,
          0
      );
      insn.umop = UMOP_WHOLE;
    end
    // vl = 8 * REGB - 5 mask bits, so the last byte is partly used
    insn = make_insn(1, 0, 1, (8 * REGB - 5 + 7) / 8, 0, 0, SMALL_BASE + 2 * PAGE - 64'd7, 0);
    insn.umop = UMOP_MASK;
    insn = make_insn(0, 0, 1, 13, 0, 0, SMALL_BASE + 2 * PAGE - 64'd9, 0);
    insn.umop = UMOP_MASK;
    run_test("whole_register_and_mask");
  endtask

  // STRIDED AND INDEXED TESTS
  function automatic void random_targets(ref longint unsigned targets[$], input int count,
                                         input longint unsigned region, input longint unsigned size,
                                         input int eew_log, input bit misaligned);
    targets.delete();
    for (int e = 0; e < count; e++) begin
      longint unsigned offset;
      offset = {$urandom, $urandom} % (size - 8);
      if (!misaligned || $urandom_range(3) != 0) offset = offset & ~((64'd1 << eew_log) - 1);
      targets.push_back(region + offset);
    end
  endfunction

  task automatic test_strided();
    longint unsigned middle;
    reset_model();
    map_pages(0);
    middle = SMALL_BASE + 8 * PAGE;
    for (int eew_log = 0; eew_log < 4; eew_log++) begin
      int per_reg;
      int eb;
      per_reg = REGB >> eew_log;
      eb = 1 << eew_log;
      // negative stride, written then read back
      void'(make_strided(1, eew_log, 2, 2 * per_reg, 0, middle + 64'h40, -longint'(3 * eb)));
      void'(make_strided(0, eew_log, 2, 2 * per_reg, 0, middle + 64'h40, -longint'(3 * eb)));
      // zero stride, every element on one address
      void'(make_strided(1, eew_log, 1, per_reg, 0, middle + 64'h200, 0));
      void'(make_strided(0, eew_log, 1, per_reg, 1, middle + 64'h200, 0));
      // odd stride from a misaligned base, elements across lines
      void'(make_strided(1, eew_log, 1, per_reg, 1, middle + 64'h33d, longint'(eb + 5)));
      void'(make_strided(0, eew_log, 2, 2 * per_reg - 3, 0, middle + 64'h33d, longint'(eb + 5)));
      // stride past a page, 2M pages
      void'(make_strided(1, eew_log, 1, per_reg, 0, BIG_BASE + 64'h3ffd, longint'(PAGE + 64'd7)));
      void'(make_strided(0, eew_log, 1, per_reg, 0, BIG_BASE + 64'h3ffd, longint'(PAGE + 64'd7)));
      // stride of one element equals unit-stride
      void'(make_strided(0, eew_log, 4, 4 * per_reg, 1, middle + 64'h1000, longint'(eb)));
    end
    run_test("strided_negative_zero_odd");
  endtask

  task automatic test_gather_eew();
    longint unsigned targets[$];
    reset_model();
    map_pages(0);
    for (int index_eew_log = 0; index_eew_log < 4; index_eew_log++) begin
      for (int eew_log = 0; eew_log < 4; eew_log++) begin
        longint unsigned region;
        longint unsigned size;
        int uops;
        int total;
        // index EMUL of at most eight registers
        uops  = (index_eew_log > eew_log) ? 1 : 2;
        total = uops * (REGB >> eew_log);
        case (index_eew_log)
          0: begin
            region = SMALL_BASE + 5 * PAGE;
            size   = 256;
          end
          1: begin
            region = SMALL_BASE;
            size   = SMALL_PAGES * PAGE;
          end
          default: begin
            region = BIG_BASE;
            size   = BIG_PAGES * BIG_PAGE;
          end
        endcase
        random_targets(targets, total, region, size, eew_log, 1);
        void'(make_indexed(
            1, index_eew_log[0], eew_log, index_eew_log, uops, total, 0, region, targets
        ));
        void'(make_indexed(0, 0, eew_log, index_eew_log, uops, total, 1, region, targets));
        random_targets(targets, total, region, size, eew_log, 1);
        void'(make_indexed(0, 1, eew_log, index_eew_log, uops, total - 1, 0, region, targets));
      end
    end
    run_test("gather_scatter_index_eew");
    require(indexed_requests > 0, "no request was marked indexed");
  endtask

  task automatic test_index_emul8();
    longint unsigned targets[$];
    longint unsigned middle;
    reset_model();
    map_pages(0);
    middle = BIG_BASE + BIG_PAGE;
    // indices below the base wrap around at 64 bits
    random_targets(targets, REGB, BIG_BASE, BIG_PAGES * BIG_PAGE, 0, 0);
    void'(make_indexed(1, 1, 0, 3, 1, REGB, 0, middle, targets));
    void'(make_indexed(0, 0, 0, 3, 1, REGB, 1, middle, targets));
    void'(make_indexed(0, 0, 0, 3, 1, REGB - 5, 0, middle, targets));
    run_test("gather_lmul1_index_emul8");
  endtask

  task automatic test_masked_gather();
    longint unsigned targets[$];
    insn_c insn;
    reset_model();
    map_pages(0);
    random_targets(targets, REGB, SMALL_BASE, SMALL_PAGES * PAGE, 2, 0);
    insn = make_indexed(0, 0, 2, 2, 1, REGB / 4, 1, SMALL_BASE, targets);
    for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
    insn = make_indexed(0, 1, 3, 0, 4, REGB / 2, 1, SMALL_BASE, targets);
    for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
    insn = make_indexed(1, 1, 2, 1, 1, REGB / 4, 1, SMALL_BASE, targets);
    for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
    insn = make_strided(0, 1, 2, REGB, 1, SMALL_BASE + 64'h80, 64'd6);
    for (int j = 0; j < REGB; j++) insn.v0[j] = 8'h00;
    run_test("fully_masked_gather");
    require(ld_requests == 0, "a fully masked access sent a load request");
    require(st_writes == 0, "a fully masked access sent a store write");
  endtask

  task automatic test_scatter_duplicates();
    longint unsigned targets[$];
    longint unsigned line;
    reset_model();
    map_pages(0);
    line = SMALL_BASE + 3 * PAGE + 64'h140;
    targets.delete();
    for (int e = 0; e < REGB; e++) begin
      longint unsigned pick[6];
      pick = '{line, line + 4, line, line + 8, line + 4, line + 60};
      targets.push_back(pick[e%6]);
    end
    for (int eew_log = 0; eew_log < 3; eew_log++) begin
      void'(make_indexed(1, 1, eew_log, 0, 1, REGB >> eew_log, 0, line, targets));
      void'(make_indexed(0, 0, eew_log, 0, 1, REGB >> eew_log, 0, line, targets));
      void'(make_indexed(1, 0, eew_log, 1, 1, REGB >> eew_log, 1, line, targets));
      void'(make_indexed(0, 1, eew_log, 1, 1, REGB >> eew_log, 0, line, targets));
    end
    run_test("ordered_scatter_duplicates_in_line");
    require(st_writes > 0, "no scatter write was sent");
  endtask

  task automatic test_element_faults();
    longint unsigned hole;
    longint unsigned targets[$];
    insn_c insn;
    reset_model();
    map_pages(0);
    hole = SMALL_BASE + 6 * PAGE;
    small_pages.delete(hole >> 12);
    small_pages[(hole>>12)+2].access_fault = 1;
    // strided element 3 split across the page into the hole
    void'(make_strided(0, 2, 1, REGB / 4, 0, hole - 3 * 40 - 2, 40));
    void'(make_strided(1, 3, 1, REGB / 8, 0, hole - 2 * 72 - 4, 72));
    // negative stride walking into the hole
    void'(make_strided(0, 1, 2, REGB, 0, hole + PAGE + 64'h20, -longint'(PAGE / 4)));
    // gather element 5 in the hole, then in the access-fault page
    random_targets(targets, REGB, SMALL_BASE, 4 * PAGE, 3, 0);
    targets[5] = hole + 64'h18;
    void'(make_indexed(0, 0, 3, 1, 2, REGB / 4, 0, SMALL_BASE, targets));
    targets[5] = hole + 2 * PAGE + 64'h18;
    void'(make_indexed(1, 1, 3, 1, 2, REGB / 4, 0, SMALL_BASE, targets));
    // a masked-off element in the hole does not fault
    targets[5] = hole + 64'h20;
    insn = make_indexed(0, 1, 3, 2, 1, REGB / 8, 1, SMALL_BASE, targets);
    insn.v0[0] = 8'hdf;
    void'(make_insn(0, 3, 1, REGB / 8, 0, 0, SMALL_BASE, 0));
    run_test("strided_indexed_faults");
    require(traps >= 5, "element fault cases did not all occur");
  endtask

  function automatic void random_element_program(int count);
    for (int i = 0; i < count; i++) begin
      int eew_log, uops, vlmax, vl, kind;
      bit store, masked;
      eew_log = $urandom_range(3);
      uops = 1 << $urandom_range(2);
      vlmax = uops * (REGB >> eew_log);
      vl = ($urandom_range(2) == 0) ? $urandom_range(vlmax) : vlmax;
      store = 1'($urandom_range(1));
      masked = $urandom_range(2) == 0;
      kind = $urandom_range(3);
      if (kind == 0) begin
        void'(make_insn(store, eew_log, uops, vl, 0, masked, random_base(eew_log, vlmax << eew_log),
                        0));
      end else if (kind == 1) begin
        longint stride;
        case ($urandom_range(
            4
        ))
          0: stride = 0;
          1: stride = -longint'(1 << eew_log);
          2: stride = longint'($urandom_range(300)) - 150;
          3: stride = longint'(PAGE) + longint'($urandom_range(16));
          default: stride = longint'($urandom_range(64));
        endcase
        void'(make_strided(
            store,
            eew_log,
            uops,
            vl,
            masked,
            SMALL_BASE + 7 * PAGE + longint'($urandom_range(
                PAGE
            )),
            stride
        ));
      end else begin
        longint unsigned targets[$];
        int index_eew_log;
        index_eew_log = $urandom_range(3);
        if ((uops << index_eew_log >> eew_log) > 8) index_eew_log = eew_log;
        if (index_eew_log == 0) begin
          random_targets(targets, vlmax, SMALL_BASE + 2 * PAGE, 256, eew_log, 1);
          void'(make_indexed(
              store, kind[0], eew_log, 0, uops, vl, masked, SMALL_BASE + 2 * PAGE, targets
          ));
        end else begin
          random_targets(targets, vlmax, SMALL_BASE, SMALL_PAGES * PAGE, eew_log, 1);
          void'(make_indexed(
              store, kind[0], eew_log, index_eew_log, uops, vl, masked, SMALL_BASE, targets
          ));
        end
      end
    end
  endfunction

  task automatic test_random_elements(int count, int fault_pages, int ready, string name);
    reset_model();
    map_pages(fault_pages);
    ready_percent = ready;
    mask_sharing  = 50;
    random_element_program(count * random_percent / 100);
    run_test(name);
  endtask

  // THROUGHPUT
  // Unit-stride loads and stores at LMUL=8, aligned, with a fixed 40-cycle
  // line latency, every port ready and two commits a cycle. Loads are timed
  // from the first register written to the last, which leaves the first
  // round trip out, and stores from the first write to the last.
  task automatic rate_setup();
    reset_model();
    map_pages(0);
    ready_percent = 100;
    flush_percent = 0;
    min_latency   = 40;
    max_latency   = 40;
    commit_full   = 1;
  endtask

  // RESET IN MID-TRAFFIC
  // A random program is cut off by a reset while reads, writes, index
  // fetches and translations are in flight. Memory and the MMU are reset
  // with the unit, so their outstanding answers are dropped, and a second
  // program must then run exactly as from a clean start.
  task automatic test_reset_mid_traffic(int cut);
    reset_model();
    map_pages(0);
    max_latency = 60;
    random_element_program(120);
    test_name = "reset_mid_traffic";
    reset_dut(3);
    for (int c = 0; c < cut; c++) begin
      @(negedge clk);
      step();
      @(posedge clk);
      #1;
      drive();
    end
    if (errors != 0 || ld_requests + st_writes == 0 || rob_list.size() == 0) begin
      $display("FAIL %s before the reset at cycle %0d (%0d errors, %0d reads, %0d writes)",
               test_name, cut, errors, ld_requests, st_writes);
      failed++;
    end else begin
      $display("PASS %s, reset at cycle %0d with %0d micro-ops in flight", test_name, cut,
               rob_list.size());
      passed++;
    end
    reset_model();
    map_pages(2);
    random_element_program(150);
    run_test($sformatf("after_reset_at_%0d", cut));
  endtask

  task automatic test_rates();
    int  lines;
    real load_rate;
    real store_rate;
    real target;
    rate_setup();
    for (int i = 0; i < 16; i++) begin
      void'(make_insn(0, 3, 8, 8 * REGB / 8, 0, 0, BIG_BASE + longint'(i * 8 * REGB), 0));
    end
    lines = 16 * 8 * REGB / LINE_BYTES;
    run_test("unit_stride_load_rate");
    load_rate = real'(lines) * real'(registers_done - 1) / real'(registers_done)
        / real'(last_done - first_done);
    $display("  load micro-ops refused %0d cycles, not offered %0d cycles", uop_waits, uop_gaps);

    rate_setup();
    for (int i = 0; i < 16; i++) begin
      void'(make_insn(1, 3, 8, 8 * REGB / 8, 0, 0, BIG_BASE + longint'(i * 8 * REGB), 0));
    end
    run_test("unit_stride_store_rate");
    store_rate = real'(lines) / real'(last_write - first_write + 1);
    $display("  store micro-ops refused %0d cycles, not offered %0d cycles", uop_waits, uop_gaps);

    // one line a cycle on the large build, one 16-byte AXI beat a cycle on the small one
    target = (LANES == 8) ? 1.0 : real'(AXI_DATA_W) / real'(LINE_BITS);
    $display(
        "RATE unit-stride load %0.3f lines per cycle, store %0.3f lines per cycle, target %0.3f",
        load_rate, store_rate, target);

    // Random 64-bit gather over 1 MB of 2M pages. The line buffer model
    // answers every request as a miss after 40 cycles, so this is the
    // unit's own rate, not the top-level gather figure.
    rate_setup();
    for (int i = 0; i < 8; i++) begin
      longint unsigned targets[$];
      random_targets(targets, 8 * REGB / 8, BIG_BASE, 1024 * 1024, 3, 0);
      void'(make_indexed(0, 0, 3, 3, 8, 8 * REGB / 8, 0, BIG_BASE, targets));
    end
    run_test("gather_rate");
    $display(
        "RATE random 64-bit gather %0.3f elements per cycle",
        real'(8 * 8 * REGB / 8) * real'(registers_done - 1) / real'(registers_done) / real'(last_done - first_done));
  endtask

  // SEGMENTS
  longint unsigned no_targets[$];

  function automatic insn_c make_segment(bit store, mop_e mop, int fields, int eew_log, int regs,
                                         int vl, int vstart, bit masked, longint unsigned base,
                                         longint stride, int index_eew_log,
                                         longint unsigned targets[$]);
    insn_c insn;
    insn = make_insn(store, eew_log, regs, vl, vstart, masked, base, 0);
    insn.fields = fields;
    insn.mop = mop;
    insn.stride = stride;
    if (is_indexed(insn)) begin
      insn.index_eew_log = index_eew_log;
      insn.index = new[regs * elements_per_reg(insn)];
      foreach (insn.index[e]) begin
        longint unsigned offset;
        offset = (e < targets.size()) ? targets[e] - base : longint'($urandom_range(255));
        if (index_eew_log < 3) offset = offset & ((64'd1 << (8 << index_eew_log)) - 1);
        insn.index[e] = offset;
      end
      any_indexed = 1;
    end
    insn.uops = uop_count(insn);
    return insn;
  endfunction

  // a random segment access of nf fields, with EMUL x fields at most eight
  function automatic insn_c random_segment(int fields, bit store, mop_e mop, bit allow_fof);
    int eew_log, regs, vlmax, vl, vstart, index_eew_log;
    longint stride;
    longint unsigned base;
    longint unsigned targets[$];
    insn_c insn;
    eew_log = $urandom_range(3);
    regs = 1;
    while (regs * 2 * fields <= 8 && $urandom_range(1) == 0) regs *= 2;
    index_eew_log = $urandom_range(3);
    // the index group of an indexed access must fit eight registers too
    while (mop[0] && regs > 1 && ((regs << index_eew_log) >> eew_log) > 8) regs /= 2;
    vlmax = regs * (REGB >> eew_log);
    case ($urandom_range(4))
      0: vl = $urandom_range(vlmax);
      1: vl = 0;
      default: vl = vlmax;
    endcase
    vstart = ($urandom_range(4) == 0 && vl > 0) ? $urandom_range(vl - 1) : 0;
    stride = longint'($urandom_range(3 * (fields << eew_log))) - longint'(fields << eew_log);
    if ($urandom_range(3) != 0) stride = stride & ~((64'd1 << eew_log) - 1);
    base = random_base(eew_log, vlmax * fields << eew_log);
    // strided segments stay inside the 2M pages, on either side of their middle
    if (mop == MOP_STRIDE) base = BIG_BASE + BIG_PAGE + longint'($urandom_range(4095));
    if (mop[0]) begin
      if ($urandom_range(1) == 0) begin
        random_targets(targets, vlmax, SMALL_BASE, SMALL_PAGES * PAGE - 64, eew_log, 1);
        base = SMALL_BASE;
      end else begin
        random_targets(targets, vlmax, BIG_BASE, BIG_PAGE - 64, eew_log, 1);
        base = BIG_BASE;
      end
      if (index_eew_log < 2) begin
        // small indices reach only the start of the region
        foreach (targets[e]) targets[e] = base + ((targets[e] - base) % ((1 << (8 << index_eew_log)) - 64));
      end
    end
    insn = make_segment(store, mop, fields, eew_log, regs, vl, vstart, $urandom_range(2) == 0,
                        base, stride, index_eew_log, targets);
    insn.fof = allow_fof && !store && mop == MOP_UNIT && $urandom_range(5) == 0;
    return insn;
  endfunction

  function automatic void random_segment_program(int count, bit allow_fof);
    for (int i = 0; i < count; i++) begin
      mop_e mop;
      mop = mop_e'($urandom_range(3));
      if ($urandom_range(3) == 0) begin
        int eew_log;
        eew_log = $urandom_range(3);
        void'(make_insn(1'($urandom_range(1)), eew_log, 1, REGB >> eew_log, 0, 0,
                        random_base(eew_log, REGB), 0));
      end else begin
        void'(random_segment($urandom_range(8, 2), 1'($urandom_range(1)), mop, allow_fof));
      end
    end
  endfunction

  // store = 0 gives loads alone, 1 loads and stores
  task automatic test_segment_fields(bit store, string name);
    reset_model();
    map_pages(0);
    mask_sharing = 50;
    for (int fields = 2; fields <= 8; fields++) begin
      for (int eew_log = 0; eew_log < 4; eew_log++) begin
        insn_c insn;
        if (store) insn = random_segment(fields, 1, MOP_UNIT, 0);
        insn = random_segment(fields, 0, MOP_UNIT, 0);
        if (store) begin
          insn = make_segment(1, MOP_UNIT, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                              SMALL_BASE + longint'(fields * 512 + eew_log * 128 + 3), 0, 0,
                              no_targets);
        end
        insn = make_segment(0, MOP_UNIT, fields, eew_log, 1, REGB >> eew_log, 0, 1,
                            SMALL_BASE + longint'(fields * 512 + eew_log * 128 + 3), 0, 0, no_targets);
      end
      for (int n = 0; n < 4; n++) begin
        void'(random_segment(fields, store && n % 2 == 1, MOP_STRIDE, 0));
        void'(random_segment(fields, store && n % 2 == 0, MOP_INDEX_ORD, 0));
        void'(random_segment(fields, store && n / 2 == 1, MOP_INDEX_UNORD, 0));
      end
    end
    run_test(name);
  endtask

  // Segment 3 crosses into a hole with field 0 before it, and for wider
  // fields the element that straddles the page as well.
  task automatic test_segment_page_crossing(bit store, string name);
    reset_model();
    map_pages(0);
    small_pages.delete((SMALL_BASE >> 12) + 5);
    for (int fields = 2; fields <= 8; fields++) begin
      for (int eew_log = 0; eew_log < 4; eew_log++) begin
        longint unsigned page_end;
        int size;
        int into;
        int wide;
        size = fields << eew_log;
        page_end = SMALL_BASE + 5 * PAGE;
        into = $urandom_range(size - 1, 1);
        void'(make_segment(0, MOP_UNIT, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                           page_end - longint'(3 * size) - longint'(size - into), 0, 0, no_targets));
        if (store) begin
          void'(make_segment(1, MOP_UNIT, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                             page_end - longint'(3 * size) - longint'(size - into), 0, 0,
                             no_targets));
        end
        void'(make_segment(0, MOP_STRIDE, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                           page_end - longint'(3 * (size + 8)) - longint'(size - into),
                           longint'(size + 8), 0, no_targets));
        // A stride past a line leaves each probe alone in its request, also
        // when four elements are generated per cycle.
        wide = size + LINE_BYTES;
        void'(make_segment(0, MOP_STRIDE, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                           page_end - longint'(3 * wide) - longint'(size - into), longint'(wide),
                           0, no_targets));
        if (store) begin
          void'(make_segment(1, MOP_STRIDE, fields, eew_log, 1, REGB >> eew_log, 0, 0,
                             page_end - longint'(3 * wide) - longint'(size - into),
                             longint'(wide), 0, no_targets));
        end
      end
    end
    run_test(name);
    require(segment_kept_stops > 0, "no segment field kept its element at the stop");
    require(segment_probes > 0, "no segment page was translated without bytes");
    require(traps > 0, "no segment access trapped");
  endtask

  task automatic test_random_segments(int count, int fault_pages, int ready, string name);
    reset_model();
    map_pages(fault_pages);
    ready_percent = ready;
    mask_sharing = 50;
    random_segment_program(count * random_percent / 100, fault_pages > 0);
    run_test(name);
  endtask

  task automatic test_random(int count, int fault_pages, int ready, string name);
    reset_model();
    map_pages(fault_pages);
    ready_percent = ready;
    mask_sharing  = 50;
    if (fault_pages > 0) begin
      bad_lines[(64'h8_0000+1*7+3)*64+5] = 1;
    end
    random_program(count * random_percent / 100, fault_pages > 0);
    run_test(name);
  endtask

  // OUT-OF-ORDER WRITE-BACK
  // The first line of micro-op 0 returns 200 cycles late. Micro-ops 1 to 3
  // and a strided load behind them must be written and reported done first,
  // and micro-op 0's last register write must come after theirs.
  task automatic test_early_writeback();
    int late;
    int young;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    min_latency = 4;
    max_latency = 8;
    first_read_latency = 200;
    void'(make_insn(0, 3, 4, 4 * REGB / 8, 0, 0, SMALL_BASE + 64'h100, 0));
    void'(make_strided(0, 2, 1, REGB / 4, 0, SMALL_BASE + 64'h1000, 64'd12));
    run_test("early_writeback_across_micro_ops");
    late  = -1;
    young = -1;
    foreach (done_order[i]) begin
      if (done_order[i] == 0 && late < 0) late = i;
      if (done_order[i] != 0 && young < 0) young = i;
    end
    require(early_picks > 0, "no entry was read out of order");
    require(late >= 0 && young >= 0 && young < late,
            "no younger micro-op was reported done before the late one");
    require(late >= 0 && young >= 0 && done_write_cycle[young] < done_write_cycle[late],
            "the late micro-op's last write did not follow a younger one's");
  endtask

  // Random loads and stores with line latencies from 4 to 150 cycles, so
  // lines return in random order across micro-ops and instructions. Faults
  // stop some instructions, and every register is checked at commit.
  task automatic test_random_early_writeback(int fault_pages, string name);
    int inversions;
    int newest;
    reset_model();
    map_pages(fault_pages);
    ready_percent = 85;
    mask_sharing  = 50;
    min_latency   = 4;
    max_latency   = 150;
    random_program(250, fault_pages > 0);
    for (int i = 0; i < 40; i++) begin
      int eew_log, uops;
      eew_log = $urandom_range(3);
      uops = 1 << $urandom_range(2);
      void'(make_strided($urandom_range(1), eew_log, uops, $urandom_range(uops * (REGB >> eew_log)),
                         $urandom_range(1), SMALL_BASE + longint'($urandom_range(8 * 4096)),
                         $urandom_range(200)));
    end
    run_test(name);
    inversions = 0;
    newest = -1;
    foreach (done_order[i]) begin
      if (done_order[i] < newest) inversions++;
      if (done_order[i] > newest) newest = done_order[i];
    end
    $display(
        "  %0d entries read out of order, %0d registers done after a younger one, %0d shared lines, %0d of them left by a squash",
        early_picks, inversions, shared_lines, share_releases);
    require(early_picks > 0, "no entry was read out of order");
    require(inversions > 0, "every register was done in program order");
  endtask

  // LINE SHARING
  // Registers start 16 bytes into a line, so every register ends inside a
  // line that the next one starts in, and on the small build every other
  // register lies inside one line with two other readers. An older store
  // writes only bytes of micro-op 1 in the line that micro-op 0 requests for
  // both of them. The load must wait for it, and each line must be
  // requested once.
  task automatic test_shared_lines();
    longint unsigned base;
    int uops;
    int line_count;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    min_latency = 20;
    max_latency = 30;
    base = SMALL_BASE + 64'h2010;
    uops = 4;
    void'(make_insn(1, 3, 1, 2, 0, 0, base + longint'(REGB), 0));
    void'(make_insn(0, 3, uops, uops * REGB / 8, 0, 0, base, 0));
    line_count = ((16 + uops * REGB - 1) / LINE_BYTES) + 1;
    run_test("shared_lines_see_older_store");
    $display("  %0d load requests for %0d lines, %0d micro-ops took a shared line, %0d load wait cycles",
             ld_requests, line_count, shared_lines, load_waits);
    require(shared_lines == uops - 1, "a micro-op did not take the line it shares");
    require(ld_requests == line_count, "a shared line was requested twice");
    require(load_waits > 0, "the shared line did not wait for the older store");
  endtask

  // A first reader with no active byte in its last line makes no shared
  // request, so the next micro-op requests its own first line. Only the load
  // whose vl ends with micro-op 0 shares.
  task automatic test_shared_first_reader_inactive();
    insn_c insn;
    int per_reg;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    min_latency = 10;
    max_latency = 30;
    per_reg = REGB / 8;
    insn = make_insn(0, 3, 2, 2 * per_reg, 0, 1, SMALL_BASE + 64'h210, 0);
    for (int e = 0; e < 2 * per_reg; e++) insn.v0[e/8][e%8] = (e >= per_reg);
    void'(make_insn(0, 3, 2, 2 * per_reg, per_reg, 0, SMALL_BASE + 64'h410, 0));
    void'(make_insn(0, 3, 2, per_reg, 0, 0, SMALL_BASE + 64'h610, 0));
    run_test("shared_line_first_reader_inactive");
    require(shared_lines == 1, $sformatf("%0d shared lines, one expected", shared_lines));
  endtask

  // Micro-op 0 stops before or at the line it would share, by a fault and by
  // a fault-only-first trim. Micro-op 1 must not wait for that line.
  task automatic test_shared_line_fault();
    longint unsigned hole;
    int per_reg;
    reset_model();
    map_pages(0);
    hole = (SMALL_BASE >> 12) + 5;
    small_pages.delete(hole);
    per_reg = REGB / 8;
    void'(make_insn(0, 3, 2, 2 * per_reg, 0, 0, (hole << 12) - 64'd16, 0));
    void'(make_insn(0, 3, 2, 2 * per_reg, 0, 0, (hole << 12) + 64'd16, 0));
    void'(make_insn(0, 3, 2, 2 * per_reg, 0, 0, (hole << 12) - 64'd16, 1));
    void'(make_insn(0, 3, 2, 2 * per_reg, 0, 0, (hole << 12) + 64'd16, 1));
    void'(make_insn(0, 3, 2, 2 * per_reg, 0, 0, SMALL_BASE + 64'h10, 0));
    run_test("shared_line_after_fault_in_micro_op_0");
    require(traps == 3 && trims == 1, $sformatf("%0d traps and %0d trims", traps, trims));
  endtask

  // Micro-op 1 is offered 300 cycles after micro-op 0, which has then been
  // written back and left the queue. The shared tag must still hold its line.
  task automatic test_shared_line_late_reader();
    insn_c insn;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    min_latency = 10;
    max_latency = 20;
    insn = make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h810, 0);
    insn.second_delay = 300;
    insn = make_insn(0, 0, 4, 4 * REGB, 0, 0, SMALL_BASE + 64'h1c30, 0);
    insn.second_delay = 300;
    run_test("shared_line_reader_after_write_back");
    require(late_claims >= 2, $sformatf("%0d shared lines claimed late", late_claims));
  endtask

  // A store to a read-only page traps, and the squash comes 30 cycles after
  // its commit. The load behind it has generated micro-op 0, which shares its
  // last line, while micro-op 1 is not offered yet, so the squash releases
  // the reader that never starts.
  task automatic test_shared_line_squash_release();
    longint unsigned page;
    reset_model();
    map_pages(0);
    page = (SMALL_BASE >> 12) + 4;
    small_pages[page].writable = 0;
    ready_percent = 100;
    min_latency = 10;
    max_latency = 20;
    squash_delay = 30;
    void'(make_insn(1, 3, 1, REGB / 8, 0, 0, page << 12, 0));
    begin
      insn_c insn;
      insn = make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h10, 0);
      insn.second_delay = 300;
    end
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h2010, 0));
    run_test("shared_line_released_by_squash");
    require(traps == 1 && share_releases > 0,
            $sformatf("%0d traps and %0d shared lines released", traps, share_releases));
  endtask

  // SPLIT SEGMENT ELEMENT ON TWO FAULTING PAGES
  // Field 0 of a segment has one byte on each of two pages. The first page's
  // fault is reported whenever that page faults, with its own cause, and the
  // second page's only when the first translates.
  function automatic void map_page(longint unsigned va, int kind);
    pte_t pte;
    pte.ppn = 64'h9_0000 + (va >> 12) % 64'h1000;
    pte.readable = 1;
    pte.writable = 1;
    pte.dirty = 1;
    pte.access_fault = (kind == 2);
    // kind 1 leaves the page unmapped, a page fault
    if (kind != 1) small_pages[va>>12] = pte;
  endfunction

  task automatic test_segment_store_split_faults();
    longint unsigned pair[5];
    int first_kind[5];
    int second_kind[5];
    insn_c insn;
    insn_c both_faulting;
    longint unsigned targets[$];
    int expected_traps;
    reset_model();
    map_pages(0);
    // first and second page of each pair: 0 mapped, 1 page fault, 2 access fault
    pair = '{64'h1_0001_4000, 64'h1_0001_8000, 64'h1_0001_c000, 64'h1_0002_0000, 64'h1_0002_4000};
    first_kind = '{2, 1, 2, 0, 1};
    second_kind = '{2, 2, 1, 2, 0};
    foreach (pair[i]) begin
      map_page(pair[i] - PAGE, 0);
      map_page(pair[i], first_kind[i]);
      map_page(pair[i] + PAGE, second_kind[i]);
    end
    expected_traps = 0;
    foreach (pair[i]) begin
      longint unsigned split;
      split = pair[i] + PAGE - 1;
      // vsseg2e16.v at SEW 16, vl 4
      insn = make_segment(1, MOP_UNIT, 2, 1, 1, 4, 0, 0, split, 0, 0, no_targets);
      if (i == 0) both_faulting = insn;
      // vssseg2e16.v with segment 0 split, and with segment 1 split after a
      // segment on a mapped page
      void'(make_segment(1, MOP_STRIDE, 2, 1, 1, 4, 0, 0, split, 64'h40, 0, no_targets));
      void'(make_segment(1, MOP_STRIDE, 2, 1, 1, 4, 0, 0, pair[i] - 64'h10, longint'(PAGE + 64'hf),
                         0, no_targets));
      // vsuxseg2ei32.v, vsuxseg5ei32.v and vsoxseg7ei32.v with index 0 first
      targets.delete();
      for (int e = 0; e < 4; e++) targets.push_back(split + longint'(e * 64'h20));
      void'(make_segment(1, MOP_INDEX_UNORD, 2, 1, 1, 4, 0, 0, split, 0, 2, targets));
      void'(make_segment(1, MOP_INDEX_UNORD, 5, 1, 1, 4, 0, 0, split, 0, 2, targets));
      void'(make_segment(1, MOP_INDEX_ORD, 7, 1, 1, 4, 0, 0, split, 0, 2, targets));
      expected_traps += 6;
    end
    run_test("segment_store_split_element_faults");
    require(both_faulting.stopped && both_faulting.stop_element == 0
            && both_faulting.cause == CAUSE_STORE_ACCESS && both_faulting.tval == 64'h1_0001_4fff,
            "the model does not expect the first page's fault of the split element");
    require(traps == expected_traps, $sformatf("%0d traps, %0d expected", traps, expected_traps));
  endtask

  // SAME BYTES IN ONE STRIDED STORE
  // Elements of a strided store that meet on the same bytes must each be
  // written, in element order. The final memory would look the same if
  // earlier elements were dropped, so the writes themselves are compared
  // with the committed elements. A write holds one element or several
  // elements whose bytes are disjoint, and every element is written whole.
  // The first problem found is returned, or an empty string.
  function automatic string check_element_writes(ref int writes_of[int]);
    int k;
    k = 0;
    foreach (write_log[w]) begin
      logic [LINE_BYTES-1:0] covered;
      int first;
      covered = '0;
      first = k;
      while (k < element_log.size()) begin
        bit fits;
        fits = 1;
        for (int b = 0; b < element_log[k].size; b++) begin
          int offset;
          offset = int'(element_log[k].pa[b] % LINE_BYTES);
          if (element_log[k].pa[b] / LINE_BYTES != write_log[w].line || !write_log[w].strb[offset]
              || covered[offset] || write_log[w].data[8*offset+:8] != element_log[k].value[b]) begin
            fits = 0;
          end
        end
        if (!fits) break;
        for (int b = 0; b < element_log[k].size; b++) begin
          covered[element_log[k].pa[b]%LINE_BYTES] = 1'b1;
        end
        k++;
      end
      if (k == first && k < element_log.size()) begin
        return $sformatf(
            "write %0d to line %0h strobes %0h does not carry element %0d of insn %0d whole", w,
            write_log[w].line, write_log[w].strb, element_log[k].element, element_log[k].insn);
      end
      if (k == first) begin
        return $sformatf("write %0d to line %0h after every element was written", w,
                         write_log[w].line);
      end
      if (covered != write_log[w].strb) begin
        return $sformatf("write %0d to line %0h carries bytes of no element in it", w,
                         write_log[w].line);
      end
      if (writes_of.exists(element_log[first].insn)) writes_of[element_log[first].insn]++;
      else writes_of[element_log[first].insn] = 1;
    end
    if (k != element_log.size()) begin
      return $sformatf("%0d of %0d store elements were never written whole",
                       element_log.size() - k, element_log.size());
    end
    return "";
  endfunction

  task automatic test_strided_store_same_bytes();
    int eew_logs[7];
    longint strides[7];
    bit overlap[7];
    int writes_of[int];
    string problem;
    reset_model();
    map_pages(0);
    // vsse32.v and vsse64.v with stride 0, 1 and -1, and with a stride of one
    // element, whose elements may share a write
    eew_logs = '{2, 2, 3, 3, 3, 2, 3};
    strides = '{0, 1, 0, 1, -1, 4, 8};
    overlap = '{1, 1, 1, 1, 1, 0, 0};
    foreach (strides[i]) begin
      int per_reg;
      longint unsigned base;
      per_reg = REGB >> eew_logs[i];
      // a negative stride starts inside the line and walks down
      base = SMALL_BASE + 9 * PAGE + longint'(i * 64'h100) + (strides[i] < 0 ? 64'h30 : 0);
      void'(make_strided(1, eew_logs[i], (per_reg >= 16) ? 1 : 16 / per_reg, 16, 0, base,
                         strides[i]));
    end
    run_test("strided_store_same_bytes");
    problem = check_element_writes(writes_of);
    require(problem == "", problem);
    foreach (strides[i]) begin
      int expected;
      int got;
      expected = overlap[i] ? 16 : 16 / ELEMS_PER_CYCLE;
      got = writes_of.exists(i) ? writes_of[i] : 0;
      require(got == expected, $sformatf("stride %0d at %0d bytes took %0d writes, %0d expected",
                                         strides[i], 1 << eew_logs[i], got, expected));
    end
  endtask

  // An indexed store whose elements write the same bytes still merges them
  // into one write per batch of element addresses.
  task automatic test_indexed_store_same_bytes();
    longint unsigned targets[$];
    longint unsigned line;
    reset_model();
    map_pages(0);
    line = SMALL_BASE + 9 * PAGE + 64'h800;
    for (int e = 0; e < REGB; e++) targets.push_back(line + 64'h8);
    void'(make_indexed(1, 1, 2, 2, (REGB >= 64) ? 1 : 64 / REGB, 16, 0, line, targets));
    run_test("indexed_store_same_bytes_merged");
    require(st_writes == 16 / ELEMS_PER_CYCLE,
            $sformatf("%0d writes, %0d expected", st_writes, 16 / ELEMS_PER_CYCLE));
  endtask

  // RESET WITH A HELD TRANSLATION
  // A load misses the micro-TLB while the MMU holds mmu_req_ready low, and
  // reset rises with the request still offered. Every handshake output must
  // fall in that first cycle, before the clock edge that resets the unit.
  task automatic test_reset_with_held_translation();
    int waited;
    int held;
    int first_cycle_errors;
    reset_model();
    map_pages(0);
    flush_percent = 0;
    void'(make_insn(0, 3, 2, 2 * REGB / 8, 0, 0, SMALL_BASE + 64'h3010, 0));
    test_name = "reset_with_held_translation";
    if (only_test != "" && only_test != test_name) return;
    reset_dut(3);
    present_next();
    n_uop_valid = uop_presented;
    drive();
    held = 0;
    waited = 0;
    while (held < 3 && waited < 200) begin
      @(negedge clk);
      step();
      n_mmu_req_ready = 1'b0;
      @(posedge clk);
      #1;
      drive();
      waited++;
      held = mmu_req_valid ? held + 1 : 0;
    end
    if (held < 3) fail("no MMU request held before the reset");
    rst = 1'b1;
    #1;
    if (mmu_req_valid) fail("mmu_req_valid high in the first cycle of reset");
    if (mmu_flush_ready) fail("mmu_flush_ready high in the first cycle of reset");
    if (mem_uop.ready) fail("micro-op ready high in the first cycle of reset");
    if (vrf.rd_valid || vrf.wr_valid) fail("register file request in the first cycle of reset");
    if (lbuf.ld_valid || lbuf.st_valid) fail("line buffer request in the first cycle of reset");
    first_cycle_errors = errors;
    reset_model();
    map_pages(0);
    random_element_program(40);
    errors = first_cycle_errors;
    run_test(test_name);
  endtask

  // ONE-CYCLE RESET WITH SHARED LINES
  // Unaligned unit-stride loads pass lines from one register to the next.
  // Reset is held for exactly one clock edge while a micro-op claims a line
  // that has not reached the queue yet, and a second program starts in the
  // first cycle after it.
  int reset_claims;  // claims of a line not yet arrived, sampled at a reset edge

  always @(posedge clk) begin
    if (rst && dut.u_ldq.share_claim && !dut.u_ldq.share_open && !dut.u_ldq.line_shares) begin
      reset_claims++;
    end
  end

  task automatic test_one_cycle_reset_with_shared_lines();
    int waited;
    bit found;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    min_latency = 4;
    max_latency = 12;
    for (int i = 0; i < 8; i++) begin
      void'(make_insn(0, 3, 4, 4 * REGB / 8, 0, 0,
                      SMALL_BASE + longint'(i) * 64'h400 + 64'h10 + longint'(8 * (i % 4)), 0));
    end
    test_name = "one_cycle_reset_with_shared_lines";
    if (only_test != "" && only_test != test_name) return;
    reset_dut(3);
    present_next();
    n_uop_valid = uop_presented;
    drive();
    found = 0;
    waited = 0;
    while (!found && waited < 2000) begin
      @(negedge clk);
      step();
      @(posedge clk);
      #1;
      drive();
      waited++;
      found = dut.u_ldq.share_claim && !dut.u_ldq.share_open && !dut.u_ldq.line_shares;
    end
    if (!found) begin
      $display("FAIL %s: no claim ahead of its line in %0d cycles", test_name, waited);
      failed++;
      return;
    end
    reset_claims = 0;
    reset_model();
    map_pages(0);
    ready_percent = 100;
    for (int i = 0; i < 4; i++) begin
      void'(make_insn(0, 3, 4, 4 * REGB / 8, 0, 0, SMALL_BASE + longint'(i) * 64'h400 + 64'h2010,
                      0));
    end
    random_element_program(40);
    run_test(test_name, 1);
    require(reset_claims == 1, $sformatf("%0d reset edges saw a pending claim, one expected",
                                         reset_claims));
    require(shared_lines > 0, "no line was shared after the reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    if (!$value$plusargs("random_percent=%d", random_percent)) random_percent = 100;
    stop_at_failure = $test$plusargs("stop_at_failure");
    void'($urandom(seed));
    cycle = 0;
    reset_model();
    drive();
    reset_dut(5);

    test_basic();
    test_store_then_load();
    test_load_then_store();
    test_straddle();
    test_faults();
    test_squash();
    test_errors();
    test_edges();
    test_overflow();
    test_tags_full();
    test_random(200, 0, 90, "random_clean");
    test_random(200, 0, 40, "random_backpressure");
    test_random(300, 3, 75, "random_faults");
    test_whole_and_mask();
    test_v0_held();
    test_strided();
    test_gather_eew();
    test_index_emul8();
    test_masked_gather();
    test_scatter_duplicates();
    test_element_faults();
    test_random_elements(200, 0, 85, "random_elements");
    test_random_elements(300, 3, 50, "random_elements_faults");
    test_segment_fields(0, "segment_loads_every_nf");
    test_segment_page_crossing(0, "segment_load_fault_in_mid_segment");
    test_segment_fields(1, "segment_stores_every_nf");
    test_segment_page_crossing(1, "segment_store_fault_in_mid_segment");
    test_random_segments(200, 0, 80, "random_segments");
    test_random_segments(300, 3, 60, "random_segments_faults");
    test_early_writeback();
    test_random_early_writeback(0, "random_early_writeback");
    test_random_early_writeback(3, "random_early_writeback_faults");
    test_shared_lines();
    test_shared_first_reader_inactive();
    test_shared_line_fault();
    test_shared_line_late_reader();
    test_shared_line_squash_release();
    test_segment_store_split_faults();
    test_strided_store_same_bytes();
    test_indexed_store_same_bytes();
    test_reset_with_held_translation();
    test_one_cycle_reset_with_shared_lines();
    // The reset and rate cases print their figures, so they run in a full run alone
    if (only_test == "") begin
      test_reset_mid_traffic(700);
      test_reset_mid_traffic(1500);
      test_rates();
    end

    $display("unit-vlsu: %0d passed, %0d failed, %0d known failing", passed, failed, known);
    if (failed != 0) $fatal(1, "unit-vlsu failed");
    $finish;
  end

endmodule
