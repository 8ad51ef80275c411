#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "kok_model.h"
#include "kok_model_arith.h"

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// MEMORY
class TestMemory : public kok::PhysMem {
 public:
  uint8_t read8(uint64_t pa) override {
    auto it = bytes.find(pa);
    return it == bytes.end() ? 0 : it->second;
  }
  void write8(uint64_t pa, uint8_t v) override {
    bytes[pa] = v;
    ++writes;
  }
  bool accessible(uint64_t pa) override { return pa < hole_start || pa >= hole_end; }
  void write64(uint64_t pa, uint64_t v) {
    for (unsigned b = 0; b < 8; ++b) bytes[pa + b] = static_cast<uint8_t>(v >> (8 * b));
  }
  uint64_t read_bytes(uint64_t pa, unsigned n) {
    uint64_t v = 0;
    for (unsigned b = 0; b < n; ++b) v |= static_cast<uint64_t>(read8(pa + b)) << (8 * b);
    return v;
  }
  std::map<uint64_t, uint8_t> bytes;
  uint64_t hole_start = 0x40000000;
  uint64_t hole_end = 0x50000000;
  unsigned writes = 0;
};

// PTE bits
constexpr uint64_t V = 1, R = 2, W = 4, X = 8, U = 16, A = 64, D = 128;

uint64_t pte(uint64_t ppn, uint64_t flags) { return (ppn << 10) | flags; }

// ENCODINGS
uint32_t opv(unsigned funct6, bool vm, unsigned vs2, unsigned vs1, unsigned funct3, unsigned vd) {
  return (funct6 << 26) | (static_cast<unsigned>(vm) << 25) | (vs2 << 20) | (vs1 << 15) |
         (funct3 << 12) | (vd << 7) | 0x57;
}

unsigned width_code(unsigned eew) { return eew == 8 ? 0 : eew == 16 ? 5 : eew == 32 ? 6 : 7; }

uint32_t vle(unsigned eew, unsigned vd, bool vm, unsigned lumop = 0, unsigned mop = 0) {
  return (mop << 26) | (static_cast<unsigned>(vm) << 25) | (lumop << 20) | (10u << 15) |
         (width_code(eew) << 12) | (vd << 7) | 0x07;
}

uint32_t vse(unsigned eew, unsigned vs3, bool vm) {
  return (static_cast<unsigned>(vm) << 25) | (10u << 15) | (width_code(eew) << 12) |
         (vs3 << 7) | 0x27;
}

uint8_t vtype(unsigned sew, int lmul_log2, bool ta = false, bool ma = false) {
  unsigned vsew = sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
  unsigned vlmul = lmul_log2 >= 0 ? static_cast<unsigned>(lmul_log2) : 8u + lmul_log2;
  return static_cast<uint8_t>((ma << 7) | (ta << 6) | (vsew << 3) | vlmul);
}

kok::Dispatch dispatch(uint32_t insn, uint8_t vt, uint32_t vl, uint64_t rs1 = 0) {
  return kok::Dispatch{insn, rs1, 0, vt, false, vl, 0, 0};
}

// funct6 values
constexpr unsigned kAdd = 0x00, kSub = 0x02, kRsub = 0x03, kMinu = 0x04, kMin = 0x05,
                   kMaxu = 0x06, kMax = 0x07, kAnd = 0x09, kXor = 0x0b, kMerge = 0x17,
                   kSll = 0x25, kSrl = 0x28, kSra = 0x29, kWxunary = 0x10, kMul = 0x25;
constexpr unsigned OPIVV = 0, OPMVV = 2, OPIVI = 3, OPIVX = 4;

struct Bench {
  explicit Bench(unsigned vlen) : mmu(mem), model(kok::Config{vlen}, mem, mmu), vlenb(vlen / 8) {}
  void set_reg(unsigned r, const std::vector<uint8_t>& bytes) {
    std::vector<uint8_t> full(vlenb, 0);
    std::memcpy(full.data(), bytes.data(), std::min<size_t>(bytes.size(), vlenb));
    model.set_vreg(r, full.data());
  }
  void fill_reg(unsigned r, uint8_t value) { set_reg(r, std::vector<uint8_t>(vlenb, value)); }
  uint64_t elem(unsigned r, unsigned eew, unsigned i) const {
    uint64_t offset = static_cast<uint64_t>(i) * eew / 8;
    uint64_t v = 0;
    for (unsigned b = 0; b < eew / 8; ++b) {
      uint64_t at = offset + b;
      v |= static_cast<uint64_t>(model.vreg(r + static_cast<unsigned>(at / vlenb))[at % vlenb])
           << (8 * b);
    }
    return v;
  }
  void set_elem(unsigned r, unsigned eew, unsigned i, uint64_t v) {
    uint64_t offset = static_cast<uint64_t>(i) * eew / 8;
    for (unsigned b = 0; b < eew / 8; ++b) {
      uint64_t at = offset + b;
      unsigned reg = r + static_cast<unsigned>(at / vlenb);
      std::vector<uint8_t> bytes(model.vreg(reg), model.vreg(reg) + vlenb);
      bytes[at % vlenb] = static_cast<uint8_t>(v >> (8 * b));
      model.set_vreg(reg, bytes.data());
    }
  }
  TestMemory mem;
  kok::Sv39 mmu;
  kok::Model model;
  unsigned vlenb;
};

bool is_illegal(const kok::Response& r, const kok::Dispatch& d) {
  return r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_ILLEGAL_INSN && r.tval == d.insn &&
         r.vstart == d.vstart;
}

bool is_done(const kok::Response& r) {
  return r.kind == kok::RESP_DONE && r.data == 0 && r.cause == 0 && r.vstart == 0 &&
         r.tval == 0 && !r.vxsat;
}

// SV39 WALKS
void test_sv39() {
  TestMemory mem;
  kok::Sv39 mmu(mem);
  const uint64_t root = 0x80010000, level1 = 0x80011000, level0 = 0x80012000;
  mmu.set_satp((8ull << 60) | (root >> 12));
  mmu.set_mode(1, false, false);

  // 0x80000000: level 1 table, 0x80000000 to 0x801fffff in 4K pages
  mem.write64(root + 2 * 8, pte(level1 >> 12, V));
  mem.write64(level1 + 0 * 8, pte(level0 >> 12, V));
  mem.write64(level0 + 0 * 8, pte(0x90000, V | R | W | A | D));    // remapped
  mem.write64(level0 + 1 * 8, pte(0x80001, V | R | W | A));        // D clear
  mem.write64(level0 + 2 * 8, pte(0x80002, V | R | W | D));        // A clear
  mem.write64(level0 + 3 * 8, pte(0x80003, V | R | W | A | D | U));
  mem.write64(level0 + 4 * 8, pte(0x80004, V | X | A | D));
  mem.write64(level0 + 5 * 8, pte(0x80005, V | W | A | D));        // W without R
  mem.write64(level0 + 6 * 8, pte(0x40000, V | R | W | A | D));    // physical hole
  mem.write64(level0 + 7 * 8, pte(0x80007, V | R | A | D));
  // 2M leaf at 0x80200000, misaligned 2M leaf at 0x80400000
  mem.write64(level1 + 1 * 8, pte(0xa0000, V | R | W | A | D));
  mem.write64(level1 + 2 * 8, pte(0xa0001, V | R | W | A | D));
  // 1G leaf at 0xc0000000
  mem.write64(root + 3 * 8, pte(0x100000, V | R | W | A | D));
  // non-leaf with A set
  mem.write64(root + 4 * 8, pte(level1 >> 12, V | A));

  kok::Walk w = mmu.walk(0x80000, false);
  check(w.ok && w.ppn == 0x90000 && w.size == 0 && w.readable && w.writable, "sv39 4K leaf");
  w = mmu.walk(0x80001, false);
  check(w.ok && w.readable && !w.writable, "sv39 D clear is not writable");
  w = mmu.walk(0x80001, true);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 store with D clear faults");
  w = mmu.walk(0x80002, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 A clear faults");
  w = mmu.walk(0x80003, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 U page from S without SUM");
  mmu.set_mode(1, true, false);
  w = mmu.walk(0x80003, false);
  check(w.ok && w.readable, "sv39 U page from S with SUM");
  mmu.set_mode(0, false, false);
  w = mmu.walk(0x80003, false);
  check(w.ok, "sv39 U page from U");
  w = mmu.walk(0x80000, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 S page from U");
  mmu.set_mode(1, false, false);
  w = mmu.walk(0x80004, false);
  check(w.ok && !w.readable && !w.writable, "sv39 execute-only without MXR");
  mmu.set_mode(1, false, true);
  w = mmu.walk(0x80004, false);
  check(w.ok && w.readable, "sv39 execute-only with MXR");
  mmu.set_mode(1, false, false);
  w = mmu.walk(0x80005, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 W without R is reserved");
  w = mmu.walk(0x80006, false);
  check(!w.ok && w.fault == kok::WALK_ACCESS, "sv39 leaf in a physical hole");
  w = mmu.walk(0x80008, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 invalid entry");
  w = mmu.walk(0x80234, true);
  check(w.ok && w.size == 1 && w.ppn == 0xa0000 && w.writable, "sv39 2M leaf");
  w = mmu.walk(0x80400, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 misaligned 2M leaf");
  w = mmu.walk(0xc1234, false);
  check(w.ok && w.size == 2 && w.ppn == 0x100000, "sv39 1G leaf");
  w = mmu.walk(0x100000, false);
  check(!w.ok && w.fault == kok::WALK_PAGE, "sv39 non-leaf with A set");
  mmu.set_mode(3, false, false);
  w = mmu.walk(0x12345, true);
  check(w.ok && w.ppn == 0x12345 && w.size == 0 && w.readable && w.writable, "sv39 M mode");
  mmu.set_mode(1, false, false);
  mmu.set_satp(0);
  w = mmu.walk(0x54321, false);
  check(w.ok && w.ppn == 0x54321, "sv39 bare");
  w = mmu.walk(0x40000, false);
  check(!w.ok && w.fault == kok::WALK_ACCESS, "sv39 bare hole");
}

// ARITHMETIC
void test_arithmetic(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  b.model.set_full_isa(false);

  // vadd.vv at SEW 8 wraps, masked-off and tail bytes stay
  for (unsigned i = 0; i < b.vlenb; ++i) {
    b.set_elem(1, 8, i, 0xf0 + i);
    b.set_elem(2, 8, i, 0x20);
  }
  b.fill_reg(3, 0xaa);
  kok::Dispatch d = dispatch(opv(kAdd, true, 1, 2, OPIVV, 3), vtype(8, 0), 5);
  kok::Response r = b.model.execute(d);
  check(is_done(r), "vadd response" + tag);
  check(b.elem(3, 8, 0) == 0x10 && b.elem(3, 8, 4) == 0x14 && b.elem(3, 8, 5) == 0xaa,
        "vadd.vv wraps and keeps the tail" + tag);

  // masked vsub.vx, mask 0b0101
  b.set_reg(0, {0x05});
  b.fill_reg(4, 0x55);
  d = dispatch(opv(kSub, false, 1, 0, OPIVX, 4), vtype(8, 0, true, true), 4, 0x1f1);
  r = b.model.execute(d);
  check(b.elem(4, 8, 0) == ((0xf0 - 0xf1) & 0xff) && b.elem(4, 8, 1) == 0x55 &&
            b.elem(4, 8, 2) == ((0xf2 - 0xf1) & 0xff) && b.elem(4, 8, 3) == 0x55,
        "masked vsub.vx, agnostic left undisturbed" + tag);

  // vrsub.vi with a negative immediate at SEW 16
  for (unsigned i = 0; i < 4; ++i) b.set_elem(6, 16, i, 100 * i);
  d = dispatch(opv(kRsub, true, 6, 0x1e, OPIVI, 7), vtype(16, 0), 4);
  b.model.execute(d);
  check(b.elem(7, 16, 0) == 0xfffe && b.elem(7, 16, 3) == ((-2 - 300) & 0xffff),
        "vrsub.vi -2" + tag);

  // shifts use the low log2(SEW) bits of the amount
  b.set_elem(8, 32, 0, 0x80000001);
  b.set_elem(8, 32, 1, 0x80000001);
  d = dispatch(opv(kSra, true, 8, 0, OPIVX, 9), vtype(32, 0), 2, 33);
  b.model.execute(d);
  check(b.elem(9, 32, 0) == 0xc0000000, "vsra.vx amount 33 is 1 at SEW 32" + tag);
  d = dispatch(opv(kSrl, true, 8, 31, OPIVI, 9), vtype(32, 0), 1);
  b.model.execute(d);
  check(b.elem(9, 32, 0) == 1, "vsrl.vi 31" + tag);
  d = dispatch(opv(kSll, true, 8, 0, OPIVX, 9), vtype(32, 0), 1, 0x24);
  b.model.execute(d);
  check(b.elem(9, 32, 0) == 0x10, "vsll.vx amount 36 is 4" + tag);

  // signed and unsigned minimum and maximum at SEW 64
  b.set_elem(10, 64, 0, 0xffffffffffffff00ull);
  b.set_elem(11, 64, 0, 5);
  d = dispatch(opv(kMin, true, 10, 11, OPIVV, 12), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(12, 64, 0) == 0xffffffffffffff00ull, "vmin.vv signed" + tag);
  d = dispatch(opv(kMinu, true, 10, 11, OPIVV, 12), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(12, 64, 0) == 5, "vminu.vv" + tag);
  d = dispatch(opv(kMax, true, 10, 11, OPIVV, 12), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(12, 64, 0) == 5, "vmax.vv signed" + tag);
  d = dispatch(opv(kMaxu, true, 10, 11, OPIVV, 12), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(12, 64, 0) == 0xffffffffffffff00ull, "vmaxu.vv" + tag);

  // vand.vx truncates rs1 to SEW, vxor.vi sign-extends the immediate
  b.set_elem(13, 16, 0, 0x1234);
  d = dispatch(opv(kAnd, true, 13, 0, OPIVX, 14), vtype(16, 0), 1, 0xffff00f0);
  b.model.execute(d);
  check(b.elem(14, 16, 0) == 0x0030, "vand.vx" + tag);
  d = dispatch(opv(kXor, true, 13, 0x10, OPIVI, 14), vtype(16, 0), 1);
  b.model.execute(d);
  check(b.elem(14, 16, 0) == (0x1234 ^ 0xfff0), "vxor.vi -16" + tag);

  // vmerge and vmv.v.i
  b.set_reg(0, {0x02});
  b.set_elem(15, 32, 0, 11);
  b.set_elem(15, 32, 1, 12);
  d = dispatch(opv(kMerge, false, 15, 0x0f, OPIVI, 16), vtype(32, 0), 2);
  b.model.execute(d);
  check(b.elem(16, 32, 0) == 11 && b.elem(16, 32, 1) == 15, "vmerge.vim" + tag);
  d = dispatch(opv(kMerge, true, 0, 0x1f, OPIVI, 16), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(16, 64, 0) == ~0ull, "vmv.v.i -1 at SEW 64" + tag);

  // vmv.x.s sign-extends element 0 whatever vl is
  b.set_elem(17, 16, 0, 0x8001);
  d = dispatch(opv(kWxunary, true, 17, 0, OPMVV, 5), vtype(16, 2), 0);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == 0xffffffffffff8001ull, "vmv.x.s with vl 0" + tag);

  // vl 0 leaves every register alone
  std::vector<uint8_t> before(b.model.vreg(3), b.model.vreg(3) + b.vlenb);
  d = dispatch(opv(kAdd, true, 1, 2, OPIVV, 3), vtype(8, 0), 0);
  r = b.model.execute(d);
  check(is_done(r) && std::memcmp(before.data(), b.model.vreg(3), b.vlenb) == 0,
        "vl 0 changes nothing" + tag);

  // LMUL 2 group spans two registers
  unsigned per_reg = b.vlenb / 4;
  for (unsigned i = 0; i < 2 * per_reg; ++i) b.set_elem(18, 32, i, i);
  d = dispatch(opv(kAdd, true, 18, 1, OPIVI, 20), vtype(32, 1), 2 * per_reg);
  b.model.execute(d);
  check(b.elem(20, 32, per_reg + 1) == per_reg + 2, "vadd.vi at LMUL 2" + tag);

  // fractional LMUL leaves the rest of the register
  b.fill_reg(22, 0x77);
  unsigned vlmax_f2 = b.vlenb / 2;
  d = dispatch(opv(kAdd, true, 1, 0, OPIVI, 22), vtype(8, -1, true), vlmax_f2);
  b.model.execute(d);
  check(b.elem(22, 8, vlmax_f2) == 0x77, "mf2 keeps the upper half" + tag);
}

// ILLEGAL INSTRUCTIONS
void test_illegal(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  const uint32_t add = opv(kAdd, true, 2, 4, OPIVV, 6);
  std::vector<uint8_t> before(b.model.vreg(6), b.model.vreg(6) + b.vlenb);

  kok::Dispatch d = dispatch(add, vtype(32, 1), 4);
  d.vill = true;
  check(is_illegal(b.model.execute(d), d), "vill" + tag);
  d = dispatch(add, vtype(32, 1), 4);
  d.vstart = 2;
  check(is_illegal(b.model.execute(d), d), "vstart on arithmetic" + tag);
  d = dispatch(opv(kWxunary, true, 2, 0, OPMVV, 5), vtype(32, 0), 4);
  d.vstart = 1;
  check(is_illegal(b.model.execute(d), d), "vstart on vmv.x.s" + tag);
  d = dispatch(opv(kAdd, true, 3, 4, OPIVV, 6), vtype(32, 1), 4);
  check(is_illegal(b.model.execute(d), d), "misaligned vs2 group" + tag);
  d = dispatch(opv(kAdd, true, 2, 4, OPIVV, 7), vtype(32, 1), 4);
  check(is_illegal(b.model.execute(d), d), "misaligned vd group" + tag);
  d = dispatch(opv(kAdd, false, 2, 4, OPIVV, 0), vtype(32, 0), 4);
  check(is_illegal(b.model.execute(d), d), "masked vd v0" + tag);
  d = dispatch(add, vtype(32, 1), vlen / 32 * 2 + 1);
  check(is_illegal(b.model.execute(d), d), "vl above VLMAX" + tag);
  d = dispatch(add, static_cast<uint8_t>(4), 1);
  check(is_illegal(b.model.execute(d), d), "reserved vlmul" + tag);
  d = dispatch(add, static_cast<uint8_t>(0x20), 1);
  check(is_illegal(b.model.execute(d), d), "reserved vsew" + tag);
  d = dispatch(add, vtype(64, -1), 1);
  check(is_illegal(b.model.execute(d), d), "SEW 64 at mf2" + tag);
  d = dispatch(opv(kMerge, true, 1, 4, OPIVV, 6), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "vmv.v.v with vs2 set" + tag);
  d = dispatch(opv(kRsub, true, 2, 4, OPIVV, 6), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "vrsub.vv is reserved" + tag);
  d = dispatch(opv(kMin, true, 2, 4, OPIVI, 6), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "vmin.vi is reserved" + tag);
  d = dispatch(opv(0, true, 2, 4, 1, 6), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "floating-point encoding" + tag);
  d = dispatch(opv(0x10, true, 0, 5, 7, 6), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "vsetvli is not dispatched" + tag);
  d = dispatch(vle(32, 0, false), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "masked load into v0" + tag);
  d = dispatch(vle(64, 4, true), vtype(8, 2), 1);
  check(is_illegal(b.model.execute(d), d), "EMUL 32" + tag);
  d = dispatch(vle(16, 4, true), vtype(8, 2), 1);
  check(is_illegal(b.model.execute(d), d), "load group misaligned for EMUL 8" + tag);
  d = dispatch(vle(32, 4, true) | (1u << 28), vtype(32, 0), 1);
  check(is_illegal(b.model.execute(d), d), "mew set" + tag);
  check(std::memcmp(before.data(), b.model.vreg(6), b.vlenb) == 0, "illegal leaves state" + tag);

  // every legal instruction is implemented by the unit
  d = dispatch(opv(0x2c, true, 4, 2, OPIVV, 6), vtype(32, 0), 4);
  check(is_done(b.model.execute(d)), "vnsrl.wv runs in the implemented list" + tag);
  b.model.set_full_isa(true);
  d = dispatch(opv(kMul, true, 2, 4, OPMVV, 6), vtype(32, 0), 4);
  check(is_done(b.model.execute(d)), "vmul.vv runs in the full set" + tag);
  d = dispatch(opv(0x27, true, 2, 4, OPMVV, 6), vtype(64, 0), 1);
  check(is_illegal(b.model.execute(d), d), "vmulh at SEW 64" + tag);
}

// MEMORY
// Sv39 tables of the test: 4K pages at 0x80000000, with a fault page, a page
// with D clear and a page mapped elsewhere.
void map_pages(Bench& b) {
  const uint64_t root = 0x80010000, level1 = 0x80011000, level0 = 0x80012000;
  b.mem.write64(root + 2 * 8, pte(level1 >> 12, V));
  b.mem.write64(level1 + 0, pte(level0 >> 12, V));
  for (uint64_t page = 0x20; page < 0x40; ++page) {
    b.mem.write64(level0 + page * 8, pte(0x80000 + page, V | R | W | A | D));
  }
  b.mem.write64(level0 + 0x30 * 8, pte(0x90000, V | R | W | A | D));  // remapped
  b.mem.write64(level0 + 0x31 * 8, 0);                                 // invalid
  b.mem.write64(level0 + 0x35 * 8, pte(0x80035, V | R | W | A));       // D clear
  b.mem.write64(level0 + 0x33 * 8, pte(0x40000, V | R | W | A | D));   // physical hole
  b.mmu.set_satp((8ull << 60) | (root >> 12));
  b.mmu.set_mode(1, false, false);
}

void test_memory(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  map_pages(b);
  const uint64_t base = 0x80020000;
  for (unsigned i = 0; i < 256; ++i) b.mem.bytes[base + i] = static_cast<uint8_t>(i * 7 + 1);

  // unit-stride load at SEW 16
  b.fill_reg(8, 0xee);
  kok::Dispatch d = dispatch(vle(16, 8, true), vtype(16, 0), 3, base + 2);
  kok::Response r = b.model.execute(d);
  check(is_done(r) && b.elem(8, 16, 0) == (uint64_t{15} | (uint64_t{22} << 8)) &&
            b.elem(8, 16, 2) == (uint64_t{43} | (uint64_t{50} << 8)) && b.elem(8, 16, 3) == 0xeeee,
        "vle16" + tag);

  // masked store writes only active elements
  b.set_reg(0, {0x06});
  for (unsigned i = 0; i < 4; ++i) b.set_elem(9, 32, i, 0x11111111u * (i + 1));
  unsigned writes = b.mem.writes;
  d = dispatch(vse(32, 9, false), vtype(32, 0), 4, base + 0x100);
  r = b.model.execute(d);
  check(is_done(r) && b.mem.writes - writes == 8 && b.mem.read_bytes(base + 0x104, 4) == 0x22222222 &&
            b.mem.read_bytes(base + 0x100, 4) == 0 && b.mem.read_bytes(base + 0x10c, 4) == 0,
        "masked vse32" + tag);

  // a load started at vstart keeps the elements below it
  b.fill_reg(10, 0x33);
  d = dispatch(vle(8, 10, true), vtype(8, 0), 8, base);
  d.vstart = 5;
  r = b.model.execute(d);
  check(is_done(r) && b.elem(10, 8, 4) == 0x33 && b.elem(10, 8, 5) == 36 && b.elem(10, 8, 7) == 50,
        "vle8 from vstart 5" + tag);

  // remapped page
  b.mem.bytes[0x90000010] = 0x5a;
  d = dispatch(vle(8, 11, true), vtype(8, 0), 1, 0x80030010);
  b.model.execute(d);
  check(b.elem(11, 8, 0) == 0x5a, "translation through a remapped page" + tag);

  // page fault at element 3 of a load running into the invalid page
  b.fill_reg(12, 0x99);
  uint64_t start = 0x80031000 - 12;
  d = dispatch(vle(32, 12, true), vtype(32, 0), 6, start);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_LOAD_PAGE_FAULT && r.vstart == 3 &&
            r.tval == 0x80031000,
        "load page fault at element 3" + tag);
  check(b.elem(12, 32, 2) != 0x99999999 && b.elem(12, 32, 3) == 0x99999999 &&
            b.elem(12, 32, 5) == 0x99999999,
        "elements before the fault written, the rest kept" + tag);

  // a misaligned element that straddles into the invalid page faults on the second page
  d = dispatch(vle(32, 12, true), vtype(32, 0), 6, 0x80031000 - 10);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.vstart == 2 && r.tval == 0x80031000,
        "straddling element faults with tval on the second page" + tag);

  // the same fault masked off is no fault
  b.set_reg(0, {0x03});
  d = dispatch(vle(32, 12, false), vtype(32, 0), 6, start);
  r = b.model.execute(d);
  check(is_done(r), "masked-off faulting element" + tag);

  // store running into a page with D clear stops at element 2
  writes = b.mem.writes;
  d = dispatch(vse(64, 9, true), vtype(64, 0), 4, 0x80035000 - 16);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_STORE_PAGE_FAULT && r.vstart == 2 &&
            r.tval == 0x80035000 && b.mem.writes - writes == 16,
        "store page fault at element 2" + tag);

  // access fault through the physical hole
  d = dispatch(vle(8, 13, true), vtype(8, 0), 1, 0x80033000);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_LOAD_ACCESS && r.vstart == 0,
        "load access fault" + tag);
  d = dispatch(vse(8, 13, true), vtype(8, 0), 1, 0x80033000);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_STORE_ACCESS, "store access fault" + tag);

  // a misaligned element split across two pages mapped apart
  b.mem.bytes[0x8002fffe] = 0x01;
  b.mem.bytes[0x8002ffff] = 0x02;
  b.mem.bytes[0x90000000] = 0x03;
  b.mem.bytes[0x90000001] = 0x04;
  d = dispatch(vle(32, 14, true), vtype(32, 0), 1, 0x8002fffe);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(14, 32, 0) == 0x04030201, "element split across pages" + tag);
  b.set_elem(14, 32, 0, 0xa1b2c3d4);
  d = dispatch(vse(32, 14, true), vtype(32, 0), 1, 0x8002fffd);
  b.model.execute(d);
  check(b.mem.read_bytes(0x8002fffd, 3) == 0xb2c3d4 && b.mem.read8(0x90000000) == 0xa1,
        "store split across pages" + tag);

  // line-straddling element inside one page
  d = dispatch(vle(64, 15, true), vtype(64, 0), 1, base + 60);
  b.model.execute(d);
  check(b.elem(15, 64, 0) == b.mem.read_bytes(base + 60, 8), "line-straddling element" + tag);

  // non-canonical address
  d = dispatch(vle(8, 13, true), vtype(8, 0), 1, 0x0000008000000000ull);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_LOAD_PAGE_FAULT &&
            r.tval == 0x0000008000000000ull,
        "non-canonical address" + tag);

  // fault-only-first trims past element 0 and traps at element 0 (full set)
  b.model.set_full_isa(true);
  b.fill_reg(16, 0x44);
  d = dispatch(vle(32, 16, true, 0x10), vtype(32, 0), 6, start);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_VL && r.data == 3 && b.elem(16, 32, 3) == 0x44444444,
        "fault-only-first trims vl" + tag);
  d = dispatch(vle(32, 16, true, 0x10), vtype(32, 0), 6, 0x80031000);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.vstart == 0, "fault-only-first at element 0 traps" + tag);
}

// Any memory form: nf fields, mop 0 unit, 1 unordered, 2 strided, 3 ordered
uint32_t vmem(bool store, unsigned eew, unsigned vd, bool vm, unsigned vs2_or_lumop, unsigned mop,
              unsigned fields = 1) {
  return ((fields - 1) << 29) | (mop << 26) | (static_cast<unsigned>(vm) << 25) |
         (vs2_or_lumop << 20) | (10u << 15) | (width_code(eew) << 12) | (vd << 7) |
         (store ? 0x27u : 0x07u);
}

// Strided, indexed, segment, whole-register and mask forms, with elements
// that straddle lines and pages, which Spike cannot check
void test_memory_forms(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  map_pages(b);
  b.model.set_full_isa(true);
  const uint64_t base = 0x80020000;
  for (unsigned i = 0; i < 4096; ++i) b.mem.bytes[base + i] = static_cast<uint8_t>(i * 13 + 5);

  // strided elements straddling lines
  kok::Dispatch d = dispatch(vmem(false, 32, 8, true, 11, 2), vtype(32, 0), 4, base + 3);
  d.rs2 = 61;
  kok::Response r = b.model.execute(d);
  bool ok = is_done(r);
  for (unsigned i = 0; i < 4; ++i) ok = ok && b.elem(8, 32, i) == b.mem.read_bytes(base + 3 + 61 * i, 4);
  check(ok, "vlse32 straddling lines" + tag);

  // negative stride store with element 1 split across pages mapped apart
  for (unsigned i = 0; i < 3; ++i) b.set_elem(9, 64, i, 0x0102030405060708ull * (i + 1));
  d = dispatch(vmem(true, 64, 9, true, 11, 2), vtype(64, 0), 3, 0x80030000 + 0x40 - 2);
  d.rs2 = static_cast<uint64_t>(-0x40);
  r = b.model.execute(d);
  uint64_t element1 = 0x0102030405060708ull * 2;
  check(is_done(r) && b.mem.read_bytes(0x8002fffe, 2) == (element1 & 0xffff) &&
            b.mem.read_bytes(0x90000000, 6) == (element1 >> 16) &&
            b.mem.read_bytes(0x9000003e, 8) == 0x0102030405060708ull,
        "vsse64 negative stride, element split across pages" + tag);

  // gather: index EEW 8 at data EEW 64, element 2 split across pages mapped apart
  b.set_reg(2, {0x00, 0x10, 0xfa, 0x08});
  for (unsigned i = 0; i < 8; ++i) b.mem.bytes[0x90000000 + i] = static_cast<uint8_t>(0xc0 + i);
  b.fill_reg(16, 0x77);
  d = dispatch(vmem(false, 8, 16, true, 2, 1), vtype(64, 1), 4, 0x8002ff00);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 64, 0) == b.mem.read_bytes(0x8002ff00, 8) &&
            b.elem(16, 64, 2) == (b.mem.read_bytes(0x8002fffa, 6) | (0xc1c0ull << 48)) &&
            b.elem(16, 64, 3) == b.mem.read_bytes(0x8002ff08, 8),
        "vluxei8 at SEW 64, element split across pages" + tag);

  // gather fault on the second page of a split element
  b.set_reg(2, {0x00, 0x00, 0x04, 0x00, 0xfe, 0x0f, 0x00, 0x00});
  b.fill_reg(17, 0x55);
  d = dispatch(vmem(false, 16, 17, true, 2, 3), vtype(32, 0), 4, 0x80030000 + 0x10);
  d.rs1 = 0x80030000;
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_LOAD_PAGE_FAULT && r.vstart == 2 &&
            r.tval == 0x80031000 && b.elem(17, 32, 1) == b.mem.read_bytes(0x90000004, 4) &&
            b.elem(17, 32, 2) == 0x55555555,
        "vloxei16 fault on the second page of element 2" + tag);

  // ordered scatter with a repeated address keeps the last element
  b.set_reg(3, {0x10, 0x00, 0x10, 0x00});
  b.set_elem(18, 16, 0, 0xaaaa);
  b.set_elem(18, 16, 1, 0xbbbb);
  d = dispatch(vmem(true, 8, 18, true, 3, 3), vtype(16, 0), 4, base + 0x800);
  r = b.model.execute(d);
  check(is_done(r) && b.mem.read_bytes(base + 0x810, 2) == 0 && b.mem.read_bytes(base + 0x800, 2) == 0,
        "vsoxei8 with indices 0x10 and 0 in element order" + tag);
  b.set_reg(3, {0x10, 0x10, 0x10});
  b.set_elem(18, 16, 2, 0xcccc);
  d = dispatch(vmem(true, 8, 18, true, 3, 3), vtype(16, 0), 3, base + 0x800);
  r = b.model.execute(d);
  check(is_done(r) && b.mem.read_bytes(base + 0x810, 2) == 0xcccc, "vsoxei8 duplicates, last wins" + tag);

  // segment load, field 1 of segment 2 straddles into the invalid page
  b.fill_reg(20, 0x11);
  b.fill_reg(21, 0x22);
  b.fill_reg(22, 0x33);
  d = dispatch(vmem(false, 16, 20, true, 0, 0, 3), vtype(16, 0), 4, 0x80031000 - 15);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.vstart == 2 && r.tval == 0x80031000 &&
            b.elem(20, 16, 2) == b.mem.read_bytes(0x80031000 - 15 + 12, 2) &&
            b.elem(21, 16, 2) == 0x2222 && b.elem(21, 16, 1) == b.mem.read_bytes(0x80031000 - 15 + 8, 2) &&
            b.elem(22, 16, 2) == 0x3333,
        "vlseg3e16 faults in field 1 of segment 2, field 0 kept" + tag);

  // segment store stops before the faulting field
  unsigned writes = b.mem.writes;
  d = dispatch(vmem(true, 16, 20, true, 0, 0, 3), vtype(16, 0), 4, 0x80035000 - 15);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_TRAP && r.cause == kok::CAUSE_STORE_PAGE_FAULT && r.vstart == 2 &&
            r.tval == 0x80035000 && b.mem.writes - writes == 14,
        "vsseg3e16 stops at field 1 of segment 2" + tag);

  // fault-only-first segment trims to the faulting segment
  b.fill_reg(21, 0x22);
  d = dispatch(vmem(false, 16, 20, true, 0x10, 0, 3), vtype(16, 0), 4, 0x80031000 - 15);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_VL && r.data == 2 && b.elem(21, 16, 2) == 0x2222, "vlseg3e16ff trims to 2" + tag);

  // whole-register load with vill set uses every byte
  d = dispatch(vmem(false, 64, 24, true, 8, 0, 2), vtype(8, 0), 0, base);
  d.vill = true;
  r = b.model.execute(d);
  check(is_done(r) && b.elem(25, 8, b.vlenb - 1) == b.mem.read8(base + 2 * b.vlenb - 1),
        "vl2re64 with vill set" + tag);
  d = dispatch(vmem(true, 8, 24, true, 8, 0, 2), vtype(8, 0), 0, base + 0x800 + 1);
  d.vill = true;
  d.vstart = 3;
  writes = b.mem.writes;
  r = b.model.execute(d);
  check(is_done(r) && b.mem.writes - writes == 2 * b.vlenb - 3, "vs2r from vstart 3, misaligned" + tag);

  // mask load moves ceil(vl / 8) bytes
  b.fill_reg(26, 0x99);
  d = dispatch(vmem(false, 8, 26, true, 0xb, 0), vtype(64, 3), 17, base);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(26, 8, 2) == b.mem.read8(base + 2) && b.elem(26, 8, 3) == 0x99, "vlm.v evl" + tag);

  // illegal forms
  d = dispatch(vmem(false, 64, 8, true, 2, 1), vtype(8, 3), 4, base);
  check(is_illegal(b.model.execute(d), d), "index EMUL 64 is illegal" + tag);
  d = dispatch(vmem(false, 32, 8, true, 8, 1, 2), vtype(32, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "indexed segment over its index" + tag);
  d = dispatch(vmem(false, 32, 8, true, 0, 0, 3), vtype(32, 2), 4, base);
  check(is_illegal(b.model.execute(d), d), "three fields at EMUL 4" + tag);
  d = dispatch(vmem(false, 32, 28, true, 0, 0, 5), vtype(32, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "segment past v31" + tag);
  d = dispatch(vmem(false, 8, 8, true, 8, 0, 3), vtype(8, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "vl3re8 is reserved" + tag);
  d = dispatch(vmem(false, 8, 8, false, 0xb, 0), vtype(8, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "masked vlm.v is reserved" + tag);
}

// CROSS-LANE
// Permutations, reductions and mask operations worked by hand from RVV 1.0
void test_cross_lane(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  b.model.set_full_isa(true);
  const unsigned vlmax16 = vlen / 16;
  auto load_ramp = [&](unsigned reg, unsigned sew, unsigned count, uint64_t step) {
    for (unsigned i = 0; i < count; ++i) b.set_elem(reg, sew, i, (i + 1) * step);
  };

  // vrgather.vv at SEW 16: indices at and past VLMAX read zero
  load_ramp(8, 16, vlmax16, 0x0101);
  b.fill_reg(16, 0xee);
  b.set_elem(12, 16, 0, 2);
  b.set_elem(12, 16, 1, 0);
  b.set_elem(12, 16, 2, vlmax16);
  b.set_elem(12, 16, 3, 0xffff);
  b.set_elem(12, 16, 4, vlmax16 - 1);
  kok::Dispatch d = dispatch(opv(0x0c, true, 8, 12, OPIVV, 16), vtype(16, 0), 5);
  kok::Response r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 16, 0) == 0x0303 && b.elem(16, 16, 1) == 0x0101 && b.elem(16, 16, 2) == 0 &&
            b.elem(16, 16, 3) == 0 && b.elem(16, 16, 4) == ((vlmax16 * 0x0101) & 0xffff) &&
            b.elem(16, 16, 5) == 0xeeee,
        "vrgather.vv indices past VLMAX" + tag);

  // vrgather.vx takes the whole of rs1, not its low SEW bits
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0c, true, 8, 1, OPIVX, 16), vtype(8, 0), 4, (1ull << 63) + 1);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 8, 0) == 0 && b.elem(16, 8, 3) == 0 && b.elem(16, 8, 4) == 0xee,
        "vrgather.vx with rs1 2^63 + 1" + tag);
  d = dispatch(opv(0x0c, true, 8, 1, OPIVX, 16), vtype(8, 0), 4, vlen / 8 - 1);
  b.model.execute(d);
  check(b.elem(16, 8, 2) == b.elem(8, 8, vlen / 8 - 1), "vrgather.vx at VLMAX - 1" + tag);

  // vrgather.vi 31 at SEW 64 and LMUL 1 is past VLMAX on both builds
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0c, false, 8, 31, OPIVI, 16), vtype(64, 0), vlen / 64);
  b.set_reg(0, {0x05});
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 64, 0) == 0 && b.elem(16, 64, 1) == 0xeeeeeeeeeeeeeeeeull && b.elem(16, 64, 2) == 0,
        "masked vrgather.vi 31 at SEW 64" + tag);

  // vrgatherei16 at SEW 64 reads 16-bit indices
  b.fill_reg(16, 0xee);
  b.set_elem(12, 16, 0, 1);
  b.set_elem(12, 16, 1, 0x8000);
  d = dispatch(opv(0x0e, true, 8, 12, OPIVV, 16), vtype(64, 0), 2);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 64, 0) == b.elem(8, 64, 1) && b.elem(16, 64, 1) == 0, "vrgatherei16 at SEW 64" + tag);

  // slides
  load_ramp(8, 16, vlmax16, 1);
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0e, true, 8, 1, OPIVX, 16), vtype(16, 0), 6, 2);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 16, 1) == 0xeeee && b.elem(16, 16, 2) == 1 && b.elem(16, 16, 5) == 4 &&
            b.elem(16, 16, 6) == 0xeeee,
        "vslideup.vx 2 keeps the elements below the offset" + tag);
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0f, true, 8, 1, OPIVX, 16), vtype(16, 0), vlmax16, vlmax16 - 1);
  b.model.execute(d);
  check(b.elem(16, 16, 0) == vlmax16 && b.elem(16, 16, 1) == 0 && b.elem(16, 16, vlmax16 - 1) == 0,
        "vslidedown.vx VLMAX - 1 zeroes past the source" + tag);
  d = dispatch(opv(0x0f, true, 8, 1, OPIVX, 16), vtype(16, 0), 3, ~0ull);
  b.model.execute(d);
  check(b.elem(16, 16, 0) == 0 && b.elem(16, 16, 2) == 0, "vslidedown.vx 2^64 - 1" + tag);
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0e, true, 8, 1, 6, 16), vtype(32, 0), 3, 0x1122334455667788ull);
  b.model.execute(d);
  check(b.elem(16, 32, 0) == 0x55667788 && b.elem(16, 32, 1) == b.elem(8, 32, 0) && b.elem(16, 32, 3) == 0xeeeeeeee,
        "vslide1up.vx at SEW 32" + tag);
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x0f, true, 8, 1, 6, 16), vtype(32, 0), 3, 0x1122334455667788ull);
  b.model.execute(d);
  check(b.elem(16, 32, 0) == b.elem(8, 32, 1) && b.elem(16, 32, 2) == 0x55667788 && b.elem(16, 32, 3) == 0xeeeeeeee,
        "vslide1down.vx puts rs1 at vl - 1" + tag);

  // vcompress packs the selected elements and leaves the rest
  b.fill_reg(16, 0xee);
  b.set_reg(4, {0x16});
  d = dispatch(opv(0x17, true, 8, 4, OPMVV, 16), vtype(16, 0), 5);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 16, 0) == 2 && b.elem(16, 16, 1) == 3 && b.elem(16, 16, 2) == 5 &&
            b.elem(16, 16, 3) == 0xeeee,
        "vcompress.vm" + tag);

  // vredsum with vd inside the vs2 group reads vs2 as it was
  for (unsigned i = 0; i < 2 * vlmax16; ++i) b.set_elem(8, 16, i, i + 1);
  b.set_elem(20, 16, 0, 1000);
  d = dispatch(opv(0x00, true, 8, 20, OPMVV, 9), vtype(16, 1), 2 * vlmax16);
  r = b.model.execute(d);
  uint64_t n = 2 * vlmax16;
  check(is_done(r) && b.elem(9, 16, 0) == ((1000 + n * (n + 1) / 2) & 0xffff) && b.elem(9, 16, 1) == vlmax16 + 2,
        "vredsum into its own vs2 group" + tag);

  // masked reductions: every element off gives vs1[0], vl 0 writes nothing
  b.set_reg(0, {0x00});
  b.set_elem(20, 32, 0, 0x12345678);
  b.fill_reg(21, 0xee);
  d = dispatch(opv(0x07, false, 8, 20, OPMVV, 21), vtype(32, 0), 8);
  b.model.execute(d);
  check(b.elem(21, 32, 0) == 0x12345678 && b.elem(21, 32, 1) == 0xeeeeeeee, "vredmax with every element off" + tag);
  b.fill_reg(21, 0xee);
  d = dispatch(opv(0x07, true, 8, 20, OPMVV, 21), vtype(32, 0), 0);
  b.model.execute(d);
  check(b.elem(21, 32, 0) == 0xeeeeeeee, "vredmax at vl 0" + tag);
  b.set_reg(0, {0x0f});
  b.set_elem(20, 8, 0, 0x44);
  d = dispatch(opv(0x00, false, 8, 20, OPMVV, 0), vtype(8, 0), 8);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(0, 8, 0) == 0x47, "masked vredsum into v0 is legal" + tag);

  // vwredsum sign-extends SEW 8 elements into a 16-bit sum
  b.set_reg(10, {0xff, 0xff, 0x80});
  b.set_elem(20, 16, 0, 0x0100);
  d = dispatch(opv(0x31, true, 10, 20, OPIVV, 21), vtype(8, 0), 3);
  b.model.execute(d);
  check(b.elem(21, 16, 0) == 0x007e, "vwredsum 256 - 1 - 1 - 128" + tag);
  d = dispatch(opv(0x30, true, 10, 20, OPIVV, 21), vtype(8, 0), 3);
  b.model.execute(d);
  check(b.elem(21, 16, 0) == 0x037e, "vwredsumu 256 + 255 + 255 + 128" + tag);

  // scalar results
  b.set_reg(4, {0x00, 0x5a});
  b.set_reg(0, {0xff, 0x0f});
  d = dispatch(opv(0x10, true, 4, 0x10, OPMVV, 5), vtype(8, 0), 16);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == 4, "vcpop.m" + tag);
  d = dispatch(opv(0x10, false, 4, 0x10, OPMVV, 5), vtype(8, 0), 16);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == 2, "masked vcpop.m" + tag);
  d = dispatch(opv(0x10, true, 4, 0x11, OPMVV, 5), vtype(8, 0), 16);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == 9, "vfirst.m" + tag);
  d = dispatch(opv(0x10, true, 4, 0x11, OPMVV, 5), vtype(8, 0), 9);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == ~0ull, "vfirst.m with no bit below vl" + tag);
  d = dispatch(opv(0x10, true, 4, 0x10, OPMVV, 5), vtype(8, 0), 0);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_SCALAR && r.data == 0, "vcpop.m at vl 0" + tag);

  // set-before, set-including and set-only first, and iota
  b.set_reg(4, {0x00, 0x5a});
  b.fill_reg(6, 0xcc);
  d = dispatch(opv(0x14, true, 4, 1, OPMVV, 6), vtype(8, 0), 16);
  b.model.execute(d);
  check(b.elem(6, 16, 0) == 0x01ff && b.elem(6, 8, 2) == 0xcc, "vmsbf.m" + tag);
  d = dispatch(opv(0x14, true, 4, 3, OPMVV, 6), vtype(8, 0), 16);
  b.model.execute(d);
  check(b.elem(6, 16, 0) == 0x03ff, "vmsif.m" + tag);
  d = dispatch(opv(0x14, true, 4, 2, OPMVV, 6), vtype(8, 0), 16);
  b.model.execute(d);
  check(b.elem(6, 16, 0) == 0x0200, "vmsof.m" + tag);
  b.set_reg(0, {0xff, 0xf5});
  b.fill_reg(6, 0xcc);
  d = dispatch(opv(0x14, false, 4, 1, OPMVV, 6), vtype(8, 0), 16);
  b.model.execute(d);
  check(b.elem(6, 16, 0) == 0x0dff, "masked vmsbf.m skips inactive bits" + tag);
  b.fill_reg(16, 0xee);
  d = dispatch(opv(0x14, false, 4, 0x10, OPMVV, 16), vtype(8, 0), 16);
  b.model.execute(d);
  check(b.elem(16, 8, 7) == 0 && b.elem(16, 8, 9) == 0xee && b.elem(16, 8, 10) == 0 && b.elem(16, 8, 12) == 0 &&
            b.elem(16, 8, 13) == 1 && b.elem(16, 8, 14) == 1 && b.elem(16, 8, 15) == 2 && b.elem(16, 8, 16) == 0xee,
        "masked viota.m counts active bits" + tag);

  // whole-register moves ignore vtype and vl
  b.fill_reg(24, 0x31);
  b.fill_reg(25, 0x32);
  d = dispatch(opv(0x27, true, 24, 1, OPIVI, 2), vtype(8, 0), 0);
  d.vill = true;
  r = b.model.execute(d);
  check(is_done(r) && b.elem(2, 8, 0) == 0x31 && b.elem(3, 8, b.vlenb - 1) == 0x32, "vmv2r.v with vill set" + tag);

  // reserved encodings and overlaps
  struct {
    uint32_t insn;
    uint8_t vt;
    const char* what;
  } illegal_forms[] = {
      {opv(0x0c, true, 8, 16, OPIVV, 16), vtype(16, 0), "vrgather.vv vd on vs1"},
      {opv(0x0c, true, 8, 16, OPIVV, 8), vtype(16, 1), "vrgather.vv vd on the vs2 group"},
      {opv(0x0c, true, 8, 3, OPIVI, 8), vtype(16, 0), "vrgather.vi vd on vs2"},
      {opv(0x0e, true, 8, 12, OPIVV, 16), vtype(8, 3), "vrgatherei16 at EMUL 16"},
      {opv(0x0e, true, 8, 11, OPIVV, 10), vtype(64, 1), "vrgatherei16 vd on its index"},
      {opv(0x0e, true, 8, 1, OPIVI, 8), vtype(32, 1), "vslideup.vi vd on the vs2 group"},
      {opv(0x0e, true, 8, 1, OPIVX, 8), vtype(32, 0), "vslideup.vx vd on vs2"},
      {opv(0x0e, true, 8, 1, 6, 8), vtype(32, 0), "vslide1up.vx vd on vs2"},
      {opv(0x0f, false, 8, 1, OPIVI, 0), vtype(32, 0), "masked vslidedown into v0"},
      {opv(0x17, false, 8, 4, OPMVV, 16), vtype(16, 0), "masked vcompress"},
      {opv(0x17, true, 8, 4, OPMVV, 8), vtype(16, 1), "vcompress vd on the vs2 group"},
      {opv(0x17, true, 8, 16, OPMVV, 16), vtype(16, 0), "vcompress vd on vs1"},
      {opv(0x14, true, 4, 0x10, OPMVV, 4), vtype(16, 0), "viota.m vd on vs2"},
      {opv(0x14, true, 5, 0x10, OPMVV, 4), vtype(16, 1), "viota.m vs2 inside vd group"},
      {opv(0x14, false, 4, 0x10, OPMVV, 0), vtype(16, 0), "masked viota.m into v0"},
      {opv(0x14, true, 4, 1, OPMVV, 4), vtype(16, 0), "vmsbf.m vd on vs2"},
      {opv(0x14, false, 4, 3, OPMVV, 0), vtype(16, 0), "masked vmsif.m into v0"},
      {opv(0x00, true, 9, 1, OPMVV, 2), vtype(16, 1), "vredsum vs2 misaligned"},
      {opv(0x31, true, 8, 1, OPIVV, 2), vtype(64, 0), "vwredsum at SEW 64"},
      {opv(0x10, true, 4, 0x12, OPMVV, 5), vtype(8, 0), "VWXUNARY0 vs1 0x12"},
      {opv(0x27, true, 24, 2, OPIVI, 2), vtype(8, 0), "vmv3r.v"},
      {opv(0x27, true, 0, 15, OPIVI, 16), vtype(8, 0), "vmv16r.v"},
      {opv(0x27, true, 0, 31, OPIVI, 0), vtype(8, 0), "vmv32r.v"},
      {opv(0x27, true, 25, 1, OPIVI, 2), vtype(8, 0), "vmv2r.v vs2 misaligned"},
      {opv(0x27, false, 24, 0, OPIVI, 2), vtype(8, 0), "masked vmv1r.v"},
  };
  for (const auto& form : illegal_forms) {
    d = dispatch(form.insn, form.vt, 2);
    check(is_illegal(b.model.execute(d), d), std::string(form.what) + " is illegal" + tag);
  }
  d = dispatch(opv(0x10, true, 4, 0x10, OPMVV, 5), vtype(8, 0), 16);
  d.vstart = 1;
  check(is_illegal(b.model.execute(d), d), "vcpop.m with vstart 1" + tag);
  d = dispatch(opv(0x27, true, 24, 0, OPIVI, 2), vtype(8, 0), 16);
  d.vstart = 1;
  check(is_illegal(b.model.execute(d), d), "vmv1r.v with vstart 1" + tag);
}

// WIDENING, NARROWING AND EXTENSION
void test_widen_narrow(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  b.model.set_full_isa(true);

  // vwadd.vv -128 + -1, vwaddu.wv wraps at 16 bits
  b.set_reg(9, {0x80, 0x7f});
  b.set_reg(10, {0xff, 0x7f});
  b.fill_reg(16, 0xee);
  b.fill_reg(17, 0xee);
  kok::Dispatch d = dispatch(opv(0x31, true, 9, 10, OPMVV, 16), vtype(8, 0), 2);
  kok::Response r = b.model.execute(d);
  check(is_done(r) && b.elem(16, 16, 0) == 0xff7f && b.elem(16, 16, 1) == 0x00fe && b.elem(16, 16, 2) == 0xeeee,
        "vwadd.vv at SEW 8" + tag);
  b.set_elem(12, 16, 0, 0xffff);
  b.set_reg(10, {0x01});
  d = dispatch(opv(0x34, true, 12, 10, OPMVV, 16), vtype(8, 0), 1);
  b.model.execute(d);
  check(b.elem(16, 16, 0) == 0, "vwaddu.wv wraps" + tag);

  // vwmaccsu: signed vs1 times unsigned vs2
  b.set_elem(16, 32, 0, 5);
  b.set_elem(9, 16, 0, 0xffff);
  b.set_elem(10, 16, 0, 0xffff);
  d = dispatch(opv(0x3f, true, 9, 10, OPMVV, 16), vtype(16, 0), 1);
  b.model.execute(d);
  check(b.elem(16, 32, 0) == static_cast<uint32_t>(5 - 65535), "vwmaccsu.vv -1 * 65535 + 5" + tag);

  // narrowing shift and clips at SEW 8 from 16-bit sources
  b.set_elem(12, 16, 0, 0x0ff8);
  b.set_elem(12, 16, 1, 0x8000);
  b.set_elem(12, 16, 2, 0x0017);
  b.fill_reg(20, 0xee);
  d = dispatch(opv(0x2e, true, 12, 4, OPIVI, 20), vtype(8, 0), 3);
  r = b.model.execute(d);
  check(r.kind == kok::RESP_DONE && r.vxsat && b.elem(20, 8, 0) == 0xff && b.elem(20, 8, 1) == 0xff &&
            b.elem(20, 8, 2) == 0x01,
        "vnclipu.wi 4 under rnu saturates" + tag);
  d.vxrm = 2;
  r = b.model.execute(d);
  check(r.vxsat && b.elem(20, 8, 0) == 0xff && b.elem(20, 8, 2) == 0x01, "vnclipu.wi 4 under rdn" + tag);
  d = dispatch(opv(0x2e, true, 12, 4, OPIVI, 20), vtype(8, 0), 1);
  d.vxrm = 2;
  r = b.model.execute(d);
  check(!r.vxsat && b.elem(20, 8, 0) == 0xff, "vnclipu.wi 4 under rdn fits" + tag);
  d = dispatch(opv(0x2f, true, 12, 1, OPIVX, 20), vtype(8, 0), 3, 0x13);
  d.vxrm = 3;
  r = b.model.execute(d);
  check(r.vxsat && b.elem(20, 8, 0) == 0x7f && b.elem(20, 8, 1) == 0x80 && b.elem(20, 8, 2) == 0x03,
        "vnclip.wx shifts by the low 4 bits under rod" + tag);
  d = dispatch(opv(0x2d, true, 12, 15, OPIVI, 20), vtype(8, 0), 2);
  r = b.model.execute(d);
  check(is_done(r) && b.elem(20, 8, 0) == 0x00 && b.elem(20, 8, 1) == 0xff, "vnsra.wi 15" + tag);

  // extension by 8
  b.set_reg(9, {0x80});
  d = dispatch(opv(0x12, true, 9, 2, OPMVV, 16), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(16, 64, 0) == 0x80, "vzext.vf8" + tag);
  d = dispatch(opv(0x12, true, 9, 3, OPMVV, 16), vtype(64, 0), 1);
  b.model.execute(d);
  check(b.elem(16, 64, 0) == 0xffffffffffffff80ull, "vsext.vf8" + tag);

  // overlaps that RVV allows
  struct {
    uint32_t insn;
    uint8_t vt;
    bool legal;
    const char* what;
  } forms[] = {
      {opv(0x31, true, 9, 12, OPMVV, 8), vtype(8, 0), true, "vwadd.vv vs2 in the high half of vd"},
      {opv(0x31, true, 8, 12, OPMVV, 8), vtype(8, 0), false, "vwadd.vv vs2 in the low half of vd"},
      {opv(0x31, true, 12, 9, OPMVV, 8), vtype(8, 0), true, "vwadd.vv vs1 in the high half of vd"},
      {opv(0x31, true, 8, 12, OPMVV, 8), vtype(8, -1), false, "vwadd.vv at mf2 over its source"},
      {opv(0x34, true, 8, 8, OPMVV, 8), vtype(8, 0), false, "vwaddu.wv vs1 in the low half of vd"},
      {opv(0x34, true, 8, 9, OPMVV, 8), vtype(8, 0), true, "vwaddu.wv vs1 in the high half of vd"},
      {opv(0x2c, true, 8, 1, OPIVI, 8), vtype(8, 0), true, "vnsrl.wi vd in the low half of vs2"},
      {opv(0x2c, true, 8, 1, OPIVI, 9), vtype(8, 0), false, "vnsrl.wi vd in the high half of vs2"},
      {opv(0x2e, true, 8, 1, OPIVI, 9), vtype(8, 0), false, "vnclipu.wi vd in the high half of vs2"},
      {opv(0x12, true, 9, 6, OPMVV, 8), vtype(16, 1), true, "vzext.vf2 source in the high half"},
      {opv(0x12, true, 8, 6, OPMVV, 8), vtype(16, 1), false, "vzext.vf2 source in the low half"},
      {opv(0x12, true, 8, 6, OPMVV, 8), vtype(16, 0), false, "vzext.vf2 at LMUL 1 over its source"},
      {opv(0x31, false, 8, 12, OPMVV, 0), vtype(8, 0), false, "masked vwadd.vv into v0"},
      // EEW above 64 or EMUL above 8
      {opv(0x31, true, 8, 12, OPMVV, 16), vtype(64, 0), false, "vwadd.vv at SEW 64"},
      {opv(0x2c, true, 8, 1, OPIVI, 16), vtype(64, 0), false, "vnsrl.wi at SEW 64"},
      {opv(0x31, true, 8, 12, OPMVV, 16), vtype(8, 3), false, "vwadd.vv at LMUL 8"},
      {opv(0x2f, true, 8, 1, OPIVI, 16), vtype(8, 3), false, "vnclip.wi at LMUL 8"},
      {opv(0x12, true, 8, 3, OPMVV, 16), vtype(32, 0), false, "vsext.vf8 at SEW 32"},
      {opv(0x12, true, 8, 7, OPMVV, 16), vtype(8, 0), false, "vsext.vf2 at SEW 8"},
      {opv(0x12, true, 8, 5, OPMVV, 16), vtype(16, -2), false, "vsext.vf4 at SEW 16"},
      {opv(0x31, true, 8, 12, OPMVV, 16), vtype(32, 2), true, "vwadd.vv at SEW 32 and LMUL 4"},
  };
  for (const auto& form : forms) {
    b.fill_reg(0, 0xff);
    d = dispatch(form.insn, form.vt, 1);
    r = b.model.execute(d);
    bool ok = form.legal ? r.kind == kok::RESP_DONE : is_illegal(r, d);
    check(ok, std::string(form.what) + (form.legal ? " is legal" : " is illegal") + tag);
  }
}

// SEGMENT FORMS
// Strided and indexed segments of every field count address field f of
// segment i at base + offset(i) + f * EEW / 8.
void test_segment_forms(unsigned vlen) {
  const std::string tag = " vlen " + std::to_string(vlen);
  Bench b(vlen);
  map_pages(b);
  b.model.set_full_isa(true);
  const uint64_t base = 0x80020000;
  for (unsigned i = 0; i < 4096; ++i) b.mem.bytes[base + i] = static_cast<uint8_t>(i * 11 + 3);

  for (unsigned fields = 2; fields <= 8; ++fields) {
    // strided, EEW 16, stride 40 bytes
    kok::Dispatch d = dispatch(vmem(false, 16, 8, true, 11, 2, fields), vtype(16, 0), 3, base + 2);
    d.rs2 = 40;
    kok::Response r = b.model.execute(d);
    bool ok = is_done(r);
    for (unsigned f = 0; f < fields; ++f)
      for (unsigned i = 0; i < 3; ++i) ok = ok && b.elem(8 + f, 16, i) == b.mem.read_bytes(base + 2 + 40 * i + 2 * f, 2);
    check(ok, "vlsseg" + std::to_string(fields) + "e16" + tag);

    // unordered indexed, EEW 8 indices, SEW 32 data
    b.set_reg(2, {0x30, 0x00, 0x81});
    d = dispatch(vmem(false, 8, 8, true, 2, 1, fields), vtype(32, 0), 3, base + 0x100);
    r = b.model.execute(d);
    ok = is_done(r);
    const unsigned offsets[] = {0x30, 0x00, 0x81};
    for (unsigned f = 0; f < fields; ++f)
      for (unsigned i = 0; i < 3; ++i)
        ok = ok && b.elem(8 + f, 32, i) == b.mem.read_bytes(base + 0x100 + offsets[i] + 4 * f, 4);
    check(ok, "vluxseg" + std::to_string(fields) + "ei8 at SEW 32" + tag);

    // ordered indexed store writes the same bytes back
    unsigned writes = b.mem.writes;
    d = dispatch(vmem(true, 8, 8, true, 2, 3, fields), vtype(32, 0), 3, base + 0x100);
    r = b.model.execute(d);
    check(is_done(r) && b.mem.writes - writes == 3 * fields * 4, "vsoxseg" + std::to_string(fields) + "ei8" + tag);
  }

  // EMUL times fields at the limit of 8, and a fractional EMUL with 8 fields
  kok::Dispatch d = dispatch(vmem(false, 32, 8, true, 0, 0, 2), vtype(32, 2), 4, base);
  check(is_done(b.model.execute(d)), "vlseg2e32 at EMUL 4" + tag);
  d = dispatch(vmem(false, 8, 8, true, 0, 0, 8), vtype(16, 0), 4, base);
  check(is_done(b.model.execute(d)), "vlseg8e8 at EMUL 1/2" + tag);
  d = dispatch(vmem(false, 16, 8, true, 11, 2, 5), vtype(16, 1), 4, base);
  check(is_illegal(b.model.execute(d), d), "vlsseg5e16 at EMUL 2" + tag);
  d = dispatch(vmem(false, 8, 8, true, 9, 1, 3), vtype(32, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "vluxseg3 over its index" + tag);
  d = dispatch(vmem(false, 8, 26, true, 2, 3, 7), vtype(32, 0), 4, base);
  check(is_illegal(b.model.execute(d), d), "vloxseg7 past v31" + tag);
}

// Random masked vadd.vv against a direct computation
void test_random(unsigned vlen, unsigned seed) {
  Bench b(vlen);
  std::mt19937_64 rng(seed);
  unsigned bad = 0;
  for (unsigned round = 0; round < 200; ++round) {
    unsigned sew = 8u << (rng() % 4);
    int lmul = static_cast<int>(rng() % 4);
    unsigned regs = 1u << lmul;
    unsigned vlmax = vlen / sew * regs;
    unsigned vl = static_cast<unsigned>(rng() % (vlmax + 1));
    for (unsigned r = 0; r < 32; ++r) {
      std::vector<uint8_t> bytes(b.vlenb);
      for (auto& x : bytes) x = static_cast<uint8_t>(rng());
      b.set_reg(r, bytes);
    }
    unsigned vd = 8, vs2 = 16, vs1 = 24;
    bool masked = rng() & 1;
    std::vector<uint64_t> expected(vlmax);
    uint64_t mask = sew == 64 ? ~0ull : (1ull << sew) - 1;
    for (unsigned i = 0; i < vlmax; ++i) {
      bool active = i < vl && (!masked || ((b.model.vreg(0)[i / 8] >> (i % 8)) & 1));
      expected[i] = active ? (b.elem(vs2, sew, i) + b.elem(vs1, sew, i)) & mask : b.elem(vd, sew, i);
    }
    kok::Dispatch d = dispatch(opv(kAdd, !masked, vs2, vs1, OPIVV, vd), vtype(sew, lmul), vl);
    b.model.execute(d);
    for (unsigned i = 0; i < vlmax; ++i) bad += b.elem(vd, sew, i) != expected[i];
  }
  check(bad == 0, "random masked vadd.vv vlen " + std::to_string(vlen));
}

}  // namespace

// ELEMENT ARITHMETIC
// Values worked by hand from the fixed-point, multiply and divide rules of
// RVV 1.0, independent of Spike.
void test_element_arithmetic() {
  using kok::Alu;
  namespace arith = kok::arith;
  bool sat = false;

  // roundoff of 11, 10 and 14 shifted right by 2 under rnu, rne, rdn, rod
  const unsigned expect_11[] = {3, 3, 2, 3};
  const unsigned expect_10[] = {3, 2, 2, 3};
  const unsigned expect_14[] = {4, 4, 3, 3};
  for (unsigned mode = 0; mode < 4; ++mode) {
    std::string tag = " vxrm " + std::to_string(mode);
    check(arith::round_shift_unsigned(11, 2, mode) == expect_11[mode], "roundoff 11 >> 2" + tag);
    check(arith::round_shift_unsigned(10, 2, mode) == expect_10[mode], "roundoff 10 >> 2" + tag);
    check(arith::round_shift_unsigned(14, 2, mode) == expect_14[mode], "roundoff 14 >> 2" + tag);
    check(arith::round_shift_unsigned(12, 2, mode) == 3, "roundoff 12 >> 2 is exact" + tag);
    check(arith::binary(Alu::kSsrl, 11, 2, 8, mode, sat) == expect_11[mode], "vssrl 11 by 2" + tag);
  }

  // averaging: 5 + 2 and -5 + 2 halved, 2 - 5 halved unsigned
  const uint64_t aadd[] = {4, 4, 3, 3};
  const uint64_t aadd_negative[] = {0xff, 0xfe, 0xfe, 0xff};
  for (unsigned mode = 0; mode < 4; ++mode) {
    std::string tag = " vxrm " + std::to_string(mode);
    check(arith::binary(Alu::kAaddu, 5, 2, 8, mode, sat) == aadd[mode], "vaaddu 5, 2" + tag);
    check(arith::binary(Alu::kAadd, 0xfb, 2, 8, mode, sat) == aadd_negative[mode], "vaadd -5, 2" + tag);
  }
  check(arith::binary(Alu::kAsubu, 2, 5, 8, 0, sat) == 0xff, "vasubu 2 - 5 rnu is -1");
  check(arith::binary(Alu::kAsub, 0x80, 0x7f, 8, 2, sat) == 0x80, "vasub -128 - 127 rdn has no overflow");
  check(!sat, "averaging never saturates");

  // saturation
  struct {
    Alu alu;
    uint64_t a, b, expected;
    const char* name;
  } saturating[] = {
      {Alu::kSadd, 0x7fff, 1, 0x7fff, "vsadd max + 1"},
      {Alu::kSadd, 0x8000, 0xffff, 0x8000, "vsadd min - 1"},
      {Alu::kSaddu, 0xffff, 1, 0xffff, "vsaddu max + 1"},
      {Alu::kSsubu, 0, 1, 0, "vssubu 0 - 1"},
      {Alu::kSsub, 0x8000, 1, 0x8000, "vssub min - 1"},
      {Alu::kSsub, 0x7fff, 0xffff, 0x7fff, "vssub max + 1"},
  };
  for (auto& c : saturating) {
    sat = false;
    check(arith::binary(c.alu, c.a, c.b, 16, 0, sat) == c.expected && sat, c.name);
  }
  sat = false;
  check(arith::binary(Alu::kSadd, 0x7ffe, 1, 16, 0, sat) == 0x7fff && !sat, "vsadd to max exactly");

  // vsmul at SEW 8
  sat = false;
  check(arith::binary(Alu::kSmul, 0x80, 0x80, 8, 0, sat) == 0x7f && sat, "vsmul -1 * -1 saturates");
  sat = false;
  check(arith::binary(Alu::kSmul, 0x40, 0x40, 8, 0, sat) == 0x20 && !sat, "vsmul 0.5 * 0.5");
  check(arith::binary(Alu::kSmul, 0x41, 0x03, 8, 0, sat) == 2, "vsmul 195 >> 7 rnu");
  check(arith::binary(Alu::kSmul, 0x41, 0x03, 8, 2, sat) == 1, "vsmul 195 >> 7 rdn");

  // clips from 16 to 8 bits
  sat = false;
  check(arith::narrow(Alu::kNclipu, 0x1234, 4, 8, 0, sat) == 0xff && sat, "vnclipu 0x123 saturates");
  sat = false;
  check(arith::narrow(Alu::kNclipu, 0x0ff8, 4, 8, 0, sat) == 0xff && sat, "vnclipu rounds up into saturation");
  sat = false;
  check(arith::narrow(Alu::kNclipu, 0x0ff8, 4, 8, 2, sat) == 0xff && !sat, "vnclipu rdn fits");
  sat = false;
  check(arith::narrow(Alu::kNclip, 0x8000, 8, 8, 0, sat) == 0x80 && !sat, "vnclip -32768 >> 8");
  sat = false;
  check(arith::narrow(Alu::kNclip, 0x7fff, 8, 8, 0, sat) == 0x7f && sat, "vnclip 0x7fff >> 8 rnu");
  sat = false;
  check(arith::narrow(Alu::kNclip, 0x1234, 28, 8, 0, sat) == 0x01 && !sat, "vnclip shift taken mod 16");
  check(arith::narrow(Alu::kNsra, 0x8000, 15, 8, 0, sat) == 0xff, "vnsra 0x8000 by 15");
  check(arith::narrow(Alu::kNsrl, 0x8000, 15, 8, 0, sat) == 0x01, "vnsrl 0x8000 by 15");

  // multiply high halves at SEW 8
  check(arith::binary(Alu::kMulh, 0x80, 0x80, 8, 0, sat) == 0x40, "vmulh -128 * -128");
  check(arith::binary(Alu::kMulhu, 0xff, 0xff, 8, 0, sat) == 0xfe, "vmulhu 255 * 255");
  check(arith::binary(Alu::kMulhsu, 0xff, 0xff, 8, 0, sat) == 0xff, "vmulhsu -1 * 255");
  check(arith::binary(Alu::kMulhsu, 0x01, 0xff, 8, 0, sat) == 0x00, "vmulhsu 1 * 255");
  check(arith::multiply_add(Alu::kMacc, 3, 5, 7, 8) == 22, "vmacc 7 + 5 * 3");
  check(arith::multiply_add(Alu::kNmsac, 3, 5, 7, 8) == 0xf8, "vnmsac 7 - 5 * 3");
  check(arith::multiply_add(Alu::kMadd, 3, 5, 7, 8) == 38, "vmadd 5 * 7 + 3");
  check(arith::multiply_add(Alu::kNmsub, 3, 5, 7, 8) == 0xe0, "vnmsub 3 - 5 * 7");

  // division
  check(arith::binary(Alu::kDivu, 9, 0, 16, 0, sat) == 0xffff, "vdivu by zero");
  check(arith::binary(Alu::kRemu, 9, 0, 16, 0, sat) == 9, "vremu by zero");
  check(arith::binary(Alu::kDiv, 9, 0, 16, 0, sat) == 0xffff, "vdiv by zero");
  check(arith::binary(Alu::kRem, 0xfff7, 0, 16, 0, sat) == 0xfff7, "vrem by zero");
  check(arith::binary(Alu::kDiv, 0x80, 0xff, 8, 0, sat) == 0x80, "vdiv -128 / -1");
  check(arith::binary(Alu::kRem, 0x80, 0xff, 8, 0, sat) == 0, "vrem -128 / -1");
  check(arith::binary(Alu::kDiv, 7, 0xfe, 8, 0, sat) == 0xfd, "vdiv 7 / -2 truncates");
  check(arith::binary(Alu::kRem, 0xf9, 2, 8, 0, sat) == 0xff, "vrem -7 % 2 takes the dividend sign");
  check(arith::binary(Alu::kDiv, 0x8000000000000000ull, ~0ull, 64, 0, sat) == 0x8000000000000000ull,
        "vdiv overflow at SEW 64");

  // widening
  check(arith::widen(Alu::kWmulsu, 0xff, 0xff, 0, 8, false) == 0xff01, "vwmulsu -1 * 255");
  check(arith::widen(Alu::kWmaccus, 0xff, 0xff, 1, 8, false) == 0xff02, "vwmaccus 1 + 255 * -1");
  check(arith::widen(Alu::kWmaccsu, 0xff, 0xff, 1, 8, false) == 0xff02, "vwmaccsu 1 + -1 * 255");
  check(arith::widen(Alu::kWsubu, 0, 1, 0, 8, false) == 0xffff, "vwsubu 0 - 1");
  check(arith::widen(Alu::kWadd, 0x7fff, 0xff, 0, 8, true) == 0x7ffe, "vwadd.wv 0x7fff + -1");
  check(arith::widen(Alu::kWmul, 0x80000000, 0x80000000, 0, 32, false) == 0x4000000000000000ull,
        "vwmul min * min at SEW 32");
  check(arith::extend(0x80, 8, true, 32) == 0xffffff80, "vsext.vf4 0x80");
  check(arith::extend(0x80, 8, false, 32) == 0x80, "vzext.vf4 0x80");

  // carries, compares, reductions
  check(arith::carry_out(Alu::kAdc, 0xff, 0, true, 8), "vmadc 255 + 0 + 1");
  check(!arith::carry_out(Alu::kAdc, 0xfe, 0, true, 8), "vmadc 254 + 0 + 1");
  check(arith::carry_out(Alu::kSbc, 0, 0, true, 8), "vmsbc 0 - 0 - 1");
  check(!arith::carry_out(Alu::kSbc, 5, 3, true, 8), "vmsbc 5 - 3 - 1");
  check(arith::carry_out(Alu::kAdc, ~0ull, 1, false, 64), "vmadc at SEW 64");
  check(arith::with_carry(Alu::kSbc, 5, 3, true, 8) == 1, "vsbc 5 - 3 - 1");
  check(arith::compare(Alu::kSgt, 0x01, 0xff, 8) && !arith::compare(Alu::kSgtu, 0x01, 0xff, 8),
        "vmsgt and vmsgtu disagree on 1 and 255");
  check(arith::compare(Alu::kSle, 0x80, 0x7f, 8) && !arith::compare(Alu::kSleu, 0x80, 0x7f, 8),
        "vmsle and vmsleu disagree on 128 and 127");
  check(arith::reduce(Alu::kRedmax, 0x05, 0xff, 8, 8) == 0x05, "vredmax 5, -1");
  check(arith::reduce(Alu::kRedmaxu, 0x05, 0xff, 8, 8) == 0xff, "vredmaxu 5, 255");
  check(arith::reduce(Alu::kWadd, 0x00ff, 0xff, 8, 16) == 0x00fe, "vwredsum 255 + -1");
  check(arith::reduce(Alu::kWaddu, 0x00ff, 0xff, 8, 16) == 0x01fe, "vwredsumu 255 + 255");
  check(arith::mask_logic(Alu::kMorn, false, false) && !arith::mask_logic(Alu::kMandn, true, true),
        "vmorn and vmandn");
}

int main(int argc, char** argv) {
  unsigned seed = 1;
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) == "--seed") seed = static_cast<unsigned>(std::strtoul(argv[i + 1], nullptr, 10));
  }
  test_sv39();
  test_element_arithmetic();
  for (unsigned vlen : {256u, 1024u}) {
    test_arithmetic(vlen);
    test_illegal(vlen);
    test_memory(vlen);
    test_memory_forms(vlen);
    test_cross_lane(vlen);
    test_widen_narrow(vlen);
    test_segment_forms(vlen);
    test_random(vlen, seed);
  }
  std::printf("selftest: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
