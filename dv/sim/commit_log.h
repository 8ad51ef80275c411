#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace kok {

struct RegWrite {
  unsigned reg;
  std::vector<uint8_t> bytes;  // byte 0 of the register first
};

struct MemWrite {
  uint64_t va;
  unsigned size;
  uint64_t value;
};

enum EventKind {
  EV_VECTOR,       // dispatched to the unit
  EV_STORE,        // scalar store by the core
  EV_CONTEXT,      // satp, privilege, SUM or MXR changed, or sfence.vma
  EV_VXSAT_READ,   // the core read vxsat (or vcsr)
  EV_VXSAT_WRITE,  // the core wrote vxsat (or vcsr)
  EV_MARK,         // slti x0, x0, N opens measured region N, and N = 0 closes it
};

// Translation context in force for an event
struct Context {
  uint64_t satp = 0;
  unsigned priv = 3;
  bool sum = false;
  bool mxr = false;
  bool operator==(const Context& other) const {
    return satp == other.satp && priv == other.priv && sum == other.sum && mxr == other.mxr;
  }
  bool operator!=(const Context& other) const { return !(*this == other); }
};

struct Event {
  EventKind kind;
  uint64_t line = 0;  // log line number, for messages
  uint64_t pc = 0;
  uint32_t insn = 0;
  Context context;

  // vector operands as the core holds them before the instruction
  uint64_t rs1 = 0;
  uint64_t rs2 = 0;
  uint8_t vtype = 0;
  bool vill = true;
  uint32_t vl = 0;
  uint32_t vstart = 0;
  uint8_t vxrm = 0;

  // outcome on Spike
  bool trap = false;
  unsigned cause = 0;
  uint64_t tval = 0;
  uint32_t trap_vstart = 0;
  bool vl_written = false;  // fault-only-first trimmed vl
  uint32_t new_vl = 0;
  bool x_written = false;
  unsigned rd = 0;
  uint64_t x_value = 0;
  std::vector<RegWrite> vregs;
  std::vector<MemWrite> stores;  // vector element stores, or the scalar store
  bool flush = false;            // EV_CONTEXT caused by sfence.vma
  unsigned mark = 0;             // EV_MARK region number

  // Spike saturated (EV_VECTOR), or the value read or written by the core
  bool vxsat = false;
};

struct CommitLog {
  std::vector<Event> events;
  uint64_t instructions = 0;
  uint64_t vector_instructions = 0;
  uint64_t traps = 0;
  bool tohost_written = false;
  uint64_t tohost_value = 0;
};

bool is_vector_insn(uint32_t insn);
bool is_vector_memory(uint32_t insn);
bool is_vector_load(uint32_t insn);
bool is_fault_only_first(uint32_t insn);

// Parses a log written by Spike with -l and --log-commits. Returns an empty
// string on success, otherwise the reason with the line number.
std::string parse_commit_log(const std::string& path, unsigned vlen, uint64_t tohost_va, CommitLog& log);

}  // namespace kok
