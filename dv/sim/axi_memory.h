#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "sim_memory.h"

namespace kok {

// Signals driven by the unit
struct AxiRequest {
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0;
  bool wvalid = false;
  std::vector<uint8_t> wdata;
  std::vector<uint8_t> wstrb;  // one entry per byte lane, 0 or 1
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0;
  bool rready = false;
};

// Signals driven by the memory
struct AxiResponse {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
  bool arready = false;
  bool rvalid = false;
  unsigned rid = 0;
  std::vector<uint8_t> rdata;
  unsigned rresp = 0;
  bool rlast = false;
};

struct AxiConfig {
  unsigned beat_bytes = 64;
  unsigned read_ids = 48;
  unsigned writes_outstanding = 32;
  unsigned latency = 40;
  double backpressure = 0.0;
  std::function<bool(uint64_t)> read_error;   // by line address
  std::function<bool(uint64_t)> write_error;  // by line address
};

struct AxiCounts {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t write_bytes = 0;  // strobes set
  uint64_t read_errors = 0;   // transactions answered with SLVERR
  uint64_t write_errors = 0;
  uint64_t max_reads_in_flight = 0;
};

// Byte strobes of the unit's writes against the bytes that the model's
// stores write, counted per physical byte between two idle points. A byte
// that one store writes k times must carry k strobes, except that elements
// of one indexed store to the same bytes of a line may merge, so such a byte
// carries 1 to k strobes.
class WriteLedger {
 public:
  void start_instruction(bool indexed);
  void expect(uint64_t address);  // the model stores this byte
  void strobe(uint64_t address);  // a completed write sets its strobe

  // Compares every byte counted since the last call and starts again.
  // Returns the first difference, or an empty string.
  std::string settle();
  void clear();

  uint64_t bytes_checked() const { return bytes_checked_; }
  uint64_t bytes_merged() const { return bytes_merged_; }  // fewer strobes than element writes

 private:
  struct Range {
    uint32_t least = 0;
    uint32_t most = 0;
  };
  bool indexed_ = false;
  std::unordered_map<uint64_t, Range> expected_;
  std::unordered_set<uint64_t> instruction_;  // bytes of the current instruction
  std::unordered_map<uint64_t, uint32_t> strobed_;
  uint64_t bytes_checked_ = 0;
  uint64_t bytes_merged_ = 0;
};

class AxiMemory {
 public:
  static constexpr unsigned kLineBytes = 64;
  static constexpr unsigned kRespOkay = 0;
  static constexpr unsigned kRespSlverr = 2;

  AxiMemory(const AxiConfig& config, SparseMemory& mem, std::mt19937_64& rng);

  // Abandons every transaction, as a reset of the subordinate does
  void reset();

  // Outputs for this cycle, decided before the unit is evaluated
  const AxiResponse& drive(uint64_t cycle);

  // Transfers of this cycle. Returns a protocol error, or an empty string.
  std::string observe(const AxiRequest& request, uint64_t cycle);

  bool idle() const { return reads_.empty() && writes_.empty() && responses_.empty() && early_beats_.empty(); }
  const AxiCounts& counts() const { return counts_; }
  WriteLedger& ledger() { return ledger_; }
  unsigned reads_in_flight() const { return unsigned(reads_.size()); }
  bool writes_in_flight() const { return !writes_.empty() || !responses_.empty() || !early_beats_.empty(); }

  // Line address and direction of every failed transaction, entered at its
  // first error beat or its error B
  struct ErrorRecord {
    uint64_t line;
    bool write;
  };
  const std::vector<ErrorRecord>& errors_sent() const { return errors_sent_; }

 private:
  struct Read {
    unsigned id;
    uint64_t address;
    uint64_t ready_at;
    unsigned beats_sent;
    bool error;
  };
  struct Write {
    uint64_t address;
    unsigned beats;
    uint64_t accepted_at;
    std::vector<uint8_t> data;
    std::vector<uint8_t> strobe;
    unsigned beats_received;
  };
  struct Beat {
    std::vector<uint8_t> data;
    std::vector<uint8_t> strobe;
    bool last;
  };
  struct WriteResponse {
    uint64_t line;
    uint64_t ready_at;
    bool error;
  };

  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  std::string accept_beat(const Beat& beat, uint64_t cycle);
  bool write_outstanding(uint64_t line) const;
  bool read_outstanding(uint64_t line) const;

  AxiConfig config_;
  SparseMemory& mem_;
  std::mt19937_64& rng_;
  unsigned beats_per_line_;
  unsigned size_code_;

  std::vector<Read> reads_;
  std::deque<Write> writes_;  // AW accepted, data incomplete
  std::deque<Beat> early_beats_;  // W before its AW
  std::deque<WriteResponse> responses_;  // data complete, awaiting B handshake
  std::vector<bool> id_busy_;
  int presenting_ = -1;  // index into reads_ of the R beat on the bus
  AxiResponse out_;
  AxiRequest last_;  // previous cycle, for stability checks
  AxiResponse last_out_;
  AxiCounts counts_;
  WriteLedger ledger_;
  std::vector<ErrorRecord> errors_sent_;
};

}  // namespace kok
