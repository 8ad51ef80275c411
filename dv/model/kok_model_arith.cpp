#include "kok_model_arith.h"

#include <algorithm>

namespace kok {
namespace arith {

namespace {

using u128 = unsigned __int128;
using s128 = __int128;

int64_t signed_max(unsigned width) { return static_cast<int64_t>(width_mask(width - 1)); }
int64_t signed_min(unsigned width) { return -signed_max(width) - 1; }

s128 clamp_signed(s128 value, unsigned width, bool& sat) {
  if (value > signed_max(width)) {
    sat = true;
    return signed_max(width);
  }
  if (value < signed_min(width)) {
    sat = true;
    return signed_min(width);
  }
  return value;
}

u128 clamp_unsigned(u128 value, unsigned width, bool& sat) {
  if (value > width_mask(width)) {
    sat = true;
    return width_mask(width);
  }
  return value;
}

uint64_t bits(s128 value, unsigned width) { return static_cast<uint64_t>(value) & width_mask(width); }

}  // namespace

uint64_t width_mask(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

int64_t sign_extend(uint64_t value, unsigned width) {
  if (width >= 64) return static_cast<int64_t>(value);
  unsigned shift = 64 - width;
  return static_cast<int64_t>(value << shift) >> shift;
}

// FIXED-POINT ROUNDING
// Increment for a right shift by shift bits under vxrm (rnu, rne, rdn, rod).
unsigned round_increment(u128 value, unsigned shift, unsigned vxrm) {
  if (shift == 0) return 0;
  unsigned bit_d = static_cast<unsigned>((value >> shift) & 1);
  unsigned bit_d1 = static_cast<unsigned>((value >> (shift - 1)) & 1);
  bool low_nonzero = shift >= 2 && (value & ((static_cast<u128>(1) << (shift - 1)) - 1)) != 0;
  bool all_nonzero = (value & ((static_cast<u128>(1) << shift) - 1)) != 0;
  switch (vxrm & 3) {
    case 0: return bit_d1;
    case 1: return bit_d1 & (low_nonzero || bit_d);
    case 2: return 0;
    default: return !bit_d && all_nonzero;
  }
}

uint64_t round_shift_unsigned(u128 value, unsigned shift, unsigned vxrm) {
  return static_cast<uint64_t>((value >> shift) + round_increment(value, shift, vxrm));
}

s128 round_shift_signed(s128 value, unsigned shift, unsigned vxrm) {
  return (value >> shift) + round_increment(static_cast<u128>(value), shift, vxrm);
}

// SINGLE WIDTH
uint64_t binary(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew, unsigned vxrm, bool& sat) {
  const uint64_t mask = width_mask(sew);
  const uint64_t a = vs2 & mask;
  const uint64_t b = op1 & mask;
  const int64_t sa = sign_extend(a, sew);
  const int64_t sb = sign_extend(b, sew);
  const unsigned shift = static_cast<unsigned>(b & (sew - 1));
  switch (alu) {
    case Alu::kAdd: return (a + b) & mask;
    case Alu::kSub: return (a - b) & mask;
    case Alu::kRsub: return (b - a) & mask;
    case Alu::kAnd: return a & b;
    case Alu::kOr: return a | b;
    case Alu::kXor: return a ^ b;
    case Alu::kSll: return (a << shift) & mask;
    case Alu::kSrl: return a >> shift;
    case Alu::kSra: return static_cast<uint64_t>(sa >> shift) & mask;
    case Alu::kMinu: return std::min(a, b);
    case Alu::kMin: return static_cast<uint64_t>(std::min(sa, sb)) & mask;
    case Alu::kMaxu: return std::max(a, b);
    case Alu::kMax: return static_cast<uint64_t>(std::max(sa, sb)) & mask;

    // saturating
    case Alu::kSaddu: return static_cast<uint64_t>(clamp_unsigned(static_cast<u128>(a) + b, sew, sat));
    case Alu::kSadd: return bits(clamp_signed(static_cast<s128>(sa) + sb, sew, sat), sew);
    case Alu::kSsubu:
      if (b > a) {
        sat = true;
        return 0;
      }
      return a - b;
    case Alu::kSsub: return bits(clamp_signed(static_cast<s128>(sa) - sb, sew, sat), sew);

    // averaging and scaling shifts
    case Alu::kAaddu: return round_shift_unsigned(static_cast<u128>(a) + b, 1, vxrm) & mask;
    case Alu::kAadd: return bits(round_shift_signed(static_cast<s128>(sa) + sb, 1, vxrm), sew);
    case Alu::kAsubu:
      return bits(round_shift_signed(static_cast<s128>(a) - static_cast<s128>(b), 1, vxrm), sew);
    case Alu::kAsub: return bits(round_shift_signed(static_cast<s128>(sa) - sb, 1, vxrm), sew);
    case Alu::kSsrl: return round_shift_unsigned(a, shift, vxrm) & mask;
    case Alu::kSsra: return bits(round_shift_signed(sa, shift, vxrm), sew);
    case Alu::kSmul: {
      s128 product = round_shift_signed(static_cast<s128>(sa) * sb, sew - 1, vxrm);
      return bits(clamp_signed(product, sew, sat), sew);
    }

    // multiply and divide
    case Alu::kMul: return (a * b) & mask;
    case Alu::kMulh: return bits((static_cast<s128>(sa) * sb) >> sew, sew);
    case Alu::kMulhu: return static_cast<uint64_t>((static_cast<u128>(a) * b) >> sew) & mask;
    case Alu::kMulhsu: return bits((static_cast<s128>(sa) * static_cast<s128>(b)) >> sew, sew);
    case Alu::kDivu: return b == 0 ? mask : a / b;
    case Alu::kRemu: return b == 0 ? a : a % b;
    case Alu::kDiv:
      if (b == 0) return mask;
      if (sa == signed_min(sew) && sb == -1) return a;
      return static_cast<uint64_t>(sa / sb) & mask;
    case Alu::kRem:
      if (b == 0) return a;
      if (sa == signed_min(sew) && sb == -1) return 0;
      return static_cast<uint64_t>(sa % sb) & mask;
    default: return 0;
  }
}

uint64_t multiply_add(Alu alu, uint64_t vs2, uint64_t op1, uint64_t old, unsigned sew) {
  uint64_t result;
  switch (alu) {
    case Alu::kMacc: result = op1 * vs2 + old; break;
    case Alu::kNmsac: result = old - op1 * vs2; break;
    case Alu::kMadd: result = op1 * old + vs2; break;
    default: result = vs2 - op1 * old; break;
  }
  return result & width_mask(sew);
}

uint64_t with_carry(Alu alu, uint64_t vs2, uint64_t op1, bool carry, unsigned sew) {
  uint64_t result = alu == Alu::kAdc ? vs2 + op1 + carry : vs2 - op1 - carry;
  return result & width_mask(sew);
}

// MASK RESULTS
bool compare(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew) {
  const uint64_t mask = width_mask(sew);
  const uint64_t a = vs2 & mask;
  const uint64_t b = op1 & mask;
  const int64_t sa = sign_extend(a, sew);
  const int64_t sb = sign_extend(b, sew);
  switch (alu) {
    case Alu::kSeq: return a == b;
    case Alu::kSne: return a != b;
    case Alu::kSltu: return a < b;
    case Alu::kSlt: return sa < sb;
    case Alu::kSleu: return a <= b;
    case Alu::kSle: return sa <= sb;
    case Alu::kSgtu: return a > b;
    case Alu::kSgt: return sa > sb;
    default: return false;
  }
}

// Carry out of vs2 + op1 + carry, or borrow out of vs2 - op1 - carry
bool carry_out(Alu alu, uint64_t vs2, uint64_t op1, bool carry, unsigned sew) {
  const uint64_t mask = width_mask(sew);
  const u128 a = vs2 & mask;
  const u128 b = op1 & mask;
  const u128 wide = alu == Alu::kAdc ? a + b + carry : a - b - carry;
  return ((wide >> sew) & 1) != 0;
}

bool mask_logic(Alu alu, bool vs2, bool vs1) {
  switch (alu) {
    case Alu::kMandn: return vs2 && !vs1;
    case Alu::kMand: return vs2 && vs1;
    case Alu::kMor: return vs2 || vs1;
    case Alu::kMxor: return vs2 != vs1;
    case Alu::kMorn: return vs2 || !vs1;
    case Alu::kMnand: return !(vs2 && vs1);
    case Alu::kMnor: return !(vs2 || vs1);
    default: return vs2 == vs1;
  }
}

// WIDENING, NARROWING AND EXTENSION
uint64_t widen(Alu alu, uint64_t vs2, uint64_t op1, uint64_t old, unsigned sew, bool wide_vs2) {
  const unsigned wide = 2 * sew;
  const unsigned vs2_width = wide_vs2 ? wide : sew;
  const uint64_t a = vs2 & width_mask(vs2_width);
  const uint64_t b = op1 & width_mask(sew);
  const uint64_t sa = static_cast<uint64_t>(sign_extend(a, vs2_width));
  const uint64_t sb = static_cast<uint64_t>(sign_extend(b, sew));

  // Products of two SEW values of at most 32 bits fit in 64 bits whatever
  // the signs, so two's complement products need no wider type.
  uint64_t result = 0;
  switch (alu) {
    case Alu::kWaddu: result = a + b; break;
    case Alu::kWadd: result = sa + sb; break;
    case Alu::kWsubu: result = a - b; break;
    case Alu::kWsub: result = sa - sb; break;
    case Alu::kWmulu: result = a * b; break;
    case Alu::kWmul: result = sa * sb; break;
    case Alu::kWmulsu: result = sa * b; break;
    case Alu::kWmaccu: result = old + a * b; break;
    case Alu::kWmacc: result = old + sa * sb; break;
    case Alu::kWmaccsu: result = old + sb * a; break;
    case Alu::kWmaccus: result = old + sa * b; break;
    default: break;
  }
  return result & width_mask(wide);
}

// Narrowing shifts and clips take a 2*SEW vs2 and a shift amount of
// log2(2*SEW) bits.
uint64_t narrow(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew, unsigned vxrm, bool& sat) {
  const unsigned wide = 2 * sew;
  const uint64_t a = vs2 & width_mask(wide);
  const int64_t sa = sign_extend(a, wide);
  const unsigned shift = static_cast<unsigned>(op1 & (wide - 1));
  uint64_t result = 0;
  switch (alu) {
    case Alu::kNsrl: result = a >> shift; break;
    case Alu::kNsra: result = static_cast<uint64_t>(sa >> shift); break;
    case Alu::kNclipu:
      result = static_cast<uint64_t>(clamp_unsigned(round_shift_unsigned(a, shift, vxrm), sew, sat));
      break;
    default:
      result = static_cast<uint64_t>(clamp_signed(round_shift_signed(sa, shift, vxrm), sew, sat));
      break;
  }
  return result & width_mask(sew);
}

uint64_t extend(uint64_t value, unsigned from, bool is_signed, unsigned sew) {
  uint64_t narrow_value = value & width_mask(from);
  uint64_t result = is_signed ? static_cast<uint64_t>(sign_extend(narrow_value, from)) : narrow_value;
  return result & width_mask(sew);
}

// REDUCTIONS
uint64_t reduce(Alu alu, uint64_t acc, uint64_t element, unsigned sew, unsigned out) {
  const uint64_t a = element & width_mask(sew);
  const int64_t sa = sign_extend(a, sew);
  const int64_t sacc = sign_extend(acc, out);
  uint64_t result;
  switch (alu) {
    case Alu::kWaddu: result = acc + a; break;
    case Alu::kWadd: result = acc + static_cast<uint64_t>(sa); break;
    case Alu::kRedsum: result = acc + a; break;
    case Alu::kRedand: result = acc & a; break;
    case Alu::kRedor: result = acc | a; break;
    case Alu::kRedxor: result = acc ^ a; break;
    case Alu::kRedminu: result = std::min(acc & width_mask(out), a); break;
    case Alu::kRedmin: result = static_cast<uint64_t>(std::min(sacc, sa)); break;
    case Alu::kRedmaxu: result = std::max(acc & width_mask(out), a); break;
    default: result = static_cast<uint64_t>(std::max(sacc, sa)); break;
  }
  return result & width_mask(out);
}

}  // namespace arith
}  // namespace kok
