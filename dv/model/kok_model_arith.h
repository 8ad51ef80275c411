#pragma once

#include <cstdint>

namespace kok {

enum class Alu {
  kNone, kAdd, kSub, kRsub, kAnd, kOr, kXor, kSll, kSrl, kSra,
  kMinu, kMin, kMaxu, kMax,
  kSaddu, kSadd, kSsubu, kSsub, kAaddu, kAadd, kAsubu, kAsub, kSsrl, kSsra, kSmul,
  kMul, kMulh, kMulhu, kMulhsu, kDivu, kDiv, kRemu, kRem,
  kMacc, kNmsac, kMadd, kNmsub,
  kWaddu, kWadd, kWsubu, kWsub, kWmulu, kWmul, kWmulsu,
  kWmaccu, kWmacc, kWmaccsu, kWmaccus,
  kNsrl, kNsra, kNclipu, kNclip,
  kSeq, kSne, kSltu, kSlt, kSleu, kSle, kSgtu, kSgt,
  kAdc, kSbc,
  kRedsum, kRedand, kRedor, kRedxor, kRedminu, kRedmin, kRedmaxu, kRedmax,
  kMandn, kMand, kMor, kMxor, kMorn, kMnand, kMnor, kMxnor,
  kSbf, kSif, kSof,
};

// Element functions take vs2 first and then the second operand (vs1, rs1
// or the immediate), both as raw bits. Results are masked to their width.
// Functions that can saturate OR into sat, which becomes vxsat.
namespace arith {

uint64_t width_mask(unsigned width);
int64_t sign_extend(uint64_t value, unsigned width);

// FIXED-POINT ROUNDING
unsigned round_increment(unsigned __int128 value, unsigned shift, unsigned vxrm);
uint64_t round_shift_unsigned(unsigned __int128 value, unsigned shift, unsigned vxrm);
__int128 round_shift_signed(__int128 value, unsigned shift, unsigned vxrm);

// SINGLE WIDTH
uint64_t binary(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew, unsigned vxrm, bool& sat);
uint64_t multiply_add(Alu alu, uint64_t vs2, uint64_t op1, uint64_t old, unsigned sew);
uint64_t with_carry(Alu alu, uint64_t vs2, uint64_t op1, bool carry, unsigned sew);

// MASK RESULTS
bool compare(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew);
bool carry_out(Alu alu, uint64_t vs2, uint64_t op1, bool carry, unsigned sew);
bool mask_logic(Alu alu, bool vs2, bool vs1);

// WIDENING, NARROWING AND EXTENSION
// vs2 is 2*SEW wide for the .wv and .wx forms, and old is the 2*SEW
// destination element for the widening multiply-adds.
uint64_t widen(Alu alu, uint64_t vs2, uint64_t op1, uint64_t old, unsigned sew, bool wide_vs2);
uint64_t narrow(Alu alu, uint64_t vs2, uint64_t op1, unsigned sew, unsigned vxrm, bool& sat);
uint64_t extend(uint64_t value, unsigned from, bool is_signed, unsigned sew);

// REDUCTIONS
// One step of a reduction with the accumulator at out bits (2*SEW when
// widening).
uint64_t reduce(Alu alu, uint64_t acc, uint64_t element, unsigned sew, unsigned out);

}  // namespace arith
}  // namespace kok
