#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <random>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "commit_log.h"
#include "kok_model.h"
#include "sim_memory.h"

class Vkok_vpu;
class VerilatedContext;
class VerilatedVcdC;

namespace kok {

struct Options {
  std::string elf;
  std::string commits;
  std::string vcd;
  unsigned latency = 40;
  double backpressure = 0.0;
  double resp_stall_rate = 0.0;  // share of responses held back on arrival
  unsigned resp_stall_cycles = 0;
  bool scalar_wait = false;  // nothing is dispatched while a scalar result is owed
  uint64_t seed = 1;
  bool step = false;
  uint64_t max_cycles = 5000000;
  double read_error_rate = 0.0;
  double write_error_rate = 0.0;
  double flush_rate = 0.0;
  int64_t reset_at = -1;
  unsigned reset_cycles = 0;       // length of the --reset-at reset, 0 for 4 to 12 at random
  bool reset_on_mmu_hold = false;  // that reset waits for an MMU request held by the harness
  double mmu_stall_rate = 0.0;     // share of MMU requests held back on arrival
  unsigned mmu_stall_cycles = 0;
  bool stats = false;
  bool wrong_path = true;
  bool keep_going = false;  // report every error, not only the first
  bool model_only = false;  // Spike only supplies the program flow
  bool full_isa = false;    // the model executes every instruction it knows
  // Limits on measured regions, by region number
  std::map<unsigned, uint64_t> mark_max_cycles;
  std::map<unsigned, uint64_t> mark_max_exec;  // first issue to last register write
  std::map<unsigned, unsigned> mark_max_of;  // no slower than that region
  std::map<unsigned, unsigned> mark_max_exec_of;  // issue to last write no longer than that region's
  std::map<unsigned, double> mark_min_read;  // fraction of the read-port bound
  std::map<unsigned, std::pair<double, double>> mark_gather;  // indexed elements per cycle, large and small
  std::map<unsigned, double> mark_hit_rate;  // hits of the range named by a0 and a1 at the mark
  std::set<unsigned> mark_no_memory;         // no AR or AW while the region is open
  std::set<unsigned> mark_memory;            // at least one AR or AW in the region
  uint64_t mem_base = 0x80000000;  // Spike's default memory
  uint64_t mem_size = 0x80000000;
  int argc = 0;  // command line, for the +verilator+ arguments
  char** argv = nullptr;
};

// Instruction offered on the dispatch port
struct DispatchSlot {
  bool valid = false;
  bool junk = false;  // wrong-path instruction the unit must discard
  bool probe = false;
  Dispatch payload{};
  bool epoch = false;
};

struct Expected {
  size_t event;  // index into the log, or SIZE_MAX for the reset probe
  Response model;
  uint64_t dispatched_at;
};

class Harness {
 public:
  explicit Harness(const Options& options);
  ~Harness();

  // Runs the whole program. Returns the exit status and prints one line.
  int run();

 private:
  // SETUP
  std::string load();
  void restart();

  // CYCLE
  void drive_inputs();
  void sample_and_clock();
  void process_transfers();
  void check_reset_outputs();

  // CORE PLAYER
  void advance_player();
  bool dispatch_event(size_t index);
  bool apply_store(const Event& e);
  bool context_ready(const Event& e);
  void schedule_wrong_path(size_t index);
  void check_response();
  bool unit_idle() const;

  // CHECKS
  void compare_model_with_spike(const Event& e, const Response& predicted);
  bool compare_idle_state(const char* where);
  void start_write_accounting(uint32_t insn);
  void check_writes(const std::string& where);
  bool memory_unresponded() const;
  void fail(const std::string& reason);
  bool stopped() const;
  bool translate(const Context& context, Sv39& mmu, uint64_t va, bool store, uint64_t& pa);
  void read_counters();
  void print_stats();
  void close_region();
  void open_region(const Event& e);
  enum class Bound { kAtLeast, kAtMost, kInformation };
  void report_figure(const std::string& key, const std::string& text, double value, double target, Bound bound);

  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  bool poisoned(uint64_t line, uint64_t salt, double rate) const;

  Options options_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkok_vpu> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> vcd_;
#endif

  unsigned vlenb_;
  CommitLog log_;
  ElfImage image_;

  // DUT side: AXI memory and the MMU that walks it
  SparseMemory dut_mem_;
  std::unique_ptr<AxiMemory> axi_;
  std::unique_ptr<Sv39> dut_mmu_;
  Context mmu_context_;
  bool mmu_context_valid_ = false;

  // Reference model side
  class ModelView;
  SparseMemory model_mem_;
  std::unique_ptr<ModelView> model_view_;
  std::unique_ptr<Sv39> model_mmu_;
  std::unique_ptr<Model> model_;
  std::unique_ptr<Sv39> spike_mmu_;  // translates the log's addresses

  // Spike's architectural view
  std::vector<std::vector<uint8_t>> spike_regs_;
  std::map<uint64_t, uint8_t> spike_bytes_;  // stored bytes awaiting comparison
  bool spike_checks_ = true;

  // player state
  size_t next_ = 0;
  std::deque<Expected> pending_;
  DispatchSlot slot_;
  std::deque<DispatchSlot> wrong_path_;
  bool epoch_ = false;
  bool vxsat_ = false;
  unsigned gap_ = 0;
  bool memory_since_quiet_ = false;
  uint64_t last_memory_response_ = 0;
  bool flush_needed_ = false;
  bool compare_needed_ = false;  // compare at the next idle point
  bool must_compare_ = false;    // and dispatch nothing until then
  bool probe_sent_ = false;
  uint64_t last_dispatch_cycle_ = 0;

  // port state
  struct Invalidate {
    uint64_t line;
    bool all;
  };
  std::deque<Invalidate> invalidates_;
  bool flush_valid_ = false;
  bool random_requests_ = true;  // random MMU flushes and invalidates
  bool mmu_busy_ = false;
  bool mmu_answered_ = false;  // mmu_resp_valid in this cycle
  uint64_t mmu_answer_at_ = 0;
  Walk mmu_walk_{};
  bool resp_ready_ = false;
  uint64_t resp_stall_until_ = 0;  // resp_ready held low before this cycle
  bool mmu_req_ready_ = false;
  uint64_t mmu_stall_until_ = 0;  // mmu_req_ready held low before this cycle
  unsigned counter_index_ = 7;  // CNT_JOINS, sampled every cycle for the regions

  // reset
  uint64_t cycle_ = 0;
  uint64_t reset_until_ = 0;
  uint64_t reset_started_ = 0;
  uint64_t reset_released_ = 0;
  bool in_reset_ = true;
  bool reset_done_ = false;
  bool dispatch_ready_seen_ = false;
  bool mid_reset_done_ = false;

  // sampled outputs of the current cycle
  struct Sample {
    bool dispatch_fire, resp_fire, mmu_req_fire, flush_fire, inval_fire;
    bool dispatch_ready, inval_ready, resp_valid;
    unsigned resp_kind, resp_cause;
    uint64_t resp_data, resp_tval;
    uint32_t resp_vstart;
    bool resp_vxsat;
    uint64_t mmu_vpn;
    bool mmu_store, mmu_req_valid;
    bool busy, stores_pending, loads_pending;
    bool bus_error_valid, bus_error_write;
    uint64_t bus_error_addr;
    struct TraceEvent {
      bool valid;
      unsigned kind;
      uint64_t line;
      unsigned touch;
      bool temporal;
    } trace[4];  // one per trace slot
    uint64_t counter_value;
    bool issue, write;  // a micro-op left an issue queue, a register was written
    AxiRequest axi;
    bool resp, mmu;  // offered and not yet accepted
  } s_{}, held_{};
  bool last_busy_ = true;
  bool last_stores_pending_ = true;
  bool last_loads_pending_ = true;

  // checks of the trace and error ports
  struct Tour {
    unsigned touch;
    bool temporal;
  };
  std::map<uint64_t, Tour> tours_;
  uint64_t tour_classes_[4] = {};  // NTNS, NTS, TNS, TS
  uint64_t trace_events_[3] = {};  // allocations, hits, evictions since reset
  uint64_t tours_replaced_ = 0;
  uint64_t bus_errors_seen_ = 0;
  std::vector<bool> errors_reported_;  // one per entry of AxiMemory::errors_sent()
  size_t errors_base_ = 0;             // entries from before the last reset

  // measured region: first dispatch handshake to the first cycle with
  // status_busy low and every response in
  unsigned region_ = 0;
  bool region_started_ = false;
  uint64_t region_start_ = 0;
  uint64_t region_quiet_since_ = 0;
  bool region_issued_ = false;
  uint64_t region_first_issue_ = 0;
  bool region_wrote_ = false;
  uint64_t region_last_write_ = 0;
  uint64_t region_dispatches_ = 0;
  uint64_t region_load_bytes_ = 0;  // bytes the region's vector loads need
  AxiCounts region_axi_;
  std::map<unsigned, uint64_t> region_cycles_;
  std::map<unsigned, uint64_t> region_exec_cycles_;
  uint64_t region_indexed_elements_ = 0;
  std::set<uint64_t> region_lines_;  // physical lines of the range named at the mark
  uint64_t region_range_hits_ = 0;
  uint64_t region_range_reads_ = 0;
  uint64_t region_joins_ = 0;  // CNT_JOINS when the region opened
  uint64_t joins_now_ = 0;     // CNT_JOINS as sampled in this cycle
  std::vector<std::string> figures_missed_;  // keys of missed target figures

  // registers that were still being written when the unit went idle
  uint64_t settle_since_ = UINT64_MAX;
  uint64_t settled_late_ = 0;
  uint64_t settle_max_ = 0;

  // results
  std::string failure_;
  uint64_t failures_ = 0;
  bool hung_ = false;
  bool assertion_failed_ = false;  // the design's checkers stopped the run
  uint64_t responses_ = 0;
  uint64_t traps_ = 0;
  uint64_t dispatched_ = 0;
  uint64_t discarded_ = 0;
  uint64_t mmu_requests_ = 0;
  uint64_t flushes_ = 0;
  uint64_t compares_ = 0;
  uint64_t elements_ = 0;
  uint64_t first_dispatch_ = 0;
  uint64_t last_response_ = 0;
  uint64_t last_read_line_ = UINT64_MAX;  // line of the latest AR, for random invalidates
  AxiCounts axi_base_;
  uint64_t counters_[16] = {};
  bool counters_read_ = false;
};

}  // namespace kok
