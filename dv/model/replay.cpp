#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

#include "kok_model.h"

namespace {

// SPARSE MEMORY
class SparseMemory : public kok::PhysMem {
 public:
  uint8_t read8(uint64_t pa) override {
    auto it = pages_.find(pa >> 12);
    return it == pages_.end() ? 0 : it->second[pa & 0xfff];
  }
  void write8(uint64_t pa, uint8_t v) override {
    page(pa)[pa & 0xfff] = v;
    if (recording_) written_[pa] = v;
  }
  // Spike's default memory is 2 GiB at 0x80000000
  bool accessible(uint64_t pa) override { return pa >= 0x80000000ull && pa < 0x100000000ull; }

  void store(uint64_t pa, uint8_t v) { page(pa)[pa & 0xfff] = v; }
  void start_recording() {
    written_.clear();
    recording_ = true;
  }
  std::map<uint64_t, uint8_t> stop_recording() {
    recording_ = false;
    return written_;
  }

 private:
  std::vector<uint8_t>& page(uint64_t pa) {
    auto& p = pages_[pa >> 12];
    if (p.empty()) p.assign(4096, 0);
    return p;
  }
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::map<uint64_t, uint8_t> written_;
  bool recording_ = false;
};

bool load_elf(const std::string& path, SparseMemory& mem) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (image.size() < 64 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0 || image[4] != 2) {
    return false;
  }
  auto u16 = [&](size_t o) { return static_cast<uint64_t>(image[o] | (image[o + 1] << 8)); };
  auto u32 = [&](size_t o) { return u16(o) | (u16(o + 2) << 16); };
  auto u64 = [&](size_t o) { return u32(o) | (u32(o + 4) << 32); };
  uint64_t phoff = u64(32);
  uint64_t phentsize = u16(54);
  uint64_t phnum = u16(56);
  for (uint64_t i = 0; i < phnum; ++i) {
    size_t h = phoff + i * phentsize;
    if (u32(h) != 1) continue;  // PT_LOAD
    uint64_t offset = u64(h + 8);
    uint64_t paddr = u64(h + 24);
    uint64_t filesz = u64(h + 32);
    for (uint64_t b = 0; b < filesz; ++b) mem.store(paddr + b, image[offset + b]);
  }
  return true;
}

// LOG PARSING
struct Commit {
  unsigned priv = 0;
  uint64_t pc = 0;
  uint32_t insn = 0;
  std::vector<std::pair<unsigned, uint64_t>> xwrites;
  std::vector<std::pair<unsigned, uint64_t>> csrwrites;
  std::vector<std::pair<unsigned, std::vector<uint8_t>>> vwrites;
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> stores;
};

uint64_t parse_hex(const std::string& s) { return std::strtoull(s.c_str(), nullptr, 16); }

// Big-endian hex text to little-endian bytes
std::vector<uint8_t> hex_bytes(const std::string& s) {
  std::string digits = s.substr(2);
  std::vector<uint8_t> bytes(digits.size() / 2);
  for (size_t i = 0; i < bytes.size(); ++i) {
    bytes[bytes.size() - 1 - i] =
        static_cast<uint8_t>(std::strtoul(digits.substr(2 * i, 2).c_str(), nullptr, 16));
  }
  return bytes;
}

bool parse_commit(const std::string& line, Commit& c) {
  std::istringstream in(line);
  std::string core, hart, priv, pc, insn;
  if (!(in >> core >> hart >> priv >> pc >> insn) || core != "core") return false;
  if (insn.size() < 3 || insn.front() != '(') return false;
  c = Commit{};
  c.priv = static_cast<unsigned>(std::strtoul(priv.c_str(), nullptr, 10));
  c.pc = parse_hex(pc);
  c.insn = static_cast<uint32_t>(parse_hex(insn.substr(1, insn.size() - 2)));
  std::string token;
  while (in >> token) {
    if (token == "mem") {
      std::string address, value;
      in >> address;
      std::streampos mark = in.tellg();
      if (in >> value && value.rfind("0x", 0) == 0) {
        c.stores.emplace_back(parse_hex(address), hex_bytes(value));
      } else {
        in.clear();
        in.seekg(mark);
      }
    } else if (token.size() > 1 && token[0] == 'x' && isdigit(token[1])) {
      std::string value;
      in >> value;
      c.xwrites.emplace_back(std::strtoul(token.c_str() + 1, nullptr, 10), parse_hex(value));
    } else if (token.size() > 1 && token[0] == 'v' && isdigit(token[1])) {
      std::string value;
      in >> value;
      c.vwrites.emplace_back(std::strtoul(token.c_str() + 1, nullptr, 10), hex_bytes(value));
    } else if (token.size() > 1 && token[0] == 'c' && isdigit(token[1])) {
      std::string value;
      in >> value;
      c.csrwrites.emplace_back(std::strtoul(token.c_str() + 1, nullptr, 10), parse_hex(value));
    }
  }
  return true;
}

// CSR numbers
constexpr unsigned kVstart = 0x008;
constexpr unsigned kVxsat = 0x009;
constexpr unsigned kVxrm = 0x00a;
constexpr unsigned kVcsr = 0x00f;
constexpr unsigned kSstatus = 0x100;
constexpr unsigned kSatp = 0x180;
constexpr unsigned kMstatus = 0x300;
constexpr unsigned kMtvec = 0x305;
constexpr unsigned kMepc = 0x341;
constexpr unsigned kMcause = 0x342;
constexpr unsigned kMtval = 0x343;
constexpr unsigned kVl = 0xc20;
constexpr unsigned kVtype = 0xc21;

bool is_vector(uint32_t insn) {
  uint32_t opcode = insn & 0x7f;
  uint32_t width = (insn >> 12) & 7;
  if (opcode == 0x57) return width != 7;
  if (opcode == 0x07 || opcode == 0x27) return width == 0 || width >= 5;
  return false;
}

bool uses_rs1(uint32_t insn) {
  uint32_t opcode = insn & 0x7f;
  uint32_t funct3 = (insn >> 12) & 7;
  return opcode != 0x57 || funct3 == 4 || funct3 == 6;
}

// csrrs rd, csr, x0
bool is_csr_read(uint32_t insn, unsigned csr) {
  return (insn & 0x7f) == 0x73 && ((insn >> 12) & 7) == 2 && ((insn >> 15) & 31) == 0 &&
         (insn >> 20) == csr;
}

struct Options {
  std::string elf;
  std::string commits;
  unsigned vlen = 0;
  bool full_isa = false;
  bool model_reference = false;
  bool verbose = false;
  unsigned max_errors = 10;
};

class Replay {
 public:
  explicit Replay(const Options& opt)
      : opt_(opt), mmu_(mem_), model_(kok::Config{opt.vlen}, mem_, mmu_), vlenb_(opt.vlen / 8) {
    model_.set_full_isa(opt.full_isa);
  }

  int run() {
    if (!load_elf(opt_.elf, mem_)) {
      std::fprintf(stderr, "replay: cannot read %s\n", opt_.elf.c_str());
      return 2;
    }
    std::ifstream log(opt_.commits);
    if (!log) {
      std::fprintf(stderr, "replay: cannot read %s\n", opt_.commits.c_str());
      return 2;
    }
    std::string line;
    Commit c;
    while (std::getline(log, line)) {
      if (parse_commit(line, c)) commits_.push_back(c);
    }
    for (size_t i = 0; i < commits_.size(); ++i) {
      ++lines_;
      next_ = i + 1 < commits_.size() ? &commits_[i + 1] : nullptr;
      step(commits_[i]);
    }
    if (lines_ == 0) error("empty commit log");
    if (vector_count_ == 0) error("no vector instruction in the log");
    if (model_only_ > 0) {
      std::printf("replay: %zu instructions differ from Spike by design (unimplemented or "
                  "misaligned, or illegal on Spike only)%s\n", model_only_,
                  spike_diverged_ ? ", vector state after the first difference was not compared"
                                  : "");
    }
    std::printf("replay: %zu commits, %zu vector instructions, %zu traps, %zu mismatches\n",
                lines_, vector_count_, trap_count_, errors_);
    return errors_ == 0 ? 0 : 1;
  }

 private:
  void error(const std::string& text) {
    ++errors_;
    if (errors_ <= opt_.max_errors) std::printf("MISMATCH line %zu: %s\n", lines_, text.c_str());
  }

  void update_mmu() {
    uint64_t status = mstatus_;
    mmu_.set_satp(satp_);
    mmu_.set_mode(priv_, (status >> 18) & 1, (status >> 19) & 1);
  }

  kok::Dispatch make_dispatch(uint32_t insn, const uint64_t* x) const {
    kok::Dispatch d{};
    d.insn = insn;
    d.rs1 = uses_rs1(insn) ? x[(insn >> 15) & 31] : 0;
    bool strided = (insn & 0x7f) != 0x57 && ((insn >> 26) & 3) == 2;
    d.rs2 = strided ? x[(insn >> 20) & 31] : 0;
    d.vtype = static_cast<uint8_t>(vtype_);
    d.vill = (vtype_ >> 63) & 1;
    d.vl = static_cast<uint32_t>(vl_);
    d.vstart = static_cast<uint32_t>(vstart_);
    d.vxrm = static_cast<uint8_t>(vxrm_);
    return d;
  }

  void compare_vregs(const Commit& c) {
    for (auto& [reg, bytes] : c.vwrites) {
      if (bytes.size() != vlenb_) {
        error("register v" + std::to_string(reg) + " logged with wrong width");
        continue;
      }
      if (std::memcmp(model_.vreg(reg), bytes.data(), vlenb_) != 0) {
        char text[160];
        unsigned first = 0;
        while (first < vlenb_ && model_.vreg(reg)[first] == bytes[first]) ++first;
        std::snprintf(text, sizeof text,
                      "pc %llx insn %08x: v%u byte %u model %02x spike %02x",
                      static_cast<unsigned long long>(c.pc), c.insn, reg, first,
                      model_.vreg(reg)[first], bytes[first]);
        error(text);
        model_.set_vreg(reg, bytes.data());  // resynchronise to limit follow-on reports
      }
    }
  }

  void vector_step(const Commit& c) {
    ++vector_count_;
    update_mmu();
    kok::Dispatch d = make_dispatch(c.insn, x_);
    mem_.start_recording();
    kok::Response r = model_.execute(d);
    std::map<uint64_t, uint8_t> written = mem_.stop_recording();
    char where[64];
    std::snprintf(where, sizeof where, "pc %llx insn %08x: ",
                  static_cast<unsigned long long>(c.pc), c.insn);

    // Spike logs a faulting memory instruction and then takes the trap, so the
    // outcome is checked when the handler reads mepc.
    bool spike_trapped = next_ != nullptr && next_->priv == 3 && next_->pc == mtvec_;
    if (r.kind == kok::RESP_TRAP || spike_trapped) {
      pending_ = true;
      pending_pc_ = c.pc;
      pending_response_ = r;
      pending_line_ = lines_;
      return;
    }
    if (!spike_diverged_) compare_vregs(c);

    // stores
    std::map<uint64_t, uint8_t> logged;
    for (auto& [address, bytes] : c.stores) {
      for (size_t b = 0; b < bytes.size(); ++b) logged[address + b] = bytes[b];
    }
    if (logged != written && !spike_diverged_) {
      error(std::string(where) + "store bytes differ (model " + std::to_string(written.size()) +
            ", spike " + std::to_string(logged.size()) + ")");
    }

    // scalar result and trimmed vl
    bool vl_written = false;
    for (auto& [csr, value] : c.csrwrites) {
      if (csr == kVl && value != vl_) {
        vl_written = true;
        if (r.kind != kok::RESP_VL || r.data != value) {
          error(std::string(where) + "vl trimmed to " + std::to_string(value) + " by Spike");
        }
      }
    }
    if (r.kind == kok::RESP_VL && !vl_written) error(std::string(where) + "model trimmed vl");
    if (r.kind == kok::RESP_SCALAR) {
      unsigned rd = (c.insn >> 7) & 31;
      bool found = rd == 0;
      for (auto& [reg, value] : c.xwrites) {
        if (reg == rd) {
          found = true;
          if (value != r.data) error(std::string(where) + "scalar result differs");
        }
      }
      if (!found) error(std::string(where) + "scalar result not in log");
    }
    // Spike logs a vxsat write on every instruction that saturates, even
    // with vxsat already set.
    bool logged_sat = false;
    for (auto& [csr, value] : c.csrwrites) {
      if ((csr == kVxsat && (value & 1)) || (csr == kVcsr && (value & 1))) logged_sat = true;
    }
    if (r.vxsat && !logged_sat) error(std::string(where) + "model saturated, Spike did not");
    if (!r.vxsat && logged_sat) error(std::string(where) + "Spike saturated, the model did not");
  }

  // The trapping instruction is absent from the log. The handler reads mcause,
  // mtval and vstart before mepc, which names it.
  void trap_step(uint64_t mepc) {
    if (!in_trap_) return;
    uint32_t insn = 0;
    for (unsigned b = 0; b < 4; ++b) insn |= static_cast<uint32_t>(mem_.read8(mepc + b)) << (8 * b);
    if (opt_.verbose) {
      std::printf("trap at %llx insn %08x cause %u\n", static_cast<unsigned long long>(mepc), insn,
                  trap_cause_);
    }
    if (!is_vector(insn)) return;
    ++trap_count_;
    kok::Response r;
    if (pending_ && pending_pc_ == mepc) {
      r = pending_response_;
      pending_ = false;
    } else {
      ++vector_count_;
      uint64_t saved_vstart = vstart_;
      vstart_ = trap_entry_vstart_;
      priv_ = trap_priv_;
      update_mmu();
      kok::Dispatch d = make_dispatch(insn, trap_x_);
      vstart_ = saved_vstart;
      r = model_.execute(d);
    }

    // Spike has no misaligned vector accesses, the unit performs them
    bool misaligned = trap_cause_ == 4 || trap_cause_ == 6;
    if (misaligned && opt_.model_reference) {
      ++model_only_;
      spike_diverged_ = true;
      return;
    }

    // Spike also takes some legal instructions as illegal, such as
    // whole-register moves with vill set, which RVV 1.0 allows
    bool executed_by_unit = trap_cause_ == kok::CAUSE_ILLEGAL_INSN && r.kind != kok::RESP_TRAP;
    if (executed_by_unit && opt_.model_reference) {
      ++model_only_;
      spike_diverged_ = true;
      return;
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "pc %llx insn %08x: trap cause %u vstart %u tval %llx, model kind %u cause %u "
                  "vstart %u tval %llx",
                  static_cast<unsigned long long>(mepc), insn, trap_cause_,
                  static_cast<unsigned>(trap_vstart_), static_cast<unsigned long long>(trap_tval_),
                  r.kind, r.cause, r.vstart, static_cast<unsigned long long>(r.tval));
    if (r.kind != kok::RESP_TRAP || r.cause != trap_cause_ || r.vstart != trap_vstart_ ||
        r.tval != trap_tval_) {
      error(text);
    }
  }

  void step(const Commit& c) {
    if (pending_ && lines_ == pending_line_ + 1 && !(c.priv == 3 && c.pc == mtvec_) &&
        opt_.model_reference && pending_response_.cause == kok::CAUSE_ILLEGAL_INSN) {
      ++model_only_;  // not implemented by the unit, executed by Spike
      pending_ = false;
    }
    if (pending_ && lines_ == pending_line_ + 1 && !(c.priv == 3 && c.pc == mtvec_)) {
      char text[120];
      std::snprintf(text, sizeof text, "pc %llx: model trapped with cause %u, Spike executed it",
                    static_cast<unsigned long long>(pending_pc_), pending_response_.cause);
      error(text);
      pending_ = false;
    }

    // trap entry, also straight after an mret
    if (c.priv == 3 && c.pc == mtvec_) {
      in_trap_ = true;
      trap_priv_ = priv_;
      trap_entry_vstart_ = vstart_;
      std::memcpy(trap_x_, x_, sizeof x_);
    }
    if (c.priv != 3) in_trap_ = false;
    priv_ = c.priv;
    unsigned previous_mpp = static_cast<unsigned>((mstatus_ >> 11) & 3);

    if (is_vector(c.insn)) vector_step(c);

    // handler reads of the trap CSRs
    if (in_trap_) {
      unsigned rd = (c.insn >> 7) & 31;
      for (auto& [reg, value] : c.xwrites) {
        if (reg != rd) continue;
        if (is_csr_read(c.insn, kMcause)) trap_cause_ = static_cast<unsigned>(value);
        if (is_csr_read(c.insn, kMtval)) trap_tval_ = value;
        if (is_csr_read(c.insn, kVstart)) trap_vstart_ = value;
        if (is_csr_read(c.insn, kMepc)) {
          trap_step(value);
          in_trap_ = false;
        }
      }
    }

    // scalar state
    for (auto& [reg, value] : c.xwrites) {
      if (reg != 0) x_[reg] = value;
    }
    for (auto& [csr, value] : c.csrwrites) {
      switch (csr) {
        case kVstart: vstart_ = value; break;
        case kVxsat: vxsat_ = value & 1; break;
        case kVxrm: vxrm_ = value & 3; break;
        case kVcsr:
          vxrm_ = (value >> 1) & 3;
          vxsat_ = value & 1;
          break;
        case kVl: vl_ = value; break;
        case kVtype: vtype_ = value; break;
        case kSatp: satp_ = value; break;
        case kMstatus:
        case kSstatus: mstatus_ = value; break;
        case kMtvec: mtvec_ = value; break;
        default: break;
      }
    }
    if (c.insn == 0x30200073) priv_ = previous_mpp;  // mret
    if (!is_vector(c.insn)) {
      for (auto& [address, bytes] : c.stores) {
        for (size_t b = 0; b < bytes.size(); ++b) mem_.store(address + b, bytes[b]);
      }
    }
  }

  Options opt_;
  SparseMemory mem_;
  kok::Sv39 mmu_;
  kok::Model model_;
  unsigned vlenb_;
  std::vector<Commit> commits_;
  const Commit* next_ = nullptr;
  uint64_t x_[32] = {};
  uint64_t trap_x_[32] = {};
  unsigned priv_ = 3;
  unsigned trap_priv_ = 3;
  uint64_t satp_ = 0, mstatus_ = 0, mtvec_ = 0;
  uint64_t vl_ = 0, vtype_ = 1ull << 63, vstart_ = 0, vxrm_ = 0, vxsat_ = 0;
  bool in_trap_ = false;
  bool pending_ = false;
  uint64_t pending_pc_ = 0;
  size_t pending_line_ = 0;
  kok::Response pending_response_{};
  bool spike_diverged_ = false;
  size_t model_only_ = 0;
  uint64_t trap_entry_vstart_ = 0;
  unsigned trap_cause_ = 0;
  uint64_t trap_tval_ = 0, trap_vstart_ = 0;
  size_t lines_ = 0, vector_count_ = 0, trap_count_ = 0, errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto next = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--elf") opt.elf = next();
    else if (arg == "--commits") opt.commits = next();
    else if (arg == "--vlen") opt.vlen = static_cast<unsigned>(std::stoul(next()));
    else if (arg == "--full-isa") opt.full_isa = true;
    else if (arg == "--verbose") opt.verbose = true;
    else if (arg == "--ref") opt.model_reference = next() == "model";
    else if (arg == "--max-errors") opt.max_errors = static_cast<unsigned>(std::stoul(next()));
    else {
      std::fprintf(stderr, "usage: kok_replay --elf F --commits F --vlen N [--full-isa]\n");
      return 2;
    }
  }
  if (opt.elf.empty() || opt.commits.empty() || (opt.vlen != 256 && opt.vlen != 1024 &&
                                                  opt.vlen != 128 && opt.vlen != 512)) {
    std::fprintf(stderr, "usage: kok_replay --elf F --commits F --vlen N [--full-isa]\n");
    return 2;
  }
  return Replay(opt).run();
}
