#include "axi_memory.h"

#include <algorithm>
#include <cstdint>

namespace kok {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// WRITE ACCOUNTING
void WriteLedger::start_instruction(bool indexed) {
  indexed_ = indexed;
  instruction_.clear();
}

void WriteLedger::expect(uint64_t address) {
  Range& range = expected_[address];
  bool again = !instruction_.insert(address).second;
  if (!again || !indexed_) range.least++;
  range.most++;
}

void WriteLedger::strobe(uint64_t address) { strobed_[address]++; }

std::string WriteLedger::settle() {
  uint64_t wrong = 0;
  uint64_t first = UINT64_MAX;
  Range first_range;
  uint32_t first_seen = 0;
  auto note = [&](uint64_t address, Range range, uint32_t seen) {
    wrong++;
    if (address < first) {
      first = address;
      first_range = range;
      first_seen = seen;
    }
  };
  for (auto& [address, range] : expected_) {
    auto found = strobed_.find(address);
    uint32_t seen = 0;
    if (found != strobed_.end()) {
      seen = found->second;
      strobed_.erase(found);
    }
    if (seen < range.least || seen > range.most) note(address, range, seen);
    else if (seen < range.most) bytes_merged_++;
    bytes_checked_++;
  }
  for (auto& [address, seen] : strobed_) note(address, Range(), seen);
  clear();
  if (wrong == 0) return "";

  auto times = [](uint32_t count) { return count == 1 ? std::string("once") : std::to_string(count) + " times"; };
  std::string text = "AXI writes set the strobe of byte " + hex(first) + " " + times(first_seen) +
                     ", but the model's stores since the last idle point write it ";
  if (first_range.least == first_range.most)
    text += times(first_range.most);
  else
    text += std::to_string(first_range.least) + " to " + std::to_string(first_range.most) +
            " times, as elements of an indexed store may merge";
  return text + " (" + std::to_string(wrong) + " bytes differ)";
}

void WriteLedger::clear() {
  expected_.clear();
  instruction_.clear();
  strobed_.clear();
}

AxiMemory::AxiMemory(const AxiConfig& config, SparseMemory& mem, std::mt19937_64& rng)
    : config_(config), mem_(mem), rng_(rng) {
  beats_per_line_ = kLineBytes / config_.beat_bytes;
  size_code_ = 0;
  while ((1u << size_code_) < config_.beat_bytes) size_code_++;
  reset();
}

void AxiMemory::reset() {
  reads_.clear();
  writes_.clear();
  early_beats_.clear();
  responses_.clear();
  id_busy_.assign(config_.read_ids, false);
  presenting_ = -1;
  out_ = AxiResponse();
  out_.rdata.assign(config_.beat_bytes, 0);
  last_ = AxiRequest();
  last_out_ = AxiResponse();
  ledger_.clear();
}

bool AxiMemory::write_outstanding(uint64_t line) const {
  for (auto& w : writes_)
    if (w.address / kLineBytes == line) return true;
  for (auto& r : responses_)
    if (r.line == line) return true;
  return false;
}

bool AxiMemory::read_outstanding(uint64_t line) const {
  for (auto& r : reads_)
    if (r.address / kLineBytes == line) return true;
  return false;
}

const AxiResponse& AxiMemory::drive(uint64_t cycle) {
  double bp = config_.backpressure;
  out_.awready = !chance(bp);
  out_.wready = !chance(bp);
  out_.arready = !chance(bp);

  // WRITE RESPONSE
  if (!out_.bvalid && !responses_.empty() && responses_.front().ready_at <= cycle && !chance(bp)) {
    out_.bvalid = true;
    out_.bid = 0;
    out_.bresp = responses_.front().error ? kRespSlverr : kRespOkay;
  }

  // READ DATA
  if (presenting_ < 0 && !chance(bp)) {
    std::vector<int> eligible;
    for (size_t i = 0; i < reads_.size(); i++)
      if (reads_[i].ready_at <= cycle) eligible.push_back(int(i));
    // Beats of different IDs interleave on the small build because any
    // eligible read may be picked for every beat.
    if (!eligible.empty()) {
      presenting_ = eligible[std::uniform_int_distribution<size_t>(0, eligible.size() - 1)(rng_)];
      Read& read = reads_[presenting_];
      uint64_t base = read.address + uint64_t(read.beats_sent) * config_.beat_bytes;
      for (unsigned b = 0; b < config_.beat_bytes; b++)
        out_.rdata[b] = read.error ? uint8_t(rng_()) : mem_.read8(base + b);
      out_.rvalid = true;
      out_.rid = read.id;
      out_.rresp = read.error ? kRespSlverr : kRespOkay;
      out_.rlast = read.beats_sent + 1 == beats_per_line_;
    }
  }
  return out_;
}

std::string AxiMemory::accept_beat(const Beat& beat, uint64_t cycle) {
  Write& w = writes_.front();
  bool last = w.beats_received + 1 == w.beats;
  if (beat.last != last)
    return std::string("WLAST ") + (beat.last ? "set on beat " : "clear on last beat ") +
           std::to_string(w.beats_received) + " of the write to " + hex(w.address);
  std::copy(beat.data.begin(), beat.data.end(), w.data.begin() + w.beats_received * config_.beat_bytes);
  std::copy(beat.strobe.begin(), beat.strobe.end(), w.strobe.begin() + w.beats_received * config_.beat_bytes);
  w.beats_received++;
  counts_.write_beats++;
  for (uint8_t strobe : beat.strobe) counts_.write_bytes += strobe ? 1 : 0;
  if (!last) return "";

  uint64_t line = w.address / kLineBytes;
  bool error = config_.write_error && config_.write_error(line);
  if (!error) {
    for (unsigned b = 0; b < w.data.size(); b++)
      if (w.strobe[b]) mem_.write8(w.address + b, w.data[b]);
  }
  for (unsigned b = 0; b < w.strobe.size(); b++)
    if (w.strobe[b]) ledger_.strobe(w.address + b);
  responses_.push_back({line, std::max(w.accepted_at + config_.latency, cycle + 1), error});
  writes_.pop_front();
  return "";
}

std::string AxiMemory::observe(const AxiRequest& request, uint64_t cycle) {
  // STABILITY UNTIL HANDSHAKE
  if (last_.arvalid && !last_out_.arready &&
      (!request.arvalid || request.arid != last_.arid || request.araddr != last_.araddr))
    return "ARVALID or its payload changed before ARREADY";
  if (last_.awvalid && !last_out_.awready &&
      (!request.awvalid || request.awid != last_.awid || request.awaddr != last_.awaddr))
    return "AWVALID or its payload changed before AWREADY";
  if (last_.wvalid && !last_out_.wready &&
      (!request.wvalid || request.wdata != last_.wdata || request.wstrb != last_.wstrb ||
       request.wlast != last_.wlast))
    return "WVALID or its payload changed before WREADY";

  // READ DATA HANDSHAKE
  if (out_.rvalid && request.rready) {
    Read& read = reads_[presenting_];
    read.beats_sent++;
    counts_.read_beats++;
    if (read.error && read.beats_sent == 1) errors_sent_.push_back({read.address / kLineBytes, false});
    if (read.beats_sent == beats_per_line_) {
      if (read.error) counts_.read_errors++;
      id_busy_[read.id] = false;
      reads_.erase(reads_.begin() + presenting_);
    }
    presenting_ = -1;
    out_.rvalid = false;
  }

  // WRITE RESPONSE HANDSHAKE
  if (out_.bvalid && request.bready) {
    if (responses_.front().error) {
      counts_.write_errors++;
      errors_sent_.push_back({responses_.front().line, true});
    }
    responses_.pop_front();
    out_.bvalid = false;
  }

  // READ ADDRESS
  if (request.arvalid && out_.arready) {
    uint64_t line = request.araddr / kLineBytes;
    if (request.arlen != beats_per_line_ - 1 || request.arsize != size_code_ || request.arburst != 1)
      return "AR burst ARLEN " + std::to_string(request.arlen) + " ARSIZE " + std::to_string(request.arsize) +
             " ARBURST " + std::to_string(request.arburst) + " is not one line";
    if (request.arlock != 0 || request.arcache != 3 || request.arprot != 0)
      return "ARLOCK, ARCACHE or ARPROT differs from the specified constants";
    if (request.araddr % kLineBytes != 0) return "ARADDR " + hex(request.araddr) + " is not line aligned";
    if (request.arid >= config_.read_ids) return "ARID " + std::to_string(request.arid) + " out of range";
    if (id_busy_[request.arid]) return "ARID " + std::to_string(request.arid) + " reused while its read is outstanding";
    if (write_outstanding(line)) return "read of line " + hex(request.araddr) + " while a write to it awaits B";
    reads_.push_back({request.arid, request.araddr, cycle + config_.latency, 0,
                      config_.read_error && config_.read_error(line)});
    id_busy_[request.arid] = true;
    counts_.reads++;
    counts_.max_reads_in_flight = std::max<uint64_t>(counts_.max_reads_in_flight, reads_.size());
  }

  // WRITE ADDRESS
  if (request.awvalid && out_.awready) {
    if (request.awlen != beats_per_line_ - 1 || request.awsize != size_code_ || request.awburst != 1)
      return "AW burst AWLEN " + std::to_string(request.awlen) + " AWSIZE " + std::to_string(request.awsize) +
             " AWBURST " + std::to_string(request.awburst) + " is not one line";
    if (request.awlock != 0 || request.awcache != 3 || request.awprot != 0)
      return "AWLOCK, AWCACHE or AWPROT differs from the specified constants";
    if (request.awaddr % kLineBytes != 0) return "AWADDR " + hex(request.awaddr) + " is not line aligned";
    if (request.awid != 0) return "AWID " + std::to_string(request.awid) + " is not 0";
    if (read_outstanding(request.awaddr / kLineBytes))
      return "write of line " + hex(request.awaddr) + " while a read of it is outstanding";
    if (writes_.size() + responses_.size() >= config_.writes_outstanding)
      return "more than " + std::to_string(config_.writes_outstanding) + " writes outstanding";
    Write w;
    w.address = request.awaddr;
    w.beats = request.awlen + 1;
    w.accepted_at = cycle;
    w.data.assign(kLineBytes, 0);
    w.strobe.assign(kLineBytes, 0);
    w.beats_received = 0;
    writes_.push_back(w);
    counts_.writes++;
    while (!early_beats_.empty() && !writes_.empty()) {
      std::string error = accept_beat(early_beats_.front(), cycle);
      early_beats_.pop_front();
      if (!error.empty()) return error;
    }
  }

  // WRITE DATA
  if (request.wvalid && out_.wready) {
    Beat beat{request.wdata, request.wstrb, request.wlast};
    if (writes_.empty()) {
      if (early_beats_.size() >= 4 * beats_per_line_) return "too many W beats ahead of their AW";
      early_beats_.push_back(beat);
    } else {
      std::string error = accept_beat(beat, cycle);
      if (!error.empty()) return error;
    }
  }

  last_ = request;
  last_out_ = out_;
  return "";
}

}  // namespace kok
