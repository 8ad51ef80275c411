#include "commit_log.h"

#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>

namespace kok {

namespace {

constexpr uint32_t kOpcodeLoadFp = 0x07;
constexpr uint32_t kOpcodeStoreFp = 0x27;
constexpr uint32_t kOpcodeOpImm = 0x13;
constexpr uint32_t kOpcodeOpV = 0x57;
constexpr uint32_t kOpcodeSystem = 0x73;

constexpr unsigned kCsrVstart = 0x008;
constexpr unsigned kCsrVxsat = 0x009;
constexpr unsigned kCsrVxrm = 0x00a;
constexpr unsigned kCsrVcsr = 0x00f;
constexpr unsigned kCsrSstatus = 0x100;
constexpr unsigned kCsrSatp = 0x180;
constexpr unsigned kCsrMstatus = 0x300;
constexpr unsigned kCsrVl = 0xc20;
constexpr unsigned kCsrVtype = 0xc21;

constexpr uint64_t kMstatusSum = 1ull << 18;
constexpr uint64_t kMstatusMxr = 1ull << 19;
constexpr uint64_t kSstatusMask = 0x80000003000de762ull;

bool is_hex(const std::string& token) { return token.size() > 2 && token[0] == '0' && token[1] == 'x'; }

uint64_t hex(const std::string& token) { return std::strtoull(token.c_str(), nullptr, 16); }

std::vector<std::string> split(const std::string& line) {
  std::vector<std::string> out;
  size_t i = 0;
  while (i < line.size()) {
    while (i < line.size() && (line[i] == ' ' || line[i] == '\t')) i++;
    size_t start = i;
    while (i < line.size() && line[i] != ' ' && line[i] != '\t') i++;
    if (i > start) out.push_back(line.substr(start, i - start));
  }
  return out;
}

// Most significant digit first, as Spike prints a vector register
std::vector<uint8_t> hex_bytes(const std::string& token, unsigned bytes) {
  std::vector<uint8_t> out(bytes, 0);
  size_t digits = token.size() - 2;
  for (unsigned b = 0; b < bytes && 2 * b < digits; b++) {
    size_t low = token.size() - 1 - 2 * b;
    auto nibble = [](char c) -> uint8_t {
      if (c >= '0' && c <= '9') return c - '0';
      if (c >= 'a' && c <= 'f') return c - 'a' + 10;
      if (c >= 'A' && c <= 'F') return c - 'A' + 10;
      return 0;
    };
    uint8_t value = nibble(token[low]);
    if (low >= 3) value |= nibble(token[low - 1]) << 4;
    out[b] = value;
  }
  return out;
}

unsigned cause_code(const std::string& name) {
  static const std::map<std::string, unsigned> codes = {
      {"trap_instruction_address_misaligned", 0}, {"trap_instruction_access_fault", 1},
      {"trap_illegal_instruction", 2},            {"trap_breakpoint", 3},
      {"trap_load_address_misaligned", 4},        {"trap_load_access_fault", 5},
      {"trap_store_address_misaligned", 6},       {"trap_store_access_fault", 7},
      {"trap_user_ecall", 8},                     {"trap_supervisor_ecall", 9},
      {"trap_machine_ecall", 11},                 {"trap_instruction_page_fault", 12},
      {"trap_load_page_fault", 13},               {"trap_store_page_fault", 15},
  };
  auto it = codes.find(name);
  return it == codes.end() ? 255 : it->second;
}

// One instruction as it appears in the log
struct Record {
  bool active = false;
  bool committed = false;
  uint64_t line = 0;
  uint64_t pc = 0;
  uint32_t insn = 0;
  unsigned priv = 3;
  bool has_vl_prefix = false;
  uint32_t prefix_vl = 0;
  std::vector<std::pair<unsigned, uint64_t>> x_writes;
  std::vector<std::pair<unsigned, uint64_t>> csr_writes;
  std::vector<RegWrite> vregs;
  std::vector<MemWrite> stores;
  bool trap = false;
  unsigned cause = 0;
  uint64_t tval = 0;
};

class Parser {
 public:
  Parser(unsigned vlen, uint64_t tohost_va, CommitLog& log) : vlenb_(vlen / 8), tohost_(tohost_va), log_(log) {}

  std::string line(const std::string& text, uint64_t number);
  std::string finish() {
    finalize();
    return error_;
  }

 private:
  void finalize();
  std::string commit(const std::vector<std::string>& tokens, uint64_t number);

  unsigned vlenb_;
  uint64_t tohost_;
  CommitLog& log_;
  Record current_;
  bool expect_tval_ = false;
  std::string error_;

 public:
  uint64_t trace_lines = 0;
  uint64_t commit_lines = 0;

  // core state before the current record
  uint64_t x_[32] = {};
  uint64_t vtype_ = 1ull << 63;
  uint32_t vl_ = 0;
  uint32_t vstart_ = 0;
  uint8_t vxrm_ = 0;
  uint64_t mstatus_ = 0;
  Context context_;
};

std::string Parser::line(const std::string& text, uint64_t number) {
  if (!error_.empty()) return error_;
  auto tokens = split(text);
  if (tokens.size() < 3 || tokens[0] != "core") return "";

  // EXCEPTION RECORD
  if (tokens[2] == "exception") {
    if (tokens.size() < 6) return "short exception record";
    std::string name = tokens[3];
    if (!name.empty() && name.back() == ',') name.pop_back();
    uint64_t epc = hex(tokens[5]);
    if (!current_.active || current_.pc != epc)
      return "exception at pc " + tokens[5] + " without its instruction (run Spike with -l)";
    current_.trap = true;
    current_.cause = cause_code(name);
    expect_tval_ = true;
    return "";
  }
  if (tokens[2] == "tval") {
    if (!expect_tval_ || tokens.size() < 4) return "tval line out of place";
    current_.tval = hex(tokens[3]);
    expect_tval_ = false;
    return "";
  }
  if (tokens[2] == "interrupt") return "interrupts are not supported by the harness";

  // INSTRUCTION LINE
  if (is_hex(tokens[2]) && tokens.size() >= 4 && tokens[3].size() > 3 && tokens[3][0] == '(') {
    finalize();
    trace_lines++;
    current_ = Record();
    current_.active = true;
    current_.line = number;
    current_.pc = hex(tokens[2]);
    current_.insn = uint32_t(hex(tokens[3].substr(1)));
    current_.priv = context_.priv;
    return "";
  }

  // COMMIT LINE
  if (tokens[2].size() == 1 && tokens[2][0] >= '0' && tokens[2][0] <= '3' && tokens.size() >= 5) {
    commit_lines++;
    return commit(tokens, number);
  }
  return "";
}

std::string Parser::commit(const std::vector<std::string>& tokens, uint64_t number) {
  uint64_t pc = hex(tokens[3]);
  if (!current_.active || current_.committed || current_.pc != pc) {
    finalize();
    current_ = Record();
    current_.active = true;
    current_.line = number;
    current_.pc = pc;
    current_.insn = uint32_t(hex(tokens[4].substr(1)));
  }
  current_.committed = true;
  current_.priv = tokens[2][0] - '0';

  for (size_t i = 5; i < tokens.size(); i++) {
    const std::string& name = tokens[i];
    if (name == "mem") {
      if (i + 1 >= tokens.size()) return "mem record without address";
      uint64_t address = hex(tokens[++i]);
      if (i + 1 < tokens.size() && is_hex(tokens[i + 1])) {
        const std::string& value = tokens[++i];
        unsigned size = unsigned(value.size() - 2) / 2;
        if (size != 1 && size != 2 && size != 4 && size != 8) return "store record of odd size: " + value;
        current_.stores.push_back({address, size, hex(value)});
      }
      continue;
    }
    if (name.size() >= 2 && name[0] == 'e' && isdigit(name[1]) && !is_hex(name)) continue;  // element width
    if (name.size() >= 2 && name[0] == 'm' && (isdigit(name[1]) || name[1] == 'f')) continue;
    if (name.size() >= 2 && name[0] == 'l' && isdigit(name[1])) {
      current_.has_vl_prefix = true;
      current_.prefix_vl = uint32_t(std::strtoul(name.c_str() + 1, nullptr, 10));
      continue;
    }
    if (i + 1 >= tokens.size()) return "register " + name + " without value";
    const std::string& value = tokens[++i];
    if (!is_hex(value)) return "bad value for " + name;
    if (name[0] == 'x') {
      current_.x_writes.push_back({unsigned(std::atoi(name.c_str() + 1)), hex(value)});
    } else if (name[0] == 'v' && isdigit(name[1])) {
      current_.vregs.push_back({unsigned(std::atoi(name.c_str() + 1)), hex_bytes(value, vlenb_)});
    } else if (name[0] == 'c' && isdigit(name[1])) {
      current_.csr_writes.push_back({unsigned(std::atoi(name.c_str() + 1)), hex(value)});
    }
    // f registers are not tracked
  }
  return "";
}

void Parser::finalize() {
  if (!current_.active) return;
  Record& r = current_;
  current_.active = false;
  log_.instructions++;
  if (r.trap) log_.traps++;

  uint32_t insn = r.insn;
  unsigned rd = (insn >> 7) & 31;
  unsigned rs1 = (insn >> 15) & 31;
  unsigned rs2 = (insn >> 20) & 31;
  unsigned funct3 = (insn >> 12) & 7;
  unsigned opcode = insn & 0x7f;
  Context context = context_;
  if (r.committed) context.priv = r.priv;

  // VECTOR INSTRUCTION
  if (is_vector_insn(insn)) {
    log_.vector_instructions++;
    Event e;
    e.kind = EV_VECTOR;
    e.line = r.line;
    e.pc = r.pc;
    e.insn = insn;
    e.context = context;
    bool memory = opcode == kOpcodeLoadFp || opcode == kOpcodeStoreFp;
    bool scalar_rs1 = memory || (opcode == kOpcodeOpV && (funct3 == 4 || funct3 == 6));
    e.rs1 = scalar_rs1 ? x_[rs1] : 0;
    e.rs2 = (memory && ((insn >> 26) & 3) == 2) ? x_[rs2] : 0;
    e.vtype = uint8_t(vtype_);
    e.vill = (vtype_ >> 63) & 1;
    e.vl = vl_;
    e.vstart = vstart_;
    e.vxrm = vxrm_;
    e.trap = r.trap;
    e.cause = r.cause;
    e.tval = r.tval;
    e.trap_vstart = vstart_;
    for (auto& w : r.csr_writes)
      if (w.first == kCsrVstart && r.trap) e.trap_vstart = uint32_t(w.second);
    // Spike prints vl after the instruction, so only fault-only-first may differ
    if (r.has_vl_prefix && r.prefix_vl != vl_ && !is_fault_only_first(insn))
      error_ = "vl " + std::to_string(r.prefix_vl) + " in the log differs from the tracked vl " + std::to_string(vl_);
    if (is_fault_only_first(insn) && !r.trap && r.has_vl_prefix && r.prefix_vl != vl_) {
      e.vl_written = true;
      e.new_vl = r.prefix_vl;
    }
    for (auto& w : r.x_writes)
      if (w.first != 0) {
        e.x_written = true;
        e.rd = w.first;
        e.x_value = w.second;
      }
    // Spike logs a vxsat write on every instruction that saturates
    for (auto& w : r.csr_writes)
      if (w.first == kCsrVxsat && (w.second & 1)) e.vxsat = true;
    e.vregs = r.vregs;
    e.stores = r.stores;
    log_.events.push_back(std::move(e));
  } else if (!r.stores.empty() && !r.trap) {
    // SCALAR STORE
    Event e;
    e.kind = EV_STORE;
    e.line = r.line;
    e.pc = r.pc;
    e.insn = insn;
    e.context = context;
    e.stores = r.stores;
    for (auto& s : r.stores)
      if (tohost_ != 0 && s.va == tohost_) {
        log_.tohost_written = true;
        log_.tohost_value = s.value;
      }
    log_.events.push_back(std::move(e));
  }

  // VXSAT READS
  if (opcode == kOpcodeSystem && funct3 != 0 && funct3 != 4 && rd != 0 && r.committed) {
    unsigned csr = insn >> 20;
    if (csr == kCsrVxsat || csr == kCsrVcsr) {
      for (auto& w : r.x_writes)
        if (w.first == rd) {
          Event e;
          e.kind = EV_VXSAT_READ;
          e.line = r.line;
          e.pc = r.pc;
          e.insn = insn;
          e.context = context;
          e.vxsat = w.second & 1;
          log_.events.push_back(std::move(e));
        }
    }
  }

  // SFENCE.VMA
  if (opcode == kOpcodeSystem && funct3 == 0 && (insn >> 25) == 0x09 && r.committed) {
    Event e;
    e.kind = EV_CONTEXT;
    e.line = r.line;
    e.pc = r.pc;
    e.insn = insn;
    e.context = context;
    e.flush = true;
    log_.events.push_back(std::move(e));
  }

  // MEASUREMENT MARKS
  if (opcode == kOpcodeOpImm && funct3 == 2 && rd == 0 && rs1 == 0 && !r.trap) {
    Event e;
    e.kind = EV_MARK;
    e.line = r.line;
    e.pc = r.pc;
    e.insn = insn;
    e.context = context;
    e.mark = (insn >> 20) & 0x7ff;
    e.rs1 = x_[10];  // a0 and a1 may name an address range for the region
    e.rs2 = x_[11];
    log_.events.push_back(std::move(e));
  }

  // STATE UPDATE
  for (auto& w : r.x_writes)
    if (w.first != 0) x_[w.first] = w.second;
  for (auto& w : r.csr_writes) {
    switch (w.first) {
      case kCsrVstart: vstart_ = uint32_t(w.second); break;
      case kCsrVl: vl_ = uint32_t(w.second); break;
      case kCsrVtype: vtype_ = w.second; break;
      case kCsrVxrm: vxrm_ = w.second & 3; break;
      case kCsrSatp: context_.satp = w.second; break;
      case kCsrMstatus: mstatus_ = w.second; break;
      case kCsrSstatus: mstatus_ = (mstatus_ & ~kSstatusMask) | (w.second & kSstatusMask); break;
      default: break;
    }
    if (w.first == kCsrVcsr) vxrm_ = (w.second >> 1) & 3;
    if ((w.first == kCsrVxsat || w.first == kCsrVcsr) && !is_vector_insn(insn)) {
      Event e;
      e.kind = EV_VXSAT_WRITE;
      e.line = r.line;
      e.pc = r.pc;
      e.insn = insn;
      e.context = context;
      e.vxsat = w.second & 1;
      log_.events.push_back(std::move(e));
    }
  }
  if (is_vector_insn(insn) && is_fault_only_first(insn) && !r.trap && r.has_vl_prefix) vl_ = r.prefix_vl;
  if (r.committed) context_.priv = r.priv;
  context_.sum = mstatus_ & kMstatusSum;
  context_.mxr = mstatus_ & kMstatusMxr;
}

}  // namespace

bool is_vector_insn(uint32_t insn) {
  unsigned opcode = insn & 0x7f;
  unsigned funct3 = (insn >> 12) & 7;
  if (opcode == kOpcodeOpV) return funct3 != 7;
  if (opcode == kOpcodeLoadFp || opcode == kOpcodeStoreFp) return funct3 == 0 || funct3 >= 5;
  return false;
}

bool is_vector_memory(uint32_t insn) {
  unsigned opcode = insn & 0x7f;
  return is_vector_insn(insn) && (opcode == kOpcodeLoadFp || opcode == kOpcodeStoreFp);
}

bool is_vector_load(uint32_t insn) { return is_vector_insn(insn) && (insn & 0x7f) == kOpcodeLoadFp; }

bool is_fault_only_first(uint32_t insn) {
  return is_vector_load(insn) && ((insn >> 26) & 3) == 0 && ((insn >> 20) & 31) == 0x10;
}

std::string parse_commit_log(const std::string& path, unsigned vlen, uint64_t tohost_va, CommitLog& log) {
  std::ifstream file(path);
  if (!file) return "cannot open commit log " + path;
  Parser parser(vlen, tohost_va, log);
  std::string text;
  uint64_t number = 0;
  while (std::getline(file, text)) {
    number++;
    std::string error = parser.line(text, number);
    if (!error.empty()) return path + ":" + std::to_string(number) + ": " + error;
  }
  std::string error = parser.finish();
  if (!error.empty()) return path + ": " + error;
  if (log.instructions == 0) return "commit log " + path + " holds no instruction";
  if (parser.trace_lines == 0 || parser.commit_lines == 0)
    return "commit log " + path + " needs both the instruction trace and the commits (Spike -l --log-commits)";
  return "";
}

}  // namespace kok
