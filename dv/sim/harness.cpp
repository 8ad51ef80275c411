#include "harness.h"

#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdio>

#include "Vkok_vpu.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif
#ifdef KOK_SIM_BACKDOOR
#include "Vkok_vpu__Dpi.h"
#include "svdpi.h"
#endif

#ifndef KOK_VLEN
#error "KOK_VLEN must be defined by the build"
#endif
#ifndef KOK_READ_IDS
#error "KOK_READ_IDS must be defined by the build"
#endif
#ifndef KOK_WRITES_OUTSTANDING
#error "KOK_WRITES_OUTSTANDING must be defined by the build"
#endif

namespace kok {

namespace {

constexpr unsigned kResetCycles = 8;
constexpr unsigned kZeroingLimit = 40;  // cycles from reset release to dispatch_ready
constexpr unsigned kMmuLatencyMax = 8;
constexpr unsigned kWrongPathMax = 2;
constexpr unsigned kWrongPathLookahead = 256;
constexpr uint64_t kStallLimit = 200000;  // cycles without a response while one is owed
constexpr uint64_t kSettleLimit = 0;      // status_busy covers register writes, so none may land later
constexpr int kExitFigureMissed = 3;      // every check passed but a target figure was missed

enum CounterIndex {
  CNT_CYCLES = 0,
  CNT_INSTRUCTIONS = 1,
  CNT_TRAPS = 3,
  CNT_HITS = 5,
  CNT_ALLOCATIONS = 8,
  CNT_EVICTIONS = 9,
  CNT_AXI_READS = 12,
  CNT_AXI_WRITES = 13,
  CNT_BUS_ERRORS = 14,
  CNT_TLB_MISSES = 15,
};

const char* kCounterNames[16] = {"cycles",      "instructions", "uops",        "traps",
                                 "lookups",     "hits",         "misses",      "joins",
                                 "allocations", "evictions",    "no_allocate", "all_pinned",
                                 "axi_reads",   "axi_writes",   "bus_errors",  "tlb_misses"};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// SIGNAL ACCESS
template <typename T>
void put_bytes(T& signal, const std::vector<uint8_t>& bytes) {
  T value = 0;
  for (size_t b = 0; b < sizeof(T) && b < bytes.size(); b++) value |= T(bytes[b]) << (8 * b);
  signal = value;
}

template <std::size_t N>
void put_bytes(VlWide<N>& signal, const std::vector<uint8_t>& bytes) {
  for (size_t w = 0; w < N; w++) {
    uint32_t word = 0;
    for (size_t b = 0; b < 4 && 4 * w + b < bytes.size(); b++) word |= uint32_t(bytes[4 * w + b]) << (8 * b);
    signal[w] = word;
  }
}

template <typename T>
void get_bytes(const T& signal, std::vector<uint8_t>& bytes, size_t count) {
  bytes.resize(count);
  for (size_t b = 0; b < count; b++) bytes[b] = uint8_t(uint64_t(signal) >> (8 * b));
}

template <std::size_t N>
void get_bytes(const VlWide<N>& signal, std::vector<uint8_t>& bytes, size_t count) {
  bytes.resize(count);
  for (size_t b = 0; b < count; b++) bytes[b] = uint8_t(signal[b / 4] >> (8 * (b % 4)));
}

template <typename T>
void get_bits(const T& signal, std::vector<uint8_t>& bits, size_t count) {
  bits.resize(count);
  for (size_t b = 0; b < count; b++) bits[b] = (uint64_t(signal) >> b) & 1;
}

template <std::size_t N>
void get_bits(const VlWide<N>& signal, std::vector<uint8_t>& bits, size_t count) {
  bits.resize(count);
  for (size_t b = 0; b < count; b++) bits[b] = (signal[b / 32] >> (b % 32)) & 1;
}

template <std::size_t N>
uint64_t field(const VlWide<N>& signal, size_t lsb, size_t width) {
  uint64_t value = 0;
  for (size_t b = 0; b < width; b++) value |= uint64_t((signal[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return value;
}

}  // namespace

// The model reads zeros from lines whose fills fail and drops its writes to
// lines whose writes fail, which is what the unit sees through the AXI model.
class Harness::ModelView : public PhysMem {
 public:
  ModelView(Harness& harness, SparseMemory& mem) : harness_(harness), mem_(mem) {}
  uint8_t read8(uint64_t pa) override {
    if (harness_.poisoned(pa / AxiMemory::kLineBytes, 1, harness_.options_.read_error_rate)) {
      touched_error_line = true;
      return 0;
    }
    return mem_.read8(pa);
  }
  void write8(uint64_t pa, uint8_t v) override {
    stored_bytes++;
    harness_.axi_->ledger().expect(pa);
    if (harness_.poisoned(pa / AxiMemory::kLineBytes, 2, harness_.options_.write_error_rate)) {
      touched_error_line = true;
      return;
    }
    mem_.write8(pa, v);
  }

  bool touched_error_line = false;  // Spike's values no longer apply
  uint64_t stored_bytes = 0;        // bytes written by the model's vector stores
  bool accessible(uint64_t pa) override { return mem_.accessible(pa); }

 private:
  Harness& harness_;
  SparseMemory& mem_;
};

Harness::Harness(const Options& options) : options_(options), rng_(options.seed) {
  vlenb_ = KOK_VLEN / 8;
  context_.reset(new VerilatedContext);
  if (options_.argc > 0) context_->commandArgs(options_.argc, options_.argv);
  context_->randReset(2);
  context_->randSeed(int(options_.seed & 0x7fffffff));
  context_->debug(0);
  context_->fatalOnError(false);
  top_.reset(new Vkok_vpu(context_.get()));

  AxiConfig axi;
  axi.beat_bytes = sizeof(top_->axi_rdata);
  axi.read_ids = KOK_READ_IDS;
  axi.writes_outstanding = KOK_WRITES_OUTSTANDING;
  axi.latency = options_.latency;
  axi.backpressure = options_.backpressure;
  axi.read_error = [this](uint64_t line) { return poisoned(line, 1, options_.read_error_rate); };
  axi.write_error = [this](uint64_t line) { return poisoned(line, 2, options_.write_error_rate); };
  axi_.reset(new AxiMemory(axi, dut_mem_, rng_));

  dut_mem_.set_range(options_.mem_base, options_.mem_size);
  model_mem_.set_range(options_.mem_base, options_.mem_size);
  dut_mmu_.reset(new Sv39(dut_mem_));
  model_view_.reset(new ModelView(*this, model_mem_));
  model_mmu_.reset(new Sv39(model_mem_));
  spike_mmu_.reset(new Sv39(model_mem_));
  Config config{KOK_VLEN};
  model_.reset(new Model(config, *model_view_, *model_mmu_));
  model_->set_full_isa(options_.full_isa);

#if VM_TRACE
  if (!options_.vcd.empty()) {
    context_->traceEverOn(true);
    vcd_.reset(new VerilatedVcdC);
    top_->trace(vcd_.get(), 99);
    vcd_->open(options_.vcd.c_str());
  }
#endif
}

Harness::~Harness() {
#if VM_TRACE
  if (vcd_) vcd_->close();
#endif
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

bool Harness::poisoned(uint64_t line, uint64_t salt, double rate) const {
  if (rate <= 0) return false;
  uint64_t x = line * 0x9e3779b97f4a7c15ull ^ (options_.seed + salt) * 0xc2b2ae3d27d4eb4full;
  x ^= x >> 31;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 29;
  return double(x >> 11) / double(1ull << 53) < rate;
}

void Harness::fail(const std::string& reason) {
  std::string text = "cycle " + std::to_string(cycle_) + ": " + reason;
  if (failure_.empty()) failure_ = text;
  failures_++;
  if (options_.keep_going && failures_ <= 20) std::printf("kok_sim: error %s\n", text.c_str());
}

bool Harness::stopped() const { return hung_ || assertion_failed_ || (!failure_.empty() && !options_.keep_going); }

// SETUP
std::string Harness::load() {
  dut_mem_.clear();
  model_mem_.clear();
  std::string error = load_elf(options_.elf, dut_mem_, image_);
  if (error.empty()) error = load_elf(options_.elf, model_mem_, image_);
  dut_mem_.take_dirty();
  model_mem_.take_dirty();
  return error;
}

void Harness::restart() {
  load();
  model_->reset();
  model_view_->touched_error_line = false;
  model_view_->stored_bytes = 0;
  axi_->reset();
  spike_regs_.assign(32, std::vector<uint8_t>(vlenb_, 0));
  spike_bytes_.clear();
  spike_checks_ = !options_.model_only;
  next_ = 0;
  pending_.clear();
  slot_ = DispatchSlot();
  wrong_path_.clear();
  epoch_ = false;
  vxsat_ = false;
  gap_ = 0;
  memory_since_quiet_ = false;
  flush_needed_ = false;
  compare_needed_ = false;
  must_compare_ = false;
  probe_sent_ = false;
  region_ = 0;
  invalidates_.clear();
  flush_valid_ = false;
  mmu_busy_ = false;
  mmu_context_valid_ = false;
  tours_.clear();
  for (auto& count : trace_events_) count = 0;
  for (auto& count : tour_classes_) count = 0;
  tours_replaced_ = 0;
  held_ = Sample();
  responses_ = traps_ = mmu_requests_ = 0;
  bus_errors_seen_ = 0;
  errors_base_ = axi_->errors_sent().size();
  errors_reported_.assign(errors_base_, true);
  settle_since_ = UINT64_MAX;
  last_memory_response_ = 0;
  axi_base_ = axi_->counts();
  dispatch_ready_seen_ = false;
}

// CYCLE
void Harness::drive_inputs() {
  top_->rst = in_reset_;

  // DISPATCH
  if (!in_reset_) advance_player();
  top_->dispatch_valid = slot_.valid;
  top_->dispatch_insn = slot_.payload.insn;
  top_->dispatch_rs1 = slot_.payload.rs1;
  top_->dispatch_rs2 = slot_.payload.rs2;
  top_->dispatch_vtype = slot_.payload.vtype;
  top_->dispatch_vill = slot_.payload.vill;
  top_->dispatch_vl = slot_.payload.vl;
  top_->dispatch_vstart = slot_.payload.vstart;
  top_->dispatch_vxrm = slot_.payload.vxrm;
  top_->dispatch_epoch = slot_.epoch;

  // RESPONSE
  // A response offered in this cycle for the first time may be held back for
  // a whole stall, so the unit must keep it and go on working behind it.
  bool new_offer = !in_reset_ && top_->resp_valid && !held_.resp;
  if (in_reset_) resp_stall_until_ = 0;
  if (new_offer && options_.resp_stall_cycles > 0 && chance(options_.resp_stall_rate))
    resp_stall_until_ = cycle_ + options_.resp_stall_cycles;
  resp_ready_ = !in_reset_ && cycle_ >= resp_stall_until_ && !chance(options_.backpressure);
  top_->resp_ready = resp_ready_;

  // MMU
  // A request offered for the first time may be held back for a whole
  // stall, like a response.
  bool new_request = !in_reset_ && top_->mmu_req_valid && !held_.mmu;
  if (in_reset_) mmu_stall_until_ = 0;
  if (new_request && options_.mmu_stall_cycles > 0 && chance(options_.mmu_stall_rate))
    mmu_stall_until_ = cycle_ + options_.mmu_stall_cycles;
  mmu_req_ready_ = !in_reset_ && !mmu_busy_ && cycle_ >= mmu_stall_until_ && !chance(options_.backpressure);
  top_->mmu_req_ready = mmu_req_ready_;
  bool answer = !in_reset_ && mmu_busy_ && cycle_ >= mmu_answer_at_;
  top_->mmu_resp_valid = answer;
  top_->mmu_resp_ppn = answer ? mmu_walk_.ppn : 0;
  top_->mmu_resp_size = answer ? mmu_walk_.size : 0;
  top_->mmu_resp_readable = answer && mmu_walk_.readable;
  top_->mmu_resp_writable = answer && mmu_walk_.writable;
  top_->mmu_resp_fault = answer ? mmu_walk_.fault : 0;
  if (answer) mmu_busy_ = false;
  mmu_answered_ = answer;
  if (!in_reset_ && random_requests_ && !flush_valid_ && chance(options_.flush_rate)) flush_valid_ = true;
  top_->mmu_flush_valid = flush_valid_ && !in_reset_;

  // INVALIDATE
  // Half of the random invalidates name the line of the latest AR, so they
  // meet reads in flight and lines just filled.
  if (!in_reset_ && random_requests_ && invalidates_.empty() && chance(options_.flush_rate)) {
    if (last_read_line_ != UINT64_MAX && chance(0.5)) invalidates_.push_back({last_read_line_, false});
    else invalidates_.push_back({0, true});
  }
  bool inval = !in_reset_ && !invalidates_.empty();
  top_->inval_valid = inval;
  top_->inval_line = inval ? invalidates_.front().line : 0;
  top_->inval_all = inval && invalidates_.front().all;

  // AXI
  AxiResponse idle;
  idle.rdata.assign(sizeof(top_->axi_rdata), 0);
  const AxiResponse& r = in_reset_ ? idle : axi_->drive(cycle_);
  top_->axi_awready = r.awready;
  top_->axi_wready = r.wready;
  top_->axi_bvalid = r.bvalid;
  top_->axi_bid = r.bid;
  top_->axi_bresp = r.bresp;
  top_->axi_arready = r.arready;
  top_->axi_rvalid = r.rvalid;
  top_->axi_rid = r.rid;
  put_bytes(top_->axi_rdata, r.rdata);
  top_->axi_rresp = r.rresp;
  top_->axi_rlast = r.rlast;

  top_->counter_index = counter_index_;
}

void Harness::sample_and_clock() {
  // Simulation time is the cycle number, so assertion messages name the cycle.
  context_->time(cycle_);
  top_->clk = 0;
  top_->eval();
#if VM_TRACE
  if (vcd_) vcd_->dump(2 * cycle_);
#endif

  Sample& s = s_;
  s.dispatch_ready = top_->dispatch_ready;
  s.inval_ready = top_->inval_ready;
  s.dispatch_fire = top_->dispatch_valid && top_->dispatch_ready;
  s.resp_valid = top_->resp_valid;
  s.resp_fire = top_->resp_valid && top_->resp_ready;
  s.mmu_req_valid = top_->mmu_req_valid;
  s.mmu_req_fire = top_->mmu_req_valid && top_->mmu_req_ready;
  s.flush_fire = top_->mmu_flush_valid && top_->mmu_flush_ready;
  s.inval_fire = top_->inval_valid && top_->inval_ready;
  s.resp_kind = top_->resp_kind;
  s.resp_data = top_->resp_data;
  s.resp_cause = top_->resp_cause;
  s.resp_vstart = top_->resp_vstart;
  s.resp_tval = top_->resp_tval;
  s.resp_vxsat = top_->resp_vxsat;
  s.mmu_vpn = top_->mmu_req_vpn;
  s.mmu_store = top_->mmu_req_store;
  s.busy = top_->status_busy;
  s.stores_pending = top_->status_stores_pending;
  s.loads_pending = top_->status_loads_pending;
  s.bus_error_valid = top_->bus_error_valid;
  s.bus_error_write = top_->bus_error_write;
  s.bus_error_addr = top_->bus_error_addr;
  for (unsigned t = 0; t < 4; t++) {
    Sample::TraceEvent& e = s.trace[t];
    e.valid = (top_->trace_valid >> t) & 1;
    e.kind = (top_->trace_kind >> (2 * t)) & 3;
    e.line = field(top_->trace_line, 50 * t, 50);
    e.touch = (top_->trace_touch >> (16 * t)) & 0xffff;
    e.temporal = (top_->trace_temporal >> t) & 1;
  }
  s.counter_value = top_->counter_value;
  s.issue = false;
  s.write = false;
#ifdef KOK_SIM_BACKDOOR
  if (svScope scope = svGetScopeFromName("TOP.kok_vpu.u_backdoor")) {
    svBit issue = 0;
    svBit write = 0;
    svSetScope(scope);
    kok_backdoor_activity(&issue, &write);
    s.issue = issue;
    s.write = write;
  }
#endif

  AxiRequest& a = s.axi;
  a.awvalid = top_->axi_awvalid;
  a.awid = top_->axi_awid;
  a.awaddr = top_->axi_awaddr;
  a.awlen = top_->axi_awlen;
  a.awsize = top_->axi_awsize;
  a.awburst = top_->axi_awburst;
  a.awlock = top_->axi_awlock;
  a.awcache = top_->axi_awcache;
  a.awprot = top_->axi_awprot;
  a.wvalid = top_->axi_wvalid;
  get_bytes(top_->axi_wdata, a.wdata, sizeof(top_->axi_rdata));
  get_bits(top_->axi_wstrb, a.wstrb, sizeof(top_->axi_rdata));
  a.wlast = top_->axi_wlast;
  a.bready = top_->axi_bready;
  a.arvalid = top_->axi_arvalid;
  a.arid = top_->axi_arid;
  a.araddr = top_->axi_araddr;
  a.arlen = top_->axi_arlen;
  a.arsize = top_->axi_arsize;
  a.arburst = top_->axi_arburst;
  a.arlock = top_->axi_arlock;
  a.arcache = top_->axi_arcache;
  a.arprot = top_->axi_arprot;
  a.rready = top_->axi_rready;

  if (in_reset_) check_reset_outputs();

  top_->clk = 1;
  top_->eval();
#if VM_TRACE
  if (vcd_) vcd_->dump(2 * cycle_ + 1);
#endif

  // An assertion of the design stops the run after its message.
  if (context_->gotError() && !assertion_failed_) {
    fail("assertion failed in the design, see the %Error line above");
    assertion_failed_ = true;
  }
}

void Harness::check_reset_outputs() {
  // The trace and bus error pulses have no ready, and in the first cycle of
  // a reset they may still report an event of the cycle before it, so only
  // they are left out of that cycle.
  const Sample& s = s_;
  const AxiRequest& a = s.axi;
  bool first = cycle_ == reset_started_;
  struct {
    const char* name;
    bool high;
  } outputs[] = {{"dispatch_ready", s.dispatch_ready},
                 {"resp_valid", s.resp_valid},
                 {"mmu_req_valid", s.mmu_req_valid},
                 {"mmu_flush_ready", top_->mmu_flush_ready != 0},
                 {"inval_ready", s.inval_ready},
                 {"axi_awvalid", a.awvalid},
                 {"axi_wvalid", a.wvalid},
                 {"axi_bready", a.bready},
                 {"axi_arvalid", a.arvalid},
                 {"axi_rready", a.rready},
                 {"trace_valid", !first && top_->trace_valid != 0},
                 {"bus_error_valid", !first && s.bus_error_valid}};
  std::string high;
  for (auto& output : outputs)
    if (output.high) high += (high.empty() ? "" : ", ") + std::string(output.name);
  if (!high.empty())
    fail(high + " high in cycle " + std::to_string(cycle_ - reset_started_ + 1) + " of the reset raised at cycle " +
         std::to_string(reset_started_));
}

void Harness::process_transfers() {
  const Sample& s = s_;
  if (in_reset_) return;

  // RESET RELEASE
  if (!dispatch_ready_seen_) {
    if (s.dispatch_ready) {
      dispatch_ready_seen_ = true;
      if (!slot_.valid || !slot_.probe) fail("the reset probe was not offered when dispatch_ready rose");
    } else if (cycle_ - reset_released_ >= kZeroingLimit) {
      fail("dispatch_ready still low " + std::to_string(kZeroingLimit) + " cycles after reset");
    }
    if (s.inval_ready && !dispatch_ready_seen_ && cycle_ == reset_released_)
      fail("inval_ready high in the first cycle after reset, during register zeroing");
  }

  // DISPATCH
  if (s.dispatch_ready && s.resp_valid && s.resp_kind == RESP_TRAP)
    fail("dispatch_ready high while a trap response is offered");
  if (s.dispatch_fire) {
    if (slot_.junk) discarded_++;
    if (region_ != 0 && !slot_.junk && !slot_.probe) {
      if (!region_started_) region_start_ = cycle_;
      region_started_ = true;
      region_dispatches_++;
    }
    slot_.valid = false;
    last_dispatch_cycle_ = cycle_;
    if (!wrong_path_.empty()) {
      slot_ = wrong_path_.front();
      wrong_path_.pop_front();
    }
  }

  // HELD UNTIL ACCEPTED
  bool resp_valid = s.resp_valid;
  if (held_.resp && (!resp_valid || s.resp_kind != held_.resp_kind || s.resp_data != held_.resp_data ||
                     s.resp_cause != held_.resp_cause || s.resp_vstart != held_.resp_vstart ||
                     s.resp_tval != held_.resp_tval || s.resp_vxsat != held_.resp_vxsat))
    fail("resp_valid or a response field changed before resp_ready");
  if (held_.mmu && (!s.mmu_req_valid || s.mmu_vpn != held_.mmu_vpn || s.mmu_store != held_.mmu_store))
    fail("mmu_req_valid or its payload changed before mmu_req_ready");
  held_ = s;
  held_.resp = resp_valid && !s.resp_fire;
  held_.mmu = s.mmu_req_valid && !s.mmu_req_fire;

  // RESPONSE
  if (s.resp_fire) check_response();
  else if (!pending_.empty() && cycle_ - std::max(pending_.front().dispatched_at, last_response_) > kStallLimit) {
    const Expected& oldest = pending_.front();
    std::string what = oldest.event == SIZE_MAX ? "the reset probe"
                                                : "log line " + std::to_string(log_.events[oldest.event].line) + " (" +
                                                      hex(log_.events[oldest.event].insn) + ")";
    fail("no response for " + std::to_string(kStallLimit) + " cycles to " + what + ", dispatched at cycle " +
         std::to_string(oldest.dispatched_at) + ", with " + std::to_string(pending_.size()) + " owed, " +
         std::to_string(axi_->reads_in_flight()) + " AXI reads in flight" +
         (axi_->writes_in_flight() ? " and writes in flight" : " and no writes"));
    hung_ = true;
  }
  if (!pending_.empty() || s.busy || slot_.valid) region_quiet_since_ = cycle_ + 1;

  // MMU
  if (s.mmu_req_valid && mmu_busy_) fail("second MMU request raised before the response to the first");
  if (s.mmu_req_valid && mmu_answered_) fail("MMU request raised in the cycle of the response to the previous one");
  if (s.mmu_req_fire) {
    mmu_requests_++;
    Walk w = dut_mmu_->walk(s.mmu_vpn, s.mmu_store);
    mmu_walk_ = w;
    if (!w.ok && w.fault == 0) mmu_walk_.fault = 1;
    mmu_busy_ = true;
    mmu_answer_at_ = cycle_ + 1 + std::uniform_int_distribution<unsigned>(0, kMmuLatencyMax - 1)(rng_);
  }
  if (s.flush_fire) {
    if (mmu_busy_) fail("MMU flush accepted while a translation is in progress");
    flush_valid_ = false;
    flushes_++;
  }

  // INVALIDATE
  if (s.inval_fire) invalidates_.pop_front();

  // AXI
  if (s.axi.arvalid && top_->axi_arready) last_read_line_ = s.axi.araddr / AxiMemory::kLineBytes;
  std::string error = axi_->observe(s.axi, cycle_);
  if (!error.empty()) fail("AXI: " + error);

  // PENDING FLAGS
  // Once every vector memory instruction has responded in an earlier cycle,
  // a low flag means that none of its transactions is left on the bus. A
  // transfer that completes in this cycle is already gone from the model.
  if (!memory_unresponded() && last_memory_response_ < cycle_) {
    if (!s.loads_pending && (axi_->reads_in_flight() > 0 || s.axi.arvalid))
      fail("status_loads_pending low with a read outstanding and every vector memory instruction responded");
    if (!s.stores_pending && (axi_->writes_in_flight() || s.axi.awvalid || s.axi.wvalid))
      fail("status_stores_pending low with a write outstanding and every vector memory instruction responded");
  }

  // BUS ERRORS
  // Every failed transaction gets exactly one pulse, at or after its first
  // error beat or its error B.
  const auto& sent = axi_->errors_sent();
  errors_reported_.resize(sent.size(), false);
  if (s.bus_error_valid) {
    bus_errors_seen_++;
    bool matched = false;
    for (size_t i = errors_base_; i < sent.size() && !matched; i++)
      if (!errors_reported_[i] && sent[i].line == s.bus_error_addr / AxiMemory::kLineBytes &&
          sent[i].write == s.bus_error_write) {
        errors_reported_[i] = true;
        matched = true;
      }
    if (!matched)
      fail(std::string("bus error pulse for a ") + (s.bus_error_write ? "write" : "read") + " of " +
           hex(s.bus_error_addr) + " with no unreported error response");
  }
  if (!axi_->errors_sent().empty() && spike_checks_) {
    spike_checks_ = false;
    spike_bytes_.clear();
  }

  // REGION FIGURES
  joins_now_ = s.counter_value;
  if (region_ != 0) {
    if (s.issue && !region_issued_) {
      region_issued_ = true;
      region_first_issue_ = cycle_;
    }
    if (s.write) {
      region_wrote_ = true;
      region_last_write_ = cycle_;
    }
    if (s.axi.arvalid && top_->axi_arready && region_lines_.count(s.axi.araddr / AxiMemory::kLineBytes))
      region_range_reads_++;
    for (const Sample::TraceEvent& e : s.trace) {
      if (e.valid && e.kind == 1 && region_lines_.count(e.line)) region_range_hits_++;
    }
    if (options_.mark_no_memory.count(region_) && ((s.axi.arvalid && top_->axi_arready) ||
                                                   (s.axi.awvalid && top_->axi_awready)))
      fail("region " + std::to_string(region_) + " must not access memory but " +
           (s.axi.arvalid ? "reads " + hex(s.axi.araddr) : "writes " + hex(s.axi.awaddr)));
  }

  // TRACE
  // A drop never shares a cycle with a fill, and status_busy stays high
  // while a line is still to be dropped, so it was high in the drop's cycle.
  if (!in_reset_ && s.trace[0].valid && !s.trace[1].valid && !last_busy_)
    fail("drop of line " + hex(s.trace[0].line << 6) + " traced with status_busy low in its cycle");

  // Events of one cycle concern distinct lines, so the slots are taken in
  // any order.
  for (const Sample::TraceEvent& e : s.trace) {
    if (!e.valid) continue;
    if (e.kind < 3) trace_events_[e.kind]++;
    auto it = tours_.find(e.line);
    if (e.kind == 0) {
      if (it != tours_.end()) tours_replaced_++;
      tours_[e.line] = {e.touch, e.temporal};
    } else if (e.kind == 1 || e.kind == 2) {
      if (it == tours_.end()) {
        fail("trace " + std::string(e.kind == 1 ? "hit" : "eviction") + " of line " + hex(e.line << 6) +
             " that was never allocated");
      } else {
        if ((it->second.touch & ~e.touch) != 0) fail("trace touch bitmap lost bits within a tour");
        it->second = {e.touch, e.temporal};
        if (e.kind == 2) {
          bool spatial = __builtin_popcount(e.touch) > 1;
          tour_classes_[(e.temporal ? 2 : 0) + (spatial ? 1 : 0)]++;
          tours_.erase(it);
        }
      }
    } else {
      fail("trace_kind 3 is not defined");
    }
  }

  last_busy_ = s.busy;
  last_stores_pending_ = s.stores_pending;
  last_loads_pending_ = s.loads_pending;
}

// CORE PLAYER
bool Harness::unit_idle() const {
  return pending_.empty() && !slot_.valid && wrong_path_.empty() && !last_busy_ && last_dispatch_cycle_ < cycle_;
}

bool Harness::memory_unresponded() const {
  for (auto& p : pending_)
    if (p.event != SIZE_MAX && is_vector_memory(log_.events[p.event].insn)) return true;
  return false;
}

bool Harness::translate(const Context& context, Sv39& mmu, uint64_t va, bool store, uint64_t& pa) {
  mmu.set_satp(context.satp);
  mmu.set_mode(context.priv, context.sum, context.mxr);
  bool bare = context.priv == 3 || (context.satp >> 60) == 0;
  if (bare) {
    pa = va;
    return true;
  }
  Walk w = mmu.walk((va >> 12) & ((1ull << 27) - 1), store);
  if (!w.ok || w.fault != 0) return false;
  unsigned low_bits = 12 + 9 * w.size;
  pa = ((w.ppn << 12) & ~((1ull << low_bits) - 1)) | (va & ((1ull << low_bits) - 1));
  return true;
}

bool Harness::apply_store(const Event& e) {
  // A scalar store waits for the responses of the older vector memory
  // instructions, then for both pending flags sampled after the last of
  // them, and invalidates its lines before the next vector instruction.
  // Overlap is not tracked, so every older vector memory instruction counts.
  if (memory_since_quiet_) {
    if (memory_unresponded() || last_memory_response_ + 1 >= cycle_) return false;
    if (last_loads_pending_ || last_stores_pending_) return false;
    memory_since_quiet_ = false;
  }
  for (auto& w : e.stores) {
    for (unsigned b = 0; b < w.size; b++) {
      uint64_t pa;
      if (!translate(e.context, *spike_mmu_, w.va + b, true, pa)) {
        fail("log line " + std::to_string(e.line) + ": scalar store to " + hex(w.va) + " does not translate");
        return true;
      }
      uint8_t byte = uint8_t(w.value >> (8 * b));
      dut_mem_.write8(pa, byte);
      model_mem_.write8(pa, byte);
      if (spike_checks_) spike_bytes_[pa] = byte;
      uint64_t line = pa / AxiMemory::kLineBytes;
      if (invalidates_.empty() || invalidates_.back().all || invalidates_.back().line != line)
        invalidates_.push_back({line, false});
    }
  }
  return true;
}

bool Harness::context_ready(const Event& e) {
  if (mmu_context_valid_ && e.context == mmu_context_ && !flush_needed_) return true;
  if (!unit_idle()) return false;
  if (flush_valid_) return false;
  if (mmu_context_valid_) {
    flush_valid_ = true;  // the flush completes before the next dispatch
    flush_needed_ = false;
    mmu_context_ = e.context;
    dut_mmu_->set_satp(e.context.satp);
    dut_mmu_->set_mode(e.context.priv, e.context.sum, e.context.mxr);
    return false;
  }
  mmu_context_ = e.context;
  mmu_context_valid_ = true;
  flush_needed_ = false;
  dut_mmu_->set_satp(e.context.satp);
  dut_mmu_->set_mode(e.context.priv, e.context.sum, e.context.mxr);
  return true;
}

void Harness::advance_player() {
  if (stopped()) return;

  // RESET PROBE
  // A vl = 0 vadd.vv, an inval_all and an MMU flush are offered from the
  // first cycle after reset, so each is taken in the first cycle its port
  // allows.
  if (!probe_sent_) {
    probe_sent_ = true;
    slot_ = DispatchSlot();
    slot_.valid = true;
    slot_.probe = true;
    slot_.payload = Dispatch{0x02208057u /* vadd.vv v0, v2, v1 */, 0, 0, 0, false, 0, 0, 0};
    slot_.epoch = epoch_;
    start_write_accounting(slot_.payload.insn);
    Response predicted = model_->execute(slot_.payload);
    pending_.push_back({SIZE_MAX, predicted, cycle_});
    invalidates_.push_back({0, true});
    flush_valid_ = true;
    return;
  }

  if (compare_needed_ && unit_idle() && axi_->idle()) {
    if (!compare_idle_state(must_compare_ ? "trap or step" : "idle point")) {
      must_compare_ = true;
      return;
    }
    compare_needed_ = false;
    must_compare_ = false;
  }

  while (next_ < log_.events.size() && !stopped()) {
    const Event& e = log_.events[next_];
    if (e.kind == EV_STORE) {
      if (!apply_store(e)) return;
      compare_needed_ = true;
    } else if (e.kind == EV_CONTEXT) {
      flush_needed_ = true;
    } else if (e.kind == EV_MARK) {
      // Regions start and end with the unit idle, and no gap is left
      // between their dispatches.
      if (!unit_idle() || !axi_->idle() || !invalidates_.empty()) return;
      close_region();
      open_region(e);
    } else if (e.kind == EV_VXSAT_READ || e.kind == EV_VXSAT_WRITE) {
      if (!pending_.empty()) return;
      if (e.kind == EV_VXSAT_READ && spike_checks_ && e.vxsat != vxsat_)
        fail("log line " + std::to_string(e.line) + ": vxsat read as " + std::to_string(e.vxsat) +
             " on Spike but the unit's responses accumulate " + std::to_string(vxsat_));
      if (e.kind == EV_VXSAT_WRITE) vxsat_ = e.vxsat;
    } else {
      if (!dispatch_event(next_)) return;
      next_++;
      return;  // one dispatch per cycle
    }
    next_++;
  }
}

bool Harness::dispatch_event(size_t index) {
  const Event& e = log_.events[index];
  if (slot_.valid || !wrong_path_.empty()) return false;

  // The core waits for a trap or a fault-only-first response before going on.
  for (auto& p : pending_)
    if (p.event != SIZE_MAX && (log_.events[p.event].trap || p.model.kind == RESP_TRAP ||
                                is_fault_only_first(log_.events[p.event].insn) ||
                                (options_.scalar_wait && p.model.kind == RESP_SCALAR)))
      return false;
  if (must_compare_) return false;
  if (!invalidates_.empty()) return false;
  if (is_vector_memory(e.insn) && !context_ready(e)) return false;
  if (flush_valid_) return false;
  if (gap_ > 0) {
    gap_--;
    return false;
  }
  gap_ = region_ == 0 && chance(0.3) ? std::uniform_int_distribution<unsigned>(1, 4)(rng_) : 0;

  // INDEXED ELEMENTS OF A REGION
  // Active elements are counted from the model's v0 before the instruction,
  // and only for an instruction that the model predicts to complete.
  bool indexed_load = is_vector_load(e.insn) && ((e.insn >> 26) & 1) == 1;
  uint64_t indexed_active = 0;
  if (region_ != 0 && indexed_load) {
    bool masked = ((e.insn >> 25) & 1) == 0;
    for (uint32_t i = e.vstart; i < e.vl; i++)
      if (!masked || ((model_->vreg(0)[i / 8] >> (i % 8)) & 1)) indexed_active++;
  }

  // LOAD BYTES OF A REGION
  // Active elements times EEW times fields, from the model's v0 before the
  // instruction, for the read-port figure.
  uint64_t load_bytes = 0;
  if (region_ != 0 && is_vector_load(e.insn)) {
    unsigned mop = (e.insn >> 26) & 3;
    unsigned lumop = (e.insn >> 20) & 31;
    unsigned fields = ((e.insn >> 29) & 7) + 1;
    unsigned width = (e.insn >> 12) & 7;
    unsigned eew = width == 0 ? 8 : width == 5 ? 16 : width == 6 ? 32 : 64;
    if (mop & 1) eew = 8u << ((e.vtype >> 3) & 3);  // indexed data at SEW
    bool masked = ((e.insn >> 25) & 1) == 0;
    if (mop == 0 && lumop == 8) {
      load_bytes = uint64_t(fields) * vlenb_;
    } else if (mop == 0 && lumop == 0xb) {
      load_bytes = (uint64_t(e.vl) + 7) / 8;
    } else {
      uint32_t end = e.vl_written ? e.new_vl : e.vl;
      for (uint32_t i = e.vstart; i < end; i++)
        if (!masked || ((model_->vreg(0)[i / 8] >> (i % 8)) & 1)) load_bytes += uint64_t(fields) * eew / 8;
    }
  }

  // MODEL PREDICTION
  Dispatch d{e.insn, e.rs1, e.rs2, e.vtype, e.vill, e.vl, e.vstart, e.vxrm};
  model_mmu_->set_satp(e.context.satp);
  model_mmu_->set_mode(e.context.priv, e.context.sum, e.context.mxr);
  start_write_accounting(d.insn);
  Response predicted = model_->execute(d);
  if (predicted.kind == RESP_DONE) region_indexed_elements_ += indexed_active;
  if (predicted.kind == RESP_DONE || predicted.kind == RESP_VL) region_load_bytes_ += load_bytes;
  if (model_view_->touched_error_line && spike_checks_) {
    spike_checks_ = false;
    spike_bytes_.clear();
  }
  compare_model_with_spike(e, predicted);

  slot_ = DispatchSlot();
  slot_.valid = true;
  slot_.payload = d;
  slot_.epoch = epoch_;
  pending_.push_back({index, predicted, cycle_});
  if (dispatched_ == 0) first_dispatch_ = cycle_;
  dispatched_++;
  if (!e.trap && e.vl > e.vstart) elements_ += (e.vl_written ? e.new_vl : e.vl) - e.vstart;
  if (is_vector_memory(e.insn)) memory_since_quiet_ = true;
  compare_needed_ = true;
  must_compare_ = options_.step;
  if (predicted.kind == RESP_TRAP && options_.wrong_path) schedule_wrong_path(index);
  return true;
}

void Harness::schedule_wrong_path(size_t index) {
  if (!chance(0.5)) return;
  unsigned count = std::uniform_int_distribution<unsigned>(1, kWrongPathMax)(rng_);
  for (size_t i = index + 1; i < log_.events.size() && i <= index + kWrongPathLookahead && count > 0; i++) {
    const Event& e = log_.events[i];
    if (e.kind != EV_VECTOR) continue;
    DispatchSlot junk;
    junk.valid = true;
    junk.junk = true;
    junk.payload = Dispatch{e.insn, e.rs1, e.rs2, e.vtype, e.vill, e.vl, e.vstart, e.vxrm};
    junk.epoch = epoch_;
    wrong_path_.push_back(junk);
    count--;
  }
}

void Harness::check_response() {
  const Sample& s = s_;
  responses_++;
  last_response_ = cycle_;
  if (pending_.empty()) {
    fail("response with no instruction outstanding (kind " + std::to_string(s.resp_kind) + ")");
    return;
  }
  Expected x = pending_.front();
  pending_.pop_front();
  if (x.event != SIZE_MAX && is_vector_memory(log_.events[x.event].insn)) last_memory_response_ = cycle_;
  const Response& m = x.model;
  std::string where = x.event == SIZE_MAX ? std::string("reset probe")
                                          : "log line " + std::to_string(log_.events[x.event].line) + " (" +
                                                hex(log_.events[x.event].insn) + ")";
  char got[200];
  std::snprintf(got, sizeof got, "kind %u data %s cause %u vstart %u tval %s vxsat %u", s.resp_kind,
                hex(s.resp_data).c_str(), s.resp_cause, s.resp_vstart, hex(s.resp_tval).c_str(), s.resp_vxsat);

  // UNUSED FIELDS ARE ZERO
  bool trap = s.resp_kind == RESP_TRAP;
  bool data = s.resp_kind == RESP_SCALAR || s.resp_kind == RESP_VL;
  if ((!data && s.resp_data != 0) || (!trap && (s.resp_cause || s.resp_vstart || s.resp_tval)))
    fail(where + ": response has a nonzero unused field: " + got);

  // AGAINST THE MODEL
  bool model_data = m.kind == RESP_SCALAR || m.kind == RESP_VL;
  bool model_trap = m.kind == RESP_TRAP;
  if (unsigned(m.kind) != s.resp_kind || (model_data && m.data != s.resp_data) ||
      (model_trap && (m.cause != s.resp_cause || m.vstart != s.resp_vstart || m.tval != s.resp_tval)) ||
      m.vxsat != s.resp_vxsat) {
    char want[200];
    std::snprintf(want, sizeof want, "kind %u data %s cause %u vstart %u tval %s vxsat %u", unsigned(m.kind),
                  hex(model_data ? m.data : 0).c_str(), model_trap ? m.cause : 0, model_trap ? m.vstart : 0,
                  hex(model_trap ? m.tval : 0).c_str(), m.vxsat);
    fail(where + ": response " + got + ", model expects " + want);
  }

  // AGAINST SPIKE
  if (x.event != SIZE_MAX && spike_checks_) {
    const Event& e = log_.events[x.event];
    if (e.trap) {
      if (!trap || s.resp_cause != e.cause || s.resp_vstart != e.trap_vstart || s.resp_tval != e.tval)
        fail(where + ": response " + got + ", Spike traps with cause " + std::to_string(e.cause) + " vstart " +
             std::to_string(e.trap_vstart) + " tval " + hex(e.tval));
    } else if (trap) {
      fail(where + ": response " + got + ", Spike does not trap");
    } else if (e.x_written && (s.resp_kind != RESP_SCALAR || s.resp_data != e.x_value)) {
      fail(where + ": response " + got + ", Spike writes x" + std::to_string(e.rd) + " = " + hex(e.x_value));
    } else if (e.vl_written && (s.resp_kind != RESP_VL || s.resp_data != e.new_vl)) {
      fail(where + ": response " + got + ", Spike trims vl to " + std::to_string(e.new_vl));
    } else if (!e.vl_written && s.resp_kind == RESP_VL) {
      fail(where + ": response " + got + ", Spike keeps vl");
    }
    if (s.resp_vxsat != e.vxsat)
      fail(where + ": resp_vxsat " + std::to_string(s.resp_vxsat) + ", Spike " + (e.vxsat ? "sets" : "does not set") +
           " vxsat");
  }

  vxsat_ = vxsat_ || s.resp_vxsat;
  if (trap) {
    traps_++;
    epoch_ = !epoch_;
    compare_needed_ = true;
    must_compare_ = true;
  }
}

// CHECKS
void Harness::compare_model_with_spike(const Event& e, const Response& m) {
  std::string where = "log line " + std::to_string(e.line) + " (" + hex(e.insn) + ")";
  if (!spike_checks_) return;

  // RESPONSE
  if (e.trap != (m.kind == RESP_TRAP)) {
    fail(where + ": model " + (m.kind == RESP_TRAP ? "traps with cause " + std::to_string(m.cause) : "does not trap") +
         " but Spike " + (e.trap ? "traps with cause " + std::to_string(e.cause) : "does not"));
    return;
  }
  if (e.trap && (m.cause != e.cause || m.vstart != e.trap_vstart || m.tval != e.tval))
    fail(where + ": model trap cause " + std::to_string(m.cause) + " vstart " + std::to_string(m.vstart) + " tval " +
         hex(m.tval) + ", Spike cause " + std::to_string(e.cause) + " vstart " + std::to_string(e.trap_vstart) +
         " tval " + hex(e.tval));
  if (e.x_written && (m.kind != RESP_SCALAR || m.data != e.x_value))
    fail(where + ": model scalar " + hex(m.data) + ", Spike x" + std::to_string(e.rd) + " = " + hex(e.x_value));
  if (e.vl_written && (m.kind != RESP_VL || m.data != e.new_vl))
    fail(where + ": model vl " + std::to_string(m.data) + ", Spike vl " + std::to_string(e.new_vl));
  if (m.vxsat != e.vxsat) fail(where + ": model vxsat differs from Spike");

  // REGISTERS
  for (auto& w : e.vregs) spike_regs_[w.reg] = w.bytes;
  for (unsigned r = 0; r < 32; r++) {
    const uint8_t* bytes = model_->vreg(r);
    for (unsigned b = 0; b < vlenb_; b++)
      if (bytes[b] != spike_regs_[r][b]) {
        fail(where + ": model v" + std::to_string(r) + " byte " + std::to_string(b) + " = " + hex(bytes[b]) +
             ", Spike " + hex(spike_regs_[r][b]));
        return;
      }
  }

  // STORED BYTES
  // Elements of one store may share an address, so only the last byte
  // logged for each address is compared.
  std::map<uint64_t, uint8_t> stored;
  for (auto& w : e.stores)
    for (unsigned b = 0; b < w.size; b++) {
      uint64_t pa;
      if (!translate(e.context, *spike_mmu_, w.va + b, true, pa)) {
        fail(where + ": Spike stored to " + hex(w.va + b) + ", which does not translate");
        return;
      }
      if (poisoned(pa / AxiMemory::kLineBytes, 2, options_.write_error_rate)) continue;
      stored[pa] = uint8_t(w.value >> (8 * b));
    }
  for (auto& [pa, byte] : stored) {
    spike_bytes_[pa] = byte;
    if (model_mem_.read8(pa) != byte) {
      fail(where + ": model memory at " + hex(pa) + " = " + hex(model_mem_.read8(pa)) + ", Spike stored " +
           hex(byte));
      return;
    }
  }
}

bool Harness::compare_idle_state(const char* why) {
  std::string where = std::string(why) + " after log line " +
                      (next_ == 0 ? std::string("0") : std::to_string(log_.events[next_ - 1].line));

  // REGISTERS
  // A response can come before its registers are written, and status_busy
  // does not cover the writes, so a mismatch is read again every cycle for
  // up to kSettleLimit cycles before it counts.
#ifdef KOK_SIM_BACKDOOR
  svScope scope = svGetScopeFromName("TOP.kok_vpu.u_backdoor");
  if (!scope) {
    fail("register backdoor TOP.kok_vpu.u_backdoor not found");
    return true;
  }
  svSetScope(scope);
  std::vector<svBitVecVal> words((KOK_VLEN + 31) / 32);
  std::string mismatch;
  for (unsigned r = 0; r < 32 && mismatch.empty(); r++) {
    kok_backdoor_read_vreg(int(r), words.data());
    const uint8_t* model = model_->vreg(r);
    for (unsigned b = 0; b < vlenb_; b++) {
      uint8_t dut = uint8_t(words[b / 4] >> (8 * (b % 4)));
      if (dut != model[b]) {
        mismatch = where + ": v" + std::to_string(r) + " byte " + std::to_string(b) + " = " + hex(dut) + ", model " +
                   hex(model[b]);
        break;
      }
      if (spike_checks_ && dut != spike_regs_[r][b]) {
        mismatch = where + ": v" + std::to_string(r) + " byte " + std::to_string(b) + " = " + hex(dut) + ", Spike " +
                   hex(spike_regs_[r][b]);
        break;
      }
    }
  }
  if (!mismatch.empty()) {
    if (settle_since_ == UINT64_MAX) settle_since_ = cycle_;
    if (cycle_ - settle_since_ < kSettleLimit) return false;
    fail(mismatch + " (at an idle point)");
    settle_since_ = UINT64_MAX;
    return true;
  }
  if (settle_since_ != UINT64_MAX) {
    settled_late_++;
    settle_max_ = std::max(settle_max_, cycle_ - settle_since_);
    settle_since_ = UINT64_MAX;
  }
#endif
  compares_++;
  check_writes(where);

  // MEMORY AGAINST THE MODEL
  std::set<uint64_t> pages = dut_mem_.take_dirty();
  for (uint64_t p : model_mem_.take_dirty()) pages.insert(p);
  for (uint64_t p : pages) {
    const uint8_t* dut = dut_mem_.page_data(p);
    const uint8_t* model = model_mem_.page_data(p);
    for (unsigned b = 0; b < SparseMemory::kPageBytes; b++) {
      uint8_t x = dut ? dut[b] : 0;
      uint8_t y = model ? model[b] : 0;
      if (x != y) {
        fail(where + ": memory at " + hex(p * SparseMemory::kPageBytes + b) + " = " + hex(x) + ", model " + hex(y));
        return true;
      }
    }
  }

  // MEMORY AGAINST SPIKE
  for (auto& [pa, byte] : spike_bytes_)
    if (dut_mem_.read8(pa) != byte) {
      fail(where + ": memory at " + hex(pa) + " = " + hex(dut_mem_.read8(pa)) + ", Spike stored " + hex(byte));
      return true;
    }
  spike_bytes_.clear();
  return true;
}

// WRITE ACCOUNTING
// The model's stores count the bytes each instruction writes. Elements of
// an indexed store are told apart because they alone may merge.
void Harness::start_write_accounting(uint32_t insn) {
  bool store = (insn & 0x7f) == 0x27;
  bool indexed = ((insn >> 26) & 1) == 1;
  axi_->ledger().start_instruction(store && indexed);
}

// At an idle point every committed store has been written and acknowledged.
void Harness::check_writes(const std::string& where) {
  std::string error = axi_->ledger().settle();
  if (!error.empty()) fail(where + ": " + error);
}

void Harness::read_counters() {
  // counter_value follows counter_index by one cycle
  for (unsigned i = 0; i <= 16; i++) {
    counter_index_ = i % 16;
    drive_inputs();
    sample_and_clock();
    process_transfers();
    if (i > 0) counters_[i - 1] = s_.counter_value;
    cycle_++;
  }
  counters_read_ = true;
}

void Harness::print_stats() {
  uint64_t span = last_response_ > first_dispatch_ ? last_response_ - first_dispatch_ : 0;
  AxiCounts a = axi_->counts();
  std::printf("stats: cycles %" PRIu64 " dispatched %" PRIu64 " responses %" PRIu64 " traps %" PRIu64
              " discarded %" PRIu64 " compares %" PRIu64 "\n",
              cycle_, dispatched_, responses_, traps_, discarded_, compares_);
  std::printf("stats: elements %" PRIu64 " over %" PRIu64 " cycles, %.3f elements per cycle\n", elements_, span,
              span ? double(elements_) / double(span) : 0.0);
  std::printf("stats: axi reads %" PRIu64 " writes %" PRIu64 " read errors %" PRIu64 " write errors %" PRIu64
              " max reads in flight %" PRIu64 ", %.3f lines read per cycle\n",
              a.reads - axi_base_.reads, a.writes - axi_base_.writes, a.read_errors, a.write_errors,
              a.max_reads_in_flight, span ? double(a.reads - axi_base_.reads) / double(span) : 0.0);
  std::printf("stats: mmu requests %" PRIu64 " flushes %" PRIu64 " bus errors reported %" PRIu64 "\n", mmu_requests_,
              flushes_, bus_errors_seen_);
  std::printf("stats: write strobes %" PRIu64 ", bytes stored by the program %" PRIu64 "\n",
              a.write_bytes - axi_base_.write_bytes, model_view_->stored_bytes);
  std::printf("stats: write accounting checked %" PRIu64 " bytes, %" PRIu64 " of them merged within an indexed store\n",
              axi_->ledger().bytes_checked(), axi_->ledger().bytes_merged());
  std::printf("stats: register compares %" PRIu64 ", %" PRIu64 " settled late, at most %" PRIu64 " cycles\n",
              compares_, settled_late_, settle_max_);
  std::printf("stats: tours NTNS %" PRIu64 " NTS %" PRIu64 " TNS %" PRIu64 " TS %" PRIu64 " open %zu reallocated %" PRIu64
              "\n",
              tour_classes_[0], tour_classes_[1], tour_classes_[2], tour_classes_[3], tours_.size(), tours_replaced_);
  if (counters_read_)
    for (unsigned i = 0; i < 16; i++) std::printf("counter %2u %-12s %" PRIu64 "\n", i, kCounterNames[i], counters_[i]);
  uint64_t lookups = counters_[4];
  if (counters_read_ && lookups)
    std::printf("stats: line buffer hit rate %.3f\n", double(counters_[5]) / double(lookups));
}

// MEASURED REGIONS
void Harness::close_region() {
  if (region_ == 0) return;
  unsigned mark = region_;
  region_ = 0;
  std::string name = "region " + std::to_string(mark);
  if (!region_started_) {
    fail(name + " dispatched no instruction");
    return;
  }
  uint64_t cycles = region_quiet_since_ - region_start_;
  const AxiCounts& a = axi_->counts();
  uint64_t beats = a.read_beats - region_axi_.read_beats;
  double read_share = cycles ? double(beats) / double(cycles) : 0.0;
  // The read-port bound is one AXI data beat of load bytes per cycle.
  double bus_bytes = double(sizeof(top_->axi_rdata));
  double load_share = cycles ? double(region_load_bytes_) / (double(cycles) * bus_bytes) : 0.0;
  region_cycles_[mark] = cycles;
  std::printf("%s: %" PRIu64 " cycles from the first dispatch to idle, %" PRIu64 " instructions, %" PRIu64
              " AXI reads, R beats in %.1f%% of cycles\n",
              name.c_str(), cycles, region_dispatches_, a.reads - region_axi_.reads, 100.0 * read_share);
  if (region_load_bytes_ > 0)
    std::printf("%s: loads need %" PRIu64 " bytes, %.1f%% of the read-port bound\n", name.c_str(), region_load_bytes_,
                100.0 * load_share);

  // The span of the chaining target, counted like the cycles of a region.
  bool executed = region_issued_ && region_wrote_ && region_last_write_ >= region_first_issue_;
  uint64_t exec_cycles = executed ? region_last_write_ - region_first_issue_ + 1 : 0;
  if (executed)
    std::printf("%s: %" PRIu64 " cycles from the first issue to the last register write\n", name.c_str(),
                exec_cycles);

  // TARGET FIGURES
  std::string region_key = ":" + std::to_string(mark);
  auto exec_limit = options_.mark_max_exec.find(mark);
  if (exec_limit != options_.mark_max_exec.end()) {
    if (!executed)
      fail(name + " has no issue followed by a register write, or the build has no backdoor");
    else
      report_figure("max-exec" + region_key, "cycles from the first issue to the last register write in " + name,
                    double(exec_cycles), double(exec_limit->second), Bound::kAtMost);
  }

  if (executed) region_exec_cycles_[mark] = exec_cycles;
  auto exec_other = options_.mark_max_exec_of.find(mark);
  if (exec_other != options_.mark_max_exec_of.end()) {
    auto measured = region_exec_cycles_.find(exec_other->second);
    std::string other_name = "region " + std::to_string(exec_other->second);
    if (!executed)
      fail(name + " has no issue followed by a register write, or the build has no backdoor");
    else if (measured == region_exec_cycles_.end())
      fail(name + " is compared with " + other_name + ", whose issue to last write was not measured before it");
    else
      report_figure("max-exec-of" + region_key,
                    "cycles from the first issue to the last register write in " + name + ", against " + other_name,
                    double(exec_cycles), double(measured->second), Bound::kAtMost);
  }

  auto limit = options_.mark_max_cycles.find(mark);
  if (limit != options_.mark_max_cycles.end())
    report_figure("max-cycles" + region_key, "cycles of " + name, double(cycles), double(limit->second), Bound::kAtMost);
  auto other = options_.mark_max_of.find(mark);
  if (other != options_.mark_max_of.end()) {
    auto measured = region_cycles_.find(other->second);
    std::string other_name = "region " + std::to_string(other->second);
    if (measured == region_cycles_.end())
      fail(name + " is compared with " + other_name + ", which was not measured before it");
    else
      report_figure("max-of" + region_key, "cycles of " + name + ", against " + other_name, double(cycles),
                    double(measured->second), Bound::kAtMost);
  }
  auto share = options_.mark_min_read.find(mark);
  if (share != options_.mark_min_read.end())
    report_figure("min-read" + region_key, "share of the read-port bound in " + name, load_share, share->second,
                  Bound::kAtLeast);

  auto gather = options_.mark_gather.find(mark);
  if (gather != options_.mark_gather.end()) {
    double rate = cycles ? double(region_indexed_elements_) / double(cycles) : 0.0;
    double target = KOK_VLEN >= 1024 ? gather->second.first : gather->second.second;
    report_figure("gather" + region_key,
                  "elements per cycle in " + name + " (" + std::to_string(region_indexed_elements_) +
                      " indexed elements)",
                  rate,
                  target, target > 0 ? Bound::kAtLeast : Bound::kInformation);
  }
  auto hits = options_.mark_hit_rate.find(mark);
  if (hits != options_.mark_hit_rate.end()) {
    uint64_t joins = joins_now_ - region_joins_;
    uint64_t lookups = region_range_hits_ + region_range_reads_ + joins;
    std::printf("%s: range of %zu lines, %" PRIu64 " hits, %" PRIu64 " reads, %" PRIu64 " joins\n", name.c_str(),
                region_lines_.size(), region_range_hits_, region_range_reads_, joins);
    if (region_lines_.empty() || lookups == 0)
      fail(name + " has a hit-rate target but saw no lookup of its range");
    else
      report_figure("hit-rate" + region_key, "line buffer hit rate of the range of " + name,
                    double(region_range_hits_) / double(lookups), hits->second, Bound::kAtLeast);
  }
  if (options_.mark_no_memory.count(mark))
    std::printf("%s: no memory access, as required\n", name.c_str());
  if (options_.mark_memory.count(mark)) {
    uint64_t transfers = a.reads - region_axi_.reads + a.writes - region_axi_.writes;
    if (transfers == 0) fail(name + " must access memory but saw no AR or AW");
  }
}

void Harness::open_region(const Event& e) {
  region_ = e.mark;
  region_started_ = false;
  region_dispatches_ = 0;
  region_issued_ = false;
  region_wrote_ = false;
  region_load_bytes_ = 0;
  region_axi_ = axi_->counts();
  gap_ = 0;
  region_indexed_elements_ = 0;
  region_range_hits_ = 0;
  region_range_reads_ = 0;
  region_joins_ = joins_now_;
  region_lines_.clear();
  if (options_.mark_hit_rate.count(e.mark)) {
    for (uint64_t va = e.rs1 & ~uint64_t(AxiMemory::kLineBytes - 1); va < e.rs1 + e.rs2;
         va += AxiMemory::kLineBytes) {
      uint64_t pa;
      if (!translate(e.context, *spike_mmu_, va, false, pa)) {
        fail("region " + std::to_string(e.mark) + " names " + hex(va) + ", which does not translate");
        return;
      }
      region_lines_.insert(pa / AxiMemory::kLineBytes);
    }
  }
}

// A missed figure is kept apart from the failed checks. The run goes on to
// its end, and the closing line names the figure.
void Harness::report_figure(const std::string& key, const std::string& text, double value, double target,
                            Bound bound) {
  const char* format = bound == Bound::kAtMost ? "%.0f" : "%.3f";
  char value_text[32];
  char target_text[32];
  std::snprintf(value_text, sizeof value_text, format, value);
  std::snprintf(target_text, sizeof target_text, format, target);
  if (bound == Bound::kInformation) {
    std::printf("figure %s %s = %s, for information\n", key.c_str(), text.c_str(), value_text);
    return;
  }
  bool met = bound == Bound::kAtMost ? value <= target : value >= target;
  if (!met) figures_missed_.push_back(key);
  std::printf("figure %s %s = %s, target %s, %s\n", key.c_str(), text.c_str(), value_text, target_text,
              met ? "met" : "missed");
}

int Harness::run() {
  std::string error = load();
  if (error.empty()) error = parse_commit_log(options_.commits, KOK_VLEN, image_.has_tohost ? image_.tohost : 0, log_);
  if (!error.empty()) {
    std::printf("kok_sim: FAIL %s\n", error.c_str());
    return 1;
  }
  restart();

  in_reset_ = true;
  reset_started_ = 0;
  reset_until_ = kResetCycles;
  while (!stopped()) {
    // RESET CONTROL
    if (in_reset_ && cycle_ >= reset_until_) {
      in_reset_ = false;
      reset_released_ = cycle_;
    }
    // With --reset-on-mmu-hold the reset waits from its cycle for an MMU
    // request that was offered and refused in the cycle before.
    bool reset_due = !in_reset_ && !mid_reset_done_ && options_.reset_at >= 0 &&
                     (options_.reset_on_mmu_hold ? cycle_ >= uint64_t(options_.reset_at) && held_.mmu
                                                 : cycle_ == uint64_t(options_.reset_at));
    if (reset_due) {
      mid_reset_done_ = true;

      // A reset meant for mid-traffic that finds the unit idle tests nothing.
      bool reads_or_writes = !axi_->idle();
      bool busy = !unit_idle() || last_stores_pending_ || last_loads_pending_;
      unsigned length = options_.reset_cycles > 0 ? options_.reset_cycles
                                                  : 4 + std::uniform_int_distribution<unsigned>(0, 8)(rng_);
      std::printf("reset raised at cycle %" PRIu64 " for %u %s with %s%s\n", cycle_, length,
                  length == 1 ? "cycle" : "cycles",
                  reads_or_writes ? "AXI transactions outstanding"
                  : busy          ? "the unit busy and no AXI transaction outstanding"
                                  : "the unit idle",
                  held_.mmu ? " and an MMU request held" : "");
      if (!reads_or_writes && !busy)
        fail("reset at cycle " + std::to_string(cycle_) + " found the unit idle, not in mid-traffic");
      in_reset_ = true;
      reset_started_ = cycle_;
      reset_until_ = cycle_ + length;
      restart();
    }

    drive_inputs();
    sample_and_clock();
    process_transfers();
    cycle_++;

    if (cycle_ >= options_.max_cycles) {
      fail("cycle watchdog: " + std::to_string(options_.max_cycles) + " cycles, " + std::to_string(next_) + " of " +
           std::to_string(log_.events.size()) + " log events played");
      break;
    }
    bool finished = !in_reset_ && next_ == log_.events.size() && probe_sent_ && pending_.empty() && !slot_.valid &&
                    wrong_path_.empty() && invalidates_.empty() && !flush_valid_ && unit_idle() && axi_->idle() &&
                    !last_stores_pending_ && !last_loads_pending_;
    if (finished) break;
  }

  // An invalidate taken while the counters are read would evict lines after
  // the evictions counter was sampled, so the closing checks get no more.
  random_requests_ = false;

  if (!stopped() && cycle_ < options_.max_cycles) {
    if (options_.reset_at >= 0 && !mid_reset_done_)
      fail("the run ended at cycle " + std::to_string(cycle_) + " before the reset at cycle " +
           std::to_string(options_.reset_at));
    close_region();
    std::vector<unsigned> targeted;
    for (auto& m : options_.mark_max_cycles) targeted.push_back(m.first);
    for (auto& m : options_.mark_max_exec) targeted.push_back(m.first);
    for (auto& m : options_.mark_max_of) targeted.push_back(m.first);
    for (auto& m : options_.mark_max_exec_of) targeted.push_back(m.first);
    for (auto& m : options_.mark_min_read) targeted.push_back(m.first);
    for (auto& m : options_.mark_gather) targeted.push_back(m.first);
    for (auto& m : options_.mark_hit_rate) targeted.push_back(m.first);
    for (unsigned m : options_.mark_no_memory) targeted.push_back(m);
    for (unsigned m : options_.mark_memory) targeted.push_back(m);
    for (unsigned mark : targeted)
      if (region_cycles_.count(mark) == 0) fail("region " + std::to_string(mark) + " has a target but was never measured");
    while (!compare_idle_state("end of log")) {
      drive_inputs();
      sample_and_clock();
      process_transfers();
      cycle_++;
    }
    read_counters();

    // COUNTERS AGAINST THE HARNESS
    const AxiCounts& a = axi_->counts();
    struct {
      unsigned index;
      uint64_t expected;
    } expected_counts[] = {{CNT_INSTRUCTIONS, responses_},
                           {CNT_TRAPS, traps_},
                           {CNT_AXI_READS, a.reads - axi_base_.reads},
                           {CNT_AXI_WRITES, a.writes - axi_base_.writes},
                           {CNT_TLB_MISSES, mmu_requests_}};
    // The trace must report every allocation, hit and eviction.
    struct {
      unsigned index;
      uint64_t traced;
    } trace_counts[] = {{CNT_ALLOCATIONS, trace_events_[0]},
                        {CNT_HITS, trace_events_[1]},
                        {CNT_EVICTIONS, trace_events_[2]}};
    for (auto& c : trace_counts)
      if (counters_[c.index] != c.traced)
        fail(std::string("counter ") + kCounterNames[c.index] + " = " + std::to_string(counters_[c.index]) +
             ", trace port reported " + std::to_string(c.traced));
    uint64_t classified = tour_classes_[0] + tour_classes_[1] + tour_classes_[2] + tour_classes_[3];
    if (classified != trace_events_[2])
      fail(std::to_string(trace_events_[2]) + " evictions traced but " + std::to_string(classified) +
           " tours classified");
    if (trace_events_[0] > 0)
      std::printf("tours: NTNS %" PRIu64 " NTS %" PRIu64 " TNS %" PRIu64 " TS %" PRIu64 ", %zu lines still resident\n",
                  tour_classes_[0], tour_classes_[1], tour_classes_[2], tour_classes_[3], tours_.size());
    for (auto& c : expected_counts)
      if (counters_[c.index] != c.expected)
        fail(std::string("counter ") + kCounterNames[c.index] + " = " + std::to_string(counters_[c.index]) +
             ", harness counted " + std::to_string(c.expected));
    uint64_t cycles = cycle_ - reset_released_;
    if (counters_[CNT_CYCLES] + 32 < cycles || counters_[CNT_CYCLES] > cycles + 32)
      fail("counter cycles = " + std::to_string(counters_[CNT_CYCLES]) + ", harness counted about " +
           std::to_string(cycles));
    uint64_t failed_transactions = axi_->errors_sent().size() - errors_base_;
    if (counters_[CNT_BUS_ERRORS] != failed_transactions)
      fail("counter bus_errors = " + std::to_string(counters_[CNT_BUS_ERRORS]) + ", harness failed " +
           std::to_string(failed_transactions) + " transactions");
    uint64_t unreported = std::count(errors_reported_.begin(), errors_reported_.end(), false);
    if (unreported > 0)
      fail(std::to_string(unreported) + " of " + std::to_string(failed_transactions) +
           " failed transactions got no bus error pulse");
  }
  if (failure_.empty() && image_.has_tohost && (!log_.tohost_written || log_.tohost_value != 1))
    fail("the program did not pass on Spike (tohost " +
         (log_.tohost_written ? hex(log_.tohost_value) : std::string("never written")) + ")");

  if (options_.stats) print_stats();
  if (!failure_.empty()) {
    std::printf("kok_sim: FAIL %s%s\n", failure_.c_str(),
                failures_ > 1 ? (" (" + std::to_string(failures_) + " errors)").c_str() : "");
    return 1;
  }

  // Every check passed, and only target figures may have been missed.
  std::string verdict = "PASS";
  if (!figures_missed_.empty()) {
    verdict = "MISSED";
    for (const std::string& key : figures_missed_) verdict += " " + key;
    verdict += ",";
  }
  std::printf("kok_sim: %s %" PRIu64 " instructions, %" PRIu64 " traps, %" PRIu64 " cycles, %" PRIu64
              " state compares%s%s\n",
              verdict.c_str(), dispatched_, traps_, cycle_, compares_,
#ifdef KOK_SIM_BACKDOOR
              "",
#else
              ", registers not compared (no backdoor in this build)",
#endif
              options_.model_only ? ", checked against the model only"
              : spike_checks_     ? ""
                                  : ", Spike checks stopped at the first bus error");
  return figures_missed_.empty() ? 0 : kExitFigureMissed;
}

}  // namespace kok
