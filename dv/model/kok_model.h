#pragma once

#include <cstdint>
#include <vector>

namespace kok {

struct Config {
  unsigned vlen;  // bits, VLENB = vlen / 8
};

class PhysMem {
 public:
  virtual ~PhysMem() = default;
  virtual uint8_t read8(uint64_t pa) = 0;
  virtual void write8(uint64_t pa, uint8_t v) = 0;
  // Physical bytes that do not exist give an access fault on translation.
  virtual bool accessible(uint64_t pa) { (void)pa; return true; }
};

// size 0 4K, 1 2M, 2 1G; fault 0 none, 1 page, 2 access
struct Walk {
  bool ok;
  uint64_t ppn;
  unsigned size;
  bool readable;  // R (or X with MXR) and A
  bool writable;  // W and D
  unsigned fault;
};

enum WalkFault { WALK_OK = 0, WALK_PAGE = 1, WALK_ACCESS = 2 };

class Sv39 {
 public:
  explicit Sv39(PhysMem& mem);
  void set_satp(uint64_t satp);
  void set_mode(unsigned priv /* 0 U, 1 S, 3 M */, bool sum, bool mxr);
  Walk walk(uint64_t vpn, bool store) const;

 private:
  PhysMem& mem_;
  uint64_t satp_ = 0;
  unsigned priv_ = 3;
  bool sum_ = false;
  bool mxr_ = false;
};

struct Dispatch {
  uint32_t insn;
  uint64_t rs1, rs2;
  uint8_t vtype;
  bool vill;
  uint32_t vl, vstart;
  uint8_t vxrm;
};

enum RespKind { RESP_DONE = 0, RESP_SCALAR = 1, RESP_VL = 2, RESP_TRAP = 3 };

enum Cause : unsigned {
  CAUSE_ILLEGAL_INSN = 2,
  CAUSE_LOAD_ACCESS = 5,
  CAUSE_STORE_ACCESS = 7,
  CAUSE_LOAD_PAGE_FAULT = 13,
  CAUSE_STORE_PAGE_FAULT = 15,
};

struct Response {
  RespKind kind;
  uint64_t data;    // scalar result or trimmed vl
  unsigned cause;
  uint32_t vstart;  // first faulting element
  uint64_t tval;
  bool vxsat;
};

class Model {
 public:
  Model(const Config& cfg, PhysMem& mem, const Sv39& mmu);
  void reset();
  Response execute(const Dispatch& d);
  const uint8_t* vreg(unsigned r) const;

  // Extensions for checkers that start from a known register state.
  void set_vreg(unsigned r, const uint8_t* bytes);
  // Accept every instruction the model can execute, not only the unit's
  // implemented list (used to replay Spike logs of the full set).
  void set_full_isa(bool full) { full_isa_ = full; }
  unsigned vlenb() const { return vlenb_; }

 private:
  struct Decoded;
  Response illegal(const Dispatch& d) const;
  Response exec_memory(const Dispatch& d);
  Response exec_vector(const Dispatch& d);
  Response exec_arith(const Dispatch& d, const Decoded& op);

  unsigned vlen_;
  unsigned vlenb_;
  PhysMem& mem_;
  const Sv39& mmu_;
  bool full_isa_ = false;
  std::vector<uint8_t> regs_;
};

}  // namespace kok
