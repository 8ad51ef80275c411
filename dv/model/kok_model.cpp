#include "kok_model.h"
#include "kok_model_arith.h"

#include <algorithm>
#include <cstring>

namespace kok {

namespace {

// INSTRUCTION FIELDS
uint32_t field(uint32_t insn, unsigned hi, unsigned lo) {
  return (insn >> lo) & ((1u << (hi - lo + 1)) - 1);
}

constexpr uint32_t kOpcodeLoadFp = 0x07;
constexpr uint32_t kOpcodeStoreFp = 0x27;
constexpr uint32_t kOpcodeVector = 0x57;

enum Funct3 : unsigned {
  OPIVV = 0,
  OPFVV = 1,
  OPMVV = 2,
  OPIVI = 3,
  OPIVX = 4,
  OPFVF = 5,
  OPMVX = 6,
  OPCFG = 7
};

using arith::sign_extend;
using arith::width_mask;

int log2_of(unsigned value) {
  int result = 0;
  while ((1u << result) < value) ++result;
  return result;
}

// REGISTER GROUPS
unsigned group_regs(int emul_log2) { return emul_log2 > 0 ? 1u << emul_log2 : 1; }

bool aligned(unsigned reg, int emul_log2) { return reg % group_regs(emul_log2) == 0; }

bool overlaps(unsigned a, unsigned a_regs, unsigned b, unsigned b_regs) {
  return a < b + b_regs && b < a + a_regs;
}

// Overlap of a destination and a source of different EEW, as RVV allows it
bool legal_overlap(unsigned dst, int dst_emul, unsigned dst_eew, unsigned src, int src_emul,
                   unsigned src_eew) {
  unsigned dst_regs = group_regs(dst_emul);
  unsigned src_regs = group_regs(src_emul);
  if (!overlaps(dst, dst_regs, src, src_regs)) return true;
  if (dst_eew == src_eew) return dst == src && dst_regs == src_regs;
  if (dst_eew < src_eew) return dst == src;
  return src_emul >= 0 && src + src_regs == dst + dst_regs;
}

struct VType {
  bool ok;
  unsigned sew;
  int lmul_log2;
  unsigned vlmax;
};

VType decode_vtype(uint8_t vtype, bool vill, unsigned vlen) {
  VType t{false, 8, 0, 0};
  unsigned vsew = (vtype >> 3) & 7;
  unsigned vlmul = vtype & 7;
  if (vill || vsew > 3 || vlmul == 4) return t;
  t.sew = 8u << vsew;
  t.lmul_log2 = vlmul < 4 ? static_cast<int>(vlmul) : static_cast<int>(vlmul) - 8;
  if (t.lmul_log2 < 0 && t.sew > (64u >> -t.lmul_log2)) return t;
  unsigned per_reg = vlen / t.sew;
  t.vlmax = t.lmul_log2 >= 0 ? per_reg << t.lmul_log2 : per_reg >> -t.lmul_log2;
  t.ok = true;
  return t;
}

Response done_response() { return Response{RESP_DONE, 0, 0, 0, 0, false}; }

}  // namespace

// SV39
Sv39::Sv39(PhysMem& mem) : mem_(mem) {}

void Sv39::set_satp(uint64_t satp) { satp_ = satp; }

void Sv39::set_mode(unsigned priv, bool sum, bool mxr) {
  priv_ = priv;
  sum_ = sum;
  mxr_ = mxr;
}

Walk Sv39::walk(uint64_t vpn, bool store) const {
  Walk result{false, 0, 0, false, false, WALK_OK};
  vpn &= (1ull << 27) - 1;

  // identity in M mode or with Bare translation
  if (priv_ == 3 || (satp_ >> 60) == 0) {
    if (!mem_.accessible(vpn << 12)) {
      result.fault = WALK_ACCESS;
      return result;
    }
    result.ok = true;
    result.ppn = vpn;
    result.readable = true;
    result.writable = true;
    return result;
  }

  uint64_t table = (satp_ & ((1ull << 44) - 1)) << 12;
  for (int level = 2; level >= 0; --level) {
    uint64_t entry_address = table + ((vpn >> (9 * level)) & 511) * 8;
    if (!mem_.accessible(entry_address)) {
      result.fault = WALK_ACCESS;
      return result;
    }
    uint64_t pte = 0;
    for (unsigned byte = 0; byte < 8; ++byte) {
      pte |= static_cast<uint64_t>(mem_.read8(entry_address + byte)) << (8 * byte);
    }
    bool valid = pte & 0x01;
    bool read = pte & 0x02;
    bool write = pte & 0x04;
    bool execute = pte & 0x08;
    bool user = pte & 0x10;
    bool accessed = pte & 0x40;
    bool dirty = pte & 0x80;
    uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);

    if (!valid || (!read && write) || (pte >> 54) != 0) {
      result.fault = WALK_PAGE;
      return result;
    }

    // pointer to the next level
    if (!read && !execute) {
      if (user || accessed || dirty || level == 0) {
        result.fault = WALK_PAGE;
        return result;
      }
      table = ppn << 12;
      continue;
    }

    // leaf
    uint64_t low_mask = (1ull << (9 * level)) - 1;
    bool privilege_ok = priv_ == 0 ? user : (!user || sum_);
    if ((ppn & low_mask) != 0 || !privilege_ok || !accessed || (store && write && !dirty)) {
      result.fault = WALK_PAGE;
      return result;
    }
    uint64_t page = (ppn & ~low_mask) | (vpn & low_mask);
    if (!mem_.accessible(page << 12)) {
      result.fault = WALK_ACCESS;
      return result;
    }
    result.ok = true;
    result.ppn = ppn;
    result.size = static_cast<unsigned>(level);
    result.readable = read || (execute && mxr_);
    result.writable = write && dirty;
    return result;
  }
  result.fault = WALK_PAGE;
  return result;
}

// DECODE
enum class Kind {
  kBinary,       // vd = f(vs2, op1) at SEW
  kMulAdd,       // vd = f(vs2, op1, vd) at SEW
  kMerge,        // vmerge and vmv.v
  kCarry,        // vadc, vsbc
  kCarryOut,     // vmadc, vmsbc
  kCompare,      // mask result
  kWiden,        // 2*SEW result from SEW sources
  kWidenWide,    // 2*SEW result from a 2*SEW vs2
  kWidenMulAdd,  // 2*SEW accumulate
  kNarrow,       // SEW result from a 2*SEW vs2
  kExtend,       // vzext, vsext
  kReduce,
  kWidenReduce,
  kMaskLogic,
  kMaskSet,      // vmsbf, vmsif, vmsof
  kIota,
  kId,
  kPopCount,
  kFirst,
  kMoveToScalar,
  kMoveFromScalar,
  kSlideUp,
  kSlideDown,
  kSlide1Up,
  kSlide1Down,
  kGather,
  kGatherEi16,
  kCompress,
  kWholeMove,
};

enum class Form { kVector, kScalar, kImmediate };

struct Model::Decoded {
  Kind kind;
  Alu alu;
  Form form;
  bool implemented;  // listed as implemented by the unit
  bool signed_imm;   // simm5 rather than uimm5
  unsigned extend_factor;
  bool extend_signed;
};

namespace {

struct Entry {
  unsigned funct3;
  unsigned funct6;
  Kind kind;
  Alu alu;
  bool implemented;
};

// Arithmetic encodings by funct3 and funct6. Forms not listed are reserved.
const Entry kTable[] = {
    // add, subtract, logic, shifts, min and max
    {OPIVV, 0x00, Kind::kBinary, Alu::kAdd, true},
    {OPIVX, 0x00, Kind::kBinary, Alu::kAdd, true},
    {OPIVI, 0x00, Kind::kBinary, Alu::kAdd, true},
    {OPIVV, 0x02, Kind::kBinary, Alu::kSub, true},
    {OPIVX, 0x02, Kind::kBinary, Alu::kSub, true},
    {OPIVX, 0x03, Kind::kBinary, Alu::kRsub, true},
    {OPIVI, 0x03, Kind::kBinary, Alu::kRsub, true},
    {OPIVV, 0x04, Kind::kBinary, Alu::kMinu, true},
    {OPIVX, 0x04, Kind::kBinary, Alu::kMinu, true},
    {OPIVV, 0x05, Kind::kBinary, Alu::kMin, true},
    {OPIVX, 0x05, Kind::kBinary, Alu::kMin, true},
    {OPIVV, 0x06, Kind::kBinary, Alu::kMaxu, true},
    {OPIVX, 0x06, Kind::kBinary, Alu::kMaxu, true},
    {OPIVV, 0x07, Kind::kBinary, Alu::kMax, true},
    {OPIVX, 0x07, Kind::kBinary, Alu::kMax, true},
    {OPIVV, 0x09, Kind::kBinary, Alu::kAnd, true},
    {OPIVX, 0x09, Kind::kBinary, Alu::kAnd, true},
    {OPIVI, 0x09, Kind::kBinary, Alu::kAnd, true},
    {OPIVV, 0x0a, Kind::kBinary, Alu::kOr, true},
    {OPIVX, 0x0a, Kind::kBinary, Alu::kOr, true},
    {OPIVI, 0x0a, Kind::kBinary, Alu::kOr, true},
    {OPIVV, 0x0b, Kind::kBinary, Alu::kXor, true},
    {OPIVX, 0x0b, Kind::kBinary, Alu::kXor, true},
    {OPIVI, 0x0b, Kind::kBinary, Alu::kXor, true},
    {OPIVV, 0x25, Kind::kBinary, Alu::kSll, true},
    {OPIVX, 0x25, Kind::kBinary, Alu::kSll, true},
    {OPIVI, 0x25, Kind::kBinary, Alu::kSll, true},
    {OPIVV, 0x28, Kind::kBinary, Alu::kSrl, true},
    {OPIVX, 0x28, Kind::kBinary, Alu::kSrl, true},
    {OPIVI, 0x28, Kind::kBinary, Alu::kSrl, true},
    {OPIVV, 0x29, Kind::kBinary, Alu::kSra, true},
    {OPIVX, 0x29, Kind::kBinary, Alu::kSra, true},
    {OPIVI, 0x29, Kind::kBinary, Alu::kSra, true},

    // merge and move
    {OPIVV, 0x17, Kind::kMerge, Alu::kNone, true},
    {OPIVX, 0x17, Kind::kMerge, Alu::kNone, true},
    {OPIVI, 0x17, Kind::kMerge, Alu::kNone, true},
    {OPMVV, 0x10, Kind::kMoveToScalar, Alu::kNone, true},

    // permutations
    {OPIVV, 0x0c, Kind::kGather, Alu::kNone, true},
    {OPIVX, 0x0c, Kind::kGather, Alu::kNone, true},
    {OPIVI, 0x0c, Kind::kGather, Alu::kNone, true},
    {OPIVV, 0x0e, Kind::kGatherEi16, Alu::kNone, true},
    {OPIVX, 0x0e, Kind::kSlideUp, Alu::kNone, true},
    {OPIVI, 0x0e, Kind::kSlideUp, Alu::kNone, true},
    {OPIVX, 0x0f, Kind::kSlideDown, Alu::kNone, true},
    {OPIVI, 0x0f, Kind::kSlideDown, Alu::kNone, true},
    {OPMVX, 0x0e, Kind::kSlide1Up, Alu::kNone, true},
    {OPMVX, 0x0f, Kind::kSlide1Down, Alu::kNone, true},
    {OPMVV, 0x17, Kind::kCompress, Alu::kNone, true},
    {OPMVX, 0x10, Kind::kMoveFromScalar, Alu::kNone, true},
    {OPIVI, 0x27, Kind::kWholeMove, Alu::kNone, true},

    // carry
    {OPIVV, 0x10, Kind::kCarry, Alu::kAdc, true},
    {OPIVX, 0x10, Kind::kCarry, Alu::kAdc, true},
    {OPIVI, 0x10, Kind::kCarry, Alu::kAdc, true},
    {OPIVV, 0x11, Kind::kCarryOut, Alu::kAdc, true},
    {OPIVX, 0x11, Kind::kCarryOut, Alu::kAdc, true},
    {OPIVI, 0x11, Kind::kCarryOut, Alu::kAdc, true},
    {OPIVV, 0x12, Kind::kCarry, Alu::kSbc, true},
    {OPIVX, 0x12, Kind::kCarry, Alu::kSbc, true},
    {OPIVV, 0x13, Kind::kCarryOut, Alu::kSbc, true},
    {OPIVX, 0x13, Kind::kCarryOut, Alu::kSbc, true},

    // compares
    {OPIVV, 0x18, Kind::kCompare, Alu::kSeq, true},
    {OPIVX, 0x18, Kind::kCompare, Alu::kSeq, true},
    {OPIVI, 0x18, Kind::kCompare, Alu::kSeq, true},
    {OPIVV, 0x19, Kind::kCompare, Alu::kSne, true},
    {OPIVX, 0x19, Kind::kCompare, Alu::kSne, true},
    {OPIVI, 0x19, Kind::kCompare, Alu::kSne, true},
    {OPIVV, 0x1a, Kind::kCompare, Alu::kSltu, true},
    {OPIVX, 0x1a, Kind::kCompare, Alu::kSltu, true},
    {OPIVV, 0x1b, Kind::kCompare, Alu::kSlt, true},
    {OPIVX, 0x1b, Kind::kCompare, Alu::kSlt, true},
    {OPIVV, 0x1c, Kind::kCompare, Alu::kSleu, true},
    {OPIVX, 0x1c, Kind::kCompare, Alu::kSleu, true},
    {OPIVI, 0x1c, Kind::kCompare, Alu::kSleu, true},
    {OPIVV, 0x1d, Kind::kCompare, Alu::kSle, true},
    {OPIVX, 0x1d, Kind::kCompare, Alu::kSle, true},
    {OPIVI, 0x1d, Kind::kCompare, Alu::kSle, true},
    {OPIVX, 0x1e, Kind::kCompare, Alu::kSgtu, true},
    {OPIVI, 0x1e, Kind::kCompare, Alu::kSgtu, true},
    {OPIVX, 0x1f, Kind::kCompare, Alu::kSgt, true},
    {OPIVI, 0x1f, Kind::kCompare, Alu::kSgt, true},

    // fixed point
    {OPIVV, 0x20, Kind::kBinary, Alu::kSaddu, true},
    {OPIVX, 0x20, Kind::kBinary, Alu::kSaddu, true},
    {OPIVI, 0x20, Kind::kBinary, Alu::kSaddu, true},
    {OPIVV, 0x21, Kind::kBinary, Alu::kSadd, true},
    {OPIVX, 0x21, Kind::kBinary, Alu::kSadd, true},
    {OPIVI, 0x21, Kind::kBinary, Alu::kSadd, true},
    {OPIVV, 0x22, Kind::kBinary, Alu::kSsubu, true},
    {OPIVX, 0x22, Kind::kBinary, Alu::kSsubu, true},
    {OPIVV, 0x23, Kind::kBinary, Alu::kSsub, true},
    {OPIVX, 0x23, Kind::kBinary, Alu::kSsub, true},
    {OPIVV, 0x27, Kind::kBinary, Alu::kSmul, true},
    {OPIVX, 0x27, Kind::kBinary, Alu::kSmul, true},
    {OPIVV, 0x2a, Kind::kBinary, Alu::kSsrl, true},
    {OPIVX, 0x2a, Kind::kBinary, Alu::kSsrl, true},
    {OPIVI, 0x2a, Kind::kBinary, Alu::kSsrl, true},
    {OPIVV, 0x2b, Kind::kBinary, Alu::kSsra, true},
    {OPIVX, 0x2b, Kind::kBinary, Alu::kSsra, true},
    {OPIVI, 0x2b, Kind::kBinary, Alu::kSsra, true},
    {OPMVV, 0x08, Kind::kBinary, Alu::kAaddu, true},
    {OPMVX, 0x08, Kind::kBinary, Alu::kAaddu, true},
    {OPMVV, 0x09, Kind::kBinary, Alu::kAadd, true},
    {OPMVX, 0x09, Kind::kBinary, Alu::kAadd, true},
    {OPMVV, 0x0a, Kind::kBinary, Alu::kAsubu, true},
    {OPMVX, 0x0a, Kind::kBinary, Alu::kAsubu, true},
    {OPMVV, 0x0b, Kind::kBinary, Alu::kAsub, true},
    {OPMVX, 0x0b, Kind::kBinary, Alu::kAsub, true},

    // narrowing
    {OPIVV, 0x2c, Kind::kNarrow, Alu::kNsrl, true},
    {OPIVX, 0x2c, Kind::kNarrow, Alu::kNsrl, true},
    {OPIVI, 0x2c, Kind::kNarrow, Alu::kNsrl, true},
    {OPIVV, 0x2d, Kind::kNarrow, Alu::kNsra, true},
    {OPIVX, 0x2d, Kind::kNarrow, Alu::kNsra, true},
    {OPIVI, 0x2d, Kind::kNarrow, Alu::kNsra, true},
    {OPIVV, 0x2e, Kind::kNarrow, Alu::kNclipu, true},
    {OPIVX, 0x2e, Kind::kNarrow, Alu::kNclipu, true},
    {OPIVI, 0x2e, Kind::kNarrow, Alu::kNclipu, true},
    {OPIVV, 0x2f, Kind::kNarrow, Alu::kNclip, true},
    {OPIVX, 0x2f, Kind::kNarrow, Alu::kNclip, true},
    {OPIVI, 0x2f, Kind::kNarrow, Alu::kNclip, true},

    // reductions
    {OPIVV, 0x30, Kind::kWidenReduce, Alu::kWaddu, true},
    {OPIVV, 0x31, Kind::kWidenReduce, Alu::kWadd, true},
    {OPMVV, 0x00, Kind::kReduce, Alu::kRedsum, true},
    {OPMVV, 0x01, Kind::kReduce, Alu::kRedand, true},
    {OPMVV, 0x02, Kind::kReduce, Alu::kRedor, true},
    {OPMVV, 0x03, Kind::kReduce, Alu::kRedxor, true},
    {OPMVV, 0x04, Kind::kReduce, Alu::kRedminu, true},
    {OPMVV, 0x05, Kind::kReduce, Alu::kRedmin, true},
    {OPMVV, 0x06, Kind::kReduce, Alu::kRedmaxu, true},
    {OPMVV, 0x07, Kind::kReduce, Alu::kRedmax, true},

    // mask unit
    {OPMVV, 0x12, Kind::kExtend, Alu::kNone, true},
    {OPMVV, 0x14, Kind::kMaskSet, Alu::kNone, true},
    {OPMVV, 0x18, Kind::kMaskLogic, Alu::kMandn, true},
    {OPMVV, 0x19, Kind::kMaskLogic, Alu::kMand, true},
    {OPMVV, 0x1a, Kind::kMaskLogic, Alu::kMor, true},
    {OPMVV, 0x1b, Kind::kMaskLogic, Alu::kMxor, true},
    {OPMVV, 0x1c, Kind::kMaskLogic, Alu::kMorn, true},
    {OPMVV, 0x1d, Kind::kMaskLogic, Alu::kMnand, true},
    {OPMVV, 0x1e, Kind::kMaskLogic, Alu::kMnor, true},
    {OPMVV, 0x1f, Kind::kMaskLogic, Alu::kMxnor, true},

    // multiply and divide
    {OPMVV, 0x20, Kind::kBinary, Alu::kDivu, true},
    {OPMVX, 0x20, Kind::kBinary, Alu::kDivu, true},
    {OPMVV, 0x21, Kind::kBinary, Alu::kDiv, true},
    {OPMVX, 0x21, Kind::kBinary, Alu::kDiv, true},
    {OPMVV, 0x22, Kind::kBinary, Alu::kRemu, true},
    {OPMVX, 0x22, Kind::kBinary, Alu::kRemu, true},
    {OPMVV, 0x23, Kind::kBinary, Alu::kRem, true},
    {OPMVX, 0x23, Kind::kBinary, Alu::kRem, true},
    {OPMVV, 0x24, Kind::kBinary, Alu::kMulhu, true},
    {OPMVX, 0x24, Kind::kBinary, Alu::kMulhu, true},
    {OPMVV, 0x25, Kind::kBinary, Alu::kMul, true},
    {OPMVX, 0x25, Kind::kBinary, Alu::kMul, true},
    {OPMVV, 0x26, Kind::kBinary, Alu::kMulhsu, true},
    {OPMVX, 0x26, Kind::kBinary, Alu::kMulhsu, true},
    {OPMVV, 0x27, Kind::kBinary, Alu::kMulh, true},
    {OPMVX, 0x27, Kind::kBinary, Alu::kMulh, true},
    {OPMVV, 0x29, Kind::kMulAdd, Alu::kMadd, true},
    {OPMVX, 0x29, Kind::kMulAdd, Alu::kMadd, true},
    {OPMVV, 0x2b, Kind::kMulAdd, Alu::kNmsub, true},
    {OPMVX, 0x2b, Kind::kMulAdd, Alu::kNmsub, true},
    {OPMVV, 0x2d, Kind::kMulAdd, Alu::kMacc, true},
    {OPMVX, 0x2d, Kind::kMulAdd, Alu::kMacc, true},
    {OPMVV, 0x2f, Kind::kMulAdd, Alu::kNmsac, true},
    {OPMVX, 0x2f, Kind::kMulAdd, Alu::kNmsac, true},

    // widening
    {OPMVV, 0x30, Kind::kWiden, Alu::kWaddu, true},
    {OPMVX, 0x30, Kind::kWiden, Alu::kWaddu, true},
    {OPMVV, 0x31, Kind::kWiden, Alu::kWadd, true},
    {OPMVX, 0x31, Kind::kWiden, Alu::kWadd, true},
    {OPMVV, 0x32, Kind::kWiden, Alu::kWsubu, true},
    {OPMVX, 0x32, Kind::kWiden, Alu::kWsubu, true},
    {OPMVV, 0x33, Kind::kWiden, Alu::kWsub, true},
    {OPMVX, 0x33, Kind::kWiden, Alu::kWsub, true},
    {OPMVV, 0x34, Kind::kWidenWide, Alu::kWaddu, true},
    {OPMVX, 0x34, Kind::kWidenWide, Alu::kWaddu, true},
    {OPMVV, 0x35, Kind::kWidenWide, Alu::kWadd, true},
    {OPMVX, 0x35, Kind::kWidenWide, Alu::kWadd, true},
    {OPMVV, 0x36, Kind::kWidenWide, Alu::kWsubu, true},
    {OPMVX, 0x36, Kind::kWidenWide, Alu::kWsubu, true},
    {OPMVV, 0x37, Kind::kWidenWide, Alu::kWsub, true},
    {OPMVX, 0x37, Kind::kWidenWide, Alu::kWsub, true},
    {OPMVV, 0x38, Kind::kWiden, Alu::kWmulu, true},
    {OPMVX, 0x38, Kind::kWiden, Alu::kWmulu, true},
    {OPMVV, 0x3a, Kind::kWiden, Alu::kWmulsu, true},
    {OPMVX, 0x3a, Kind::kWiden, Alu::kWmulsu, true},
    {OPMVV, 0x3b, Kind::kWiden, Alu::kWmul, true},
    {OPMVX, 0x3b, Kind::kWiden, Alu::kWmul, true},
    {OPMVV, 0x3c, Kind::kWidenMulAdd, Alu::kWmaccu, true},
    {OPMVX, 0x3c, Kind::kWidenMulAdd, Alu::kWmaccu, true},
    {OPMVV, 0x3d, Kind::kWidenMulAdd, Alu::kWmacc, true},
    {OPMVX, 0x3d, Kind::kWidenMulAdd, Alu::kWmacc, true},
    {OPMVX, 0x3e, Kind::kWidenMulAdd, Alu::kWmaccus, true},
    {OPMVV, 0x3f, Kind::kWidenMulAdd, Alu::kWmaccsu, true},
    {OPMVX, 0x3f, Kind::kWidenMulAdd, Alu::kWmaccsu, true},
};

bool uses_unsigned_immediate(Alu alu, Kind kind) {
  switch (alu) {
    case Alu::kSll:
    case Alu::kSrl:
    case Alu::kSra:
    case Alu::kSsrl:
    case Alu::kSsra:
    case Alu::kNsrl:
    case Alu::kNsra:
    case Alu::kNclipu:
    case Alu::kNclip:
      return true;
    default:
      return kind == Kind::kGather || kind == Kind::kSlideUp || kind == Kind::kSlideDown;
  }
}

}  // namespace

// MODEL
Model::Model(const Config& cfg, PhysMem& mem, const Sv39& mmu)
    : vlen_(cfg.vlen), vlenb_(cfg.vlen / 8), mem_(mem), mmu_(mmu) {
  reset();
}

void Model::reset() { regs_.assign(32u * vlenb_, 0); }

const uint8_t* Model::vreg(unsigned r) const { return &regs_[(r & 31) * vlenb_]; }

void Model::set_vreg(unsigned r, const uint8_t* bytes) {
  std::memcpy(&regs_[(r & 31) * vlenb_], bytes, vlenb_);
}

Response Model::illegal(const Dispatch& d) const {
  Response r = done_response();
  r.kind = RESP_TRAP;
  r.cause = CAUSE_ILLEGAL_INSN;
  r.vstart = d.vstart;
  r.tval = d.insn;
  return r;
}

Response Model::execute(const Dispatch& d) {
  uint32_t opcode = d.insn & 0x7f;
  if (opcode == kOpcodeLoadFp || opcode == kOpcodeStoreFp) return exec_memory(d);
  if (opcode == kOpcodeVector) return exec_vector(d);
  return illegal(d);
}

// Element accessors on a register file image
namespace {

uint64_t read_element(const std::vector<uint8_t>& file, unsigned vlenb, unsigned reg, unsigned eew,
                      uint64_t index) {
  unsigned bytes = eew / 8;
  uint64_t offset = reg * static_cast<uint64_t>(vlenb) + index * bytes;
  uint64_t value = 0;
  for (unsigned byte = 0; byte < bytes; ++byte) {
    value |= static_cast<uint64_t>(file[(offset + byte) % file.size()]) << (8 * byte);
  }
  return value;
}

void write_element(std::vector<uint8_t>& file, unsigned vlenb, unsigned reg, unsigned eew,
                   uint64_t index, uint64_t value) {
  unsigned bytes = eew / 8;
  uint64_t offset = reg * static_cast<uint64_t>(vlenb) + index * bytes;
  for (unsigned byte = 0; byte < bytes; ++byte) {
    file[(offset + byte) % file.size()] = static_cast<uint8_t>(value >> (8 * byte));
  }
}

bool read_bit(const std::vector<uint8_t>& file, unsigned vlenb, unsigned reg, uint64_t index) {
  return (file[reg * vlenb + index / 8] >> (index % 8)) & 1;
}

void write_bit(std::vector<uint8_t>& file, unsigned vlenb, unsigned reg, uint64_t index, bool v) {
  uint8_t& byte = file[reg * vlenb + index / 8];
  byte = static_cast<uint8_t>((byte & ~(1u << (index % 8))) | (static_cast<unsigned>(v) << (index % 8)));
}

}  // namespace

// MEMORY INSTRUCTIONS
Response Model::exec_memory(const Dispatch& d) {
  const uint32_t insn = d.insn;
  const bool store = (insn & 0x7f) == kOpcodeStoreFp;
  const unsigned width = field(insn, 14, 12);
  const unsigned fields = field(insn, 31, 29) + 1;
  const bool mew = field(insn, 28, 28);
  const unsigned mop = field(insn, 27, 26);
  const bool unmasked = field(insn, 25, 25);
  const unsigned umop = field(insn, 24, 20);
  const unsigned vs2 = umop;
  const unsigned vd = field(insn, 11, 7);

  unsigned eew = 0;
  switch (width) {
    case 0: eew = 8; break;
    case 5: eew = 16; break;
    case 6: eew = 32; break;
    case 7: eew = 64; break;
    default: return illegal(d);
  }
  if (mew) return illegal(d);

  const bool indexed = mop == 1 || mop == 3;
  const bool strided = mop == 2;
  const bool whole = mop == 0 && umop == 8;
  const bool mask_access = mop == 0 && umop == 0xb;
  const bool first_only = mop == 0 && umop == 0x10;

  // implemented list
  if (mop == 0 && umop != 0 && !whole && !mask_access && !(first_only && !store)) {
    return illegal(d);
  }

  VType vt = decode_vtype(d.vtype, d.vill, vlen_);
  unsigned data_eew = eew;
  int emul = 0;
  uint64_t evl = d.vl;
  unsigned index_eew = 0;
  int index_emul = 0;

  if (whole) {
    if (!unmasked || (fields & (fields - 1)) != 0) return illegal(d);
    if (store && eew != 8) return illegal(d);
    emul = log2_of(fields);
    if (!aligned(vd, emul)) return illegal(d);
    evl = static_cast<uint64_t>(fields) * vlenb_ / (eew / 8);
  } else {
    if (!vt.ok || d.vl > vt.vlmax) return illegal(d);
    if (mask_access) {
      if (eew != 8 || !unmasked || fields != 1) return illegal(d);
      evl = (d.vl + 7) / 8;
      emul = 0;
    } else {
      if (indexed) {
        data_eew = vt.sew;
        index_eew = eew;
        index_emul = log2_of(index_eew) - log2_of(vt.sew) + vt.lmul_log2;
        if (index_emul < -3 || index_emul > 3) return illegal(d);
        if (!aligned(vs2, index_emul)) return illegal(d);
        emul = vt.lmul_log2;
      } else {
        emul = log2_of(eew) - log2_of(vt.sew) + vt.lmul_log2;
        if (emul < -3 || emul > 3) return illegal(d);
      }
      if (!aligned(vd, emul)) return illegal(d);
      if (fields * group_regs(emul) > 8 || vd + fields * group_regs(emul) > 32) {
        return illegal(d);
      }
      if (!store && !unmasked && vd == 0) return illegal(d);
      if (indexed && !store) {
        unsigned data_regs = fields * group_regs(emul);
        if (fields > 1) {
          if (overlaps(vd, data_regs, vs2, group_regs(index_emul))) return illegal(d);
        } else if (!legal_overlap(vd, emul, data_eew, vs2, index_emul, index_eew)) {
          return illegal(d);
        }
      }
    }
  }

  // ELEMENT LOOP
  const std::vector<uint8_t> source = regs_;
  const unsigned field_regs = group_regs(emul);
  const unsigned bytes = data_eew / 8;
  const unsigned loop_fields = whole ? 1 : fields;
  for (uint64_t element = d.vstart; element < evl; ++element) {
    if (!unmasked && !read_bit(source, vlenb_, 0, element)) continue;
    for (unsigned f = 0; f < loop_fields; ++f) {
      uint64_t address = d.rs1;
      if (indexed) {
        uint64_t offset = read_element(source, vlenb_, vs2, index_eew, element);
        address += offset + static_cast<uint64_t>(f) * bytes;
      } else if (strided) {
        address += element * d.rs2 + static_cast<uint64_t>(f) * bytes;
      } else if (whole) {
        address += element * bytes;
      } else {
        address += (element * fields + f) * bytes;
      }

      // translate each page part
      uint64_t physical[2] = {0, 0};
      uint64_t part_start[2] = {address, 0};
      unsigned parts = 1;
      uint64_t page_end = (address | 0xfff) + 1;
      if (address + bytes > page_end && page_end != 0) {
        parts = 2;
        part_start[1] = page_end;
      }
      for (unsigned part = 0; part < parts; ++part) {
        uint64_t va = part_start[part];
        unsigned fault = WALK_OK;
        int64_t upper = static_cast<int64_t>(va) >> 38;
        if (upper != 0 && upper != -1) {
          fault = WALK_PAGE;
        } else {
          Walk w = mmu_.walk((va >> 12) & ((1ull << 27) - 1), store);
          if (!w.ok) {
            fault = w.fault == WALK_ACCESS ? WALK_ACCESS : WALK_PAGE;
          } else if (store ? !w.writable : !w.readable) {
            fault = WALK_PAGE;
          } else {
            unsigned low_bits = 12 + 9 * w.size;
            uint64_t low_mask = (1ull << low_bits) - 1;
            physical[part] = ((w.ppn << 12) & ~low_mask) | (va & low_mask);
          }
        }
        if (fault != WALK_OK) {
          if (first_only && element > 0) {
            Response r = done_response();
            r.kind = RESP_VL;
            r.data = element;
            return r;
          }
          Response r = done_response();
          r.kind = RESP_TRAP;
          if (fault == WALK_ACCESS) {
            r.cause = store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
          } else {
            r.cause = store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
          }
          r.vstart = static_cast<uint32_t>(element);
          r.tval = va;
          return r;
        }
      }

      // perform
      unsigned reg = vd + f * field_regs;
      for (unsigned byte = 0; byte < bytes; ++byte) {
        uint64_t va = address + byte;
        unsigned part = (parts == 2 && va >= part_start[1]) ? 1 : 0;
        uint64_t pa = physical[part] + (va - part_start[part]);
        uint64_t reg_offset = reg * static_cast<uint64_t>(vlenb_) + element * bytes + byte;
        if (store) {
          mem_.write8(pa, source[reg_offset % source.size()]);
        } else {
          regs_[reg_offset % regs_.size()] = mem_.read8(pa);
        }
      }
    }
  }
  return done_response();
}

// ARITHMETIC INSTRUCTIONS
Response Model::exec_vector(const Dispatch& d) {
  const uint32_t insn = d.insn;
  const unsigned funct3 = field(insn, 14, 12);
  const unsigned funct6 = field(insn, 31, 26);
  if (funct3 == OPCFG || funct3 == OPFVV || funct3 == OPFVF) return illegal(d);

  const Entry* entry = nullptr;
  for (const Entry& e : kTable) {
    if (e.funct3 == funct3 && e.funct6 == funct6) {
      entry = &e;
      break;
    }
  }
  if (entry == nullptr) return illegal(d);

  Decoded op{};
  op.kind = entry->kind;
  op.alu = entry->alu;
  op.implemented = entry->implemented;
  op.form = funct3 == OPIVI ? Form::kImmediate
            : (funct3 == OPIVX || funct3 == OPMVX) ? Form::kScalar
                                                    : Form::kVector;
  op.signed_imm = !uses_unsigned_immediate(op.alu, op.kind);

  // sub-opcodes in the vs1 or vs2 field
  const unsigned vs1 = field(insn, 19, 15);
  const unsigned vs2 = field(insn, 24, 20);
  if (op.kind == Kind::kMoveToScalar) {
    if (vs1 == 0x10) {
      op.kind = Kind::kPopCount;
    } else if (vs1 == 0x11) {
      op.kind = Kind::kFirst;
    } else if (vs1 != 0) {
      return illegal(d);
    }
  } else if (op.kind == Kind::kMoveFromScalar) {
    if (vs2 != 0) return illegal(d);
  } else if (op.kind == Kind::kExtend) {
    switch (vs1) {
      case 2: op.extend_factor = 8; op.extend_signed = false; break;
      case 3: op.extend_factor = 8; op.extend_signed = true; break;
      case 4: op.extend_factor = 4; op.extend_signed = false; break;
      case 5: op.extend_factor = 4; op.extend_signed = true; break;
      case 6: op.extend_factor = 2; op.extend_signed = false; break;
      case 7: op.extend_factor = 2; op.extend_signed = true; break;
      default: return illegal(d);
    }
  } else if (op.kind == Kind::kMaskSet) {
    switch (vs1) {
      case 1: op.alu = Alu::kSbf; break;
      case 2: op.alu = Alu::kSof; break;
      case 3: op.alu = Alu::kSif; break;
      case 0x10: op.kind = Kind::kIota; break;
      case 0x11:
        op.kind = Kind::kId;
        op.implemented = true;
        break;
      default: return illegal(d);
    }
  }

  if (!op.implemented && !full_isa_) return illegal(d);
  return exec_arith(d, op);
}

Response Model::exec_arith(const Dispatch& d, const Decoded& op) {
  const uint32_t insn = d.insn;
  const bool unmasked = field(insn, 25, 25);
  const unsigned vs2 = field(insn, 24, 20);
  const unsigned vs1 = field(insn, 19, 15);
  const unsigned vd = field(insn, 11, 7);
  const uint64_t simm = static_cast<uint64_t>(sign_extend(vs1, 5));

  // whole-register move ignores vtype
  if (op.kind == Kind::kWholeMove) {
    unsigned count = vs1 + 1;
    if (!unmasked || count > 8 || (count & (count - 1)) != 0 || d.vstart != 0) return illegal(d);
    int emul = log2_of(count);
    if (!aligned(vd, emul) || !aligned(vs2, emul)) return illegal(d);
    std::vector<uint8_t> source = regs_;
    std::memcpy(&regs_[vd * vlenb_], &source[vs2 * vlenb_], count * vlenb_);
    return done_response();
  }

  VType vt = decode_vtype(d.vtype, d.vill, vlen_);
  if (!vt.ok || d.vl > vt.vlmax || d.vstart != 0) return illegal(d);
  const unsigned sew = vt.sew;
  const int lmul = vt.lmul_log2;
  const uint64_t vl = d.vl;
  const uint64_t mask = width_mask(sew);

  // scalar operand at SEW
  uint64_t scalar = op.form == Form::kImmediate ? (op.signed_imm ? simm : vs1) : d.rs1;
  const bool vector_operand = op.form == Form::kVector;

  std::vector<uint8_t> source = regs_;
  auto active = [&](uint64_t i) { return unmasked || read_bit(source, vlenb_, 0, i); };
  auto elem = [&](unsigned reg, unsigned eew, uint64_t i) {
    return read_element(source, vlenb_, reg, eew, i);
  };
  auto put = [&](unsigned reg, unsigned eew, uint64_t i, uint64_t v) {
    write_element(regs_, vlenb_, reg, eew, i, v);
  };
  auto operand1 = [&](unsigned eew, uint64_t i) {
    return vector_operand ? elem(vs1, eew, i) : scalar;
  };
  Response r = done_response();
  bool sat = false;
  const unsigned vxrm = d.vxrm;

  switch (op.kind) {
    case Kind::kBinary:
    case Kind::kMulAdd: {
      bool high_multiply = op.alu == Alu::kMulh || op.alu == Alu::kMulhu ||
                           op.alu == Alu::kMulhsu || op.alu == Alu::kSmul;
      if (high_multiply && sew == 64) return illegal(d);
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return illegal(d);
      if (vector_operand && !aligned(vs1, lmul)) return illegal(d);
      if (!unmasked && vd == 0) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        uint64_t a = elem(vs2, sew, i);
        uint64_t b = operand1(sew, i);
        uint64_t result = op.kind == Kind::kBinary
                              ? arith::binary(op.alu, a, b, sew, vxrm, sat)
                              : arith::multiply_add(op.alu, a, b, elem(vd, sew, i), sew);
        put(vd, sew, i, result);
      }
      break;
    }

    case Kind::kMerge: {
      if (unmasked && vs2 != 0) return illegal(d);
      if (!unmasked && vd == 0) return illegal(d);
      if (!aligned(vd, lmul) || (!unmasked && !aligned(vs2, lmul))) return illegal(d);
      if (vector_operand && !aligned(vs1, lmul)) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        bool take_op1 = unmasked || read_bit(source, vlenb_, 0, i);
        put(vd, sew, i, (take_op1 ? operand1(sew, i) : elem(vs2, sew, i)) & mask);
      }
      break;
    }

    case Kind::kMoveToScalar: {
      if (!unmasked) return illegal(d);
      r.kind = RESP_SCALAR;
      r.data = static_cast<uint64_t>(sign_extend(elem(vs2, sew, 0), sew));
      break;
    }

    case Kind::kMoveFromScalar: {
      if (!unmasked) return illegal(d);
      if (vl > 0) put(vd, sew, 0, scalar & mask);
      break;
    }

    case Kind::kCarry: {
      if (unmasked || vd == 0) return illegal(d);
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return illegal(d);
      if (vector_operand && !aligned(vs1, lmul)) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        bool carry = read_bit(source, vlenb_, 0, i);
        put(vd, sew, i, arith::with_carry(op.alu, elem(vs2, sew, i), operand1(sew, i), carry, sew));
      }
      break;
    }

    case Kind::kCarryOut:
    case Kind::kCompare: {
      if (!aligned(vs2, lmul) || (vector_operand && !aligned(vs1, lmul))) return illegal(d);
      if (vd != vs2 && overlaps(vd, 1, vs2, group_regs(lmul)) && lmul > 0) return illegal(d);
      if (vector_operand && vd != vs1 && overlaps(vd, 1, vs1, group_regs(lmul)) && lmul > 0) {
        return illegal(d);
      }
      for (uint64_t i = 0; i < vl; ++i) {
        uint64_t a = elem(vs2, sew, i);
        uint64_t b = operand1(sew, i);
        bool bit;
        if (op.kind == Kind::kCompare) {
          if (!active(i)) continue;
          bit = arith::compare(op.alu, a, b, sew);
        } else {
          bool carry = !unmasked && read_bit(source, vlenb_, 0, i);
          bit = arith::carry_out(op.alu, a, b, carry, sew);
        }
        write_bit(regs_, vlenb_, vd, i, bit);
      }
      break;
    }

    case Kind::kWiden:
    case Kind::kWidenWide:
    case Kind::kWidenMulAdd: {
      if (lmul > 2 || sew > 32) return illegal(d);
      const unsigned wide = 2 * sew;
      const int wide_emul = lmul + 1;
      if (!aligned(vd, wide_emul) || (!unmasked && vd == 0)) return illegal(d);
      if (op.kind == Kind::kWidenWide) {
        if (!aligned(vs2, wide_emul)) return illegal(d);
      } else {
        if (!aligned(vs2, lmul) || !legal_overlap(vd, wide_emul, wide, vs2, lmul, sew)) {
          return illegal(d);
        }
      }
      if (vector_operand &&
          (!aligned(vs1, lmul) || !legal_overlap(vd, wide_emul, wide, vs1, lmul, sew))) {
        return illegal(d);
      }
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        const bool wide_vs2 = op.kind == Kind::kWidenWide;
        uint64_t old = op.kind == Kind::kWidenMulAdd ? elem(vd, wide, i) : 0;
        uint64_t a = elem(vs2, wide_vs2 ? wide : sew, i);
        put(vd, wide, i, arith::widen(op.alu, a, operand1(sew, i), old, sew, wide_vs2));
      }
      break;
    }

    case Kind::kNarrow: {
      if (lmul > 2 || sew > 32) return illegal(d);
      const unsigned wide = 2 * sew;
      if (!aligned(vd, lmul) || !aligned(vs2, lmul + 1)) return illegal(d);
      if (!unmasked && vd == 0) return illegal(d);
      if (!legal_overlap(vd, lmul, sew, vs2, lmul + 1, wide)) return illegal(d);
      if (vector_operand && !aligned(vs1, lmul)) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        put(vd, sew, i, arith::narrow(op.alu, elem(vs2, wide, i), operand1(sew, i), sew, vxrm, sat));
      }
      break;
    }

    case Kind::kExtend: {
      unsigned narrow = sew / op.extend_factor;
      int narrow_emul = lmul - log2_of(op.extend_factor);
      if (narrow < 8 || narrow_emul < -3) return illegal(d);
      if (!aligned(vd, lmul) || !aligned(vs2, narrow_emul)) return illegal(d);
      if (!unmasked && vd == 0) return illegal(d);
      if (!legal_overlap(vd, lmul, sew, vs2, narrow_emul, narrow)) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        put(vd, sew, i, arith::extend(elem(vs2, narrow, i), narrow, op.extend_signed, sew));
      }
      break;
    }

    case Kind::kReduce:
    case Kind::kWidenReduce: {
      const bool widen = op.kind == Kind::kWidenReduce;
      if (widen && sew > 32) return illegal(d);
      if (!aligned(vs2, lmul)) return illegal(d);
      if (vl == 0) break;
      const unsigned out = widen ? 2 * sew : sew;
      uint64_t acc = elem(vs1, out, 0);
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        acc = arith::reduce(op.alu, acc, elem(vs2, sew, i), sew, out);
      }
      put(vd, out, 0, acc);
      break;
    }

    case Kind::kMaskLogic: {
      if (!unmasked) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        bool a = read_bit(source, vlenb_, vs2, i);
        bool b = read_bit(source, vlenb_, vs1, i);
        write_bit(regs_, vlenb_, vd, i, arith::mask_logic(op.alu, a, b));
      }
      break;
    }

    case Kind::kMaskSet: {
      if (vd == vs2 || (!unmasked && vd == 0)) return illegal(d);
      bool found = false;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        bool bit = read_bit(source, vlenb_, vs2, i);
        bool result = false;
        switch (op.alu) {
          case Alu::kSbf: result = !found && !bit; break;
          case Alu::kSif: result = !found; break;
          default: result = !found && bit; break;
        }
        if (bit) found = true;
        write_bit(regs_, vlenb_, vd, i, result);
      }
      break;
    }

    case Kind::kIota: {
      if (!aligned(vd, lmul) || (!unmasked && vd == 0)) return illegal(d);
      if (overlaps(vd, group_regs(lmul), vs2, 1)) return illegal(d);
      uint64_t count = 0;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        put(vd, sew, i, count & mask);
        if (read_bit(source, vlenb_, vs2, i)) ++count;
      }
      break;
    }

    case Kind::kId: {
      if (vs2 != 0 || !aligned(vd, lmul) || (!unmasked && vd == 0)) return illegal(d);
      for (uint64_t i = 0; i < vl; ++i) {
        if (active(i)) put(vd, sew, i, i & mask);
      }
      break;
    }

    case Kind::kPopCount:
    case Kind::kFirst: {
      uint64_t count = 0;
      int64_t first = -1;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i) || !read_bit(source, vlenb_, vs2, i)) continue;
        if (first < 0) first = static_cast<int64_t>(i);
        ++count;
      }
      r.kind = RESP_SCALAR;
      r.data = op.kind == Kind::kPopCount ? count : static_cast<uint64_t>(first);
      break;
    }

    case Kind::kSlideUp:
    case Kind::kSlide1Up: {
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || (!unmasked && vd == 0)) return illegal(d);
      if (overlaps(vd, group_regs(lmul), vs2, group_regs(lmul))) return illegal(d);
      uint64_t offset = op.kind == Kind::kSlideUp ? scalar : 1;
      for (uint64_t i = 0; i < vl; ++i) {
        if (i < offset && op.kind == Kind::kSlideUp) continue;
        if (!active(i)) continue;
        if (op.kind == Kind::kSlide1Up && i == 0) {
          put(vd, sew, 0, scalar & mask);
        } else {
          put(vd, sew, i, elem(vs2, sew, i - offset));
        }
      }
      break;
    }

    case Kind::kSlideDown:
    case Kind::kSlide1Down: {
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || (!unmasked && vd == 0)) return illegal(d);
      uint64_t offset = op.kind == Kind::kSlideDown ? scalar : 1;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        uint64_t value = 0;
        if (op.kind == Kind::kSlide1Down && i == vl - 1) {
          value = scalar & mask;
        } else if (offset < vt.vlmax && i + offset < vt.vlmax) {
          value = elem(vs2, sew, i + offset);
        }
        put(vd, sew, i, value);
      }
      break;
    }

    case Kind::kGather:
    case Kind::kGatherEi16: {
      unsigned index_eew = op.kind == Kind::kGatherEi16 ? 16 : sew;
      int index_emul = op.kind == Kind::kGatherEi16 ? 4 - log2_of(sew) + lmul : lmul;
      if (index_emul < -3 || index_emul > 3) return illegal(d);
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || (!unmasked && vd == 0)) return illegal(d);
      if (overlaps(vd, group_regs(lmul), vs2, group_regs(lmul))) return illegal(d);
      if (vector_operand &&
          (!aligned(vs1, index_emul) ||
           overlaps(vd, group_regs(lmul), vs1, group_regs(index_emul)))) {
        return illegal(d);
      }
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        uint64_t index = vector_operand ? elem(vs1, index_eew, i) : scalar;
        put(vd, sew, i, index < vt.vlmax ? elem(vs2, sew, index) : 0);
      }
      break;
    }

    case Kind::kCompress: {
      if (!unmasked || !aligned(vd, lmul) || !aligned(vs2, lmul)) return illegal(d);
      if (overlaps(vd, group_regs(lmul), vs2, group_regs(lmul)) ||
          overlaps(vd, group_regs(lmul), vs1, 1)) {
        return illegal(d);
      }
      uint64_t count = 0;
      for (uint64_t i = 0; i < vl; ++i) {
        if (read_bit(source, vlenb_, vs1, i)) put(vd, sew, count++, elem(vs2, sew, i));
      }
      break;
    }

    case Kind::kWholeMove:
      break;
  }

  r.vxsat = sat;
  return r;
}

}  // namespace kok
