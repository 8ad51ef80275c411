#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)

// Fully masked unit-stride loads and stores access no memory, so region 25
// must see no AXI transaction. Their addresses lie on pages that would fault.
.macro QUIET sew, lmul, load, store
  vsetvli t1, s11, \sew, \lmul, tu, mu
  \load v16, (a1), v0.t
  \store v16, (a2), v0.t
  \load v8, (a2), v0.t
.endm

TEST_BEGIN
  li s11, -1
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li a1, FAULT_INVALID_PAGE + 8
  li a2, FAULT_RO_PAGE - 8

  slti x0, x0, 25
  QUIET e8, m1, vle8.v, vse8.v
  QUIET e16, m2, vle16.v, vse16.v
  QUIET e32, m8, vle32.v, vse32.v
  QUIET e64, m4, vle64.v, vse64.v
  QUIET e16, mf2, vle16.v, vse16.v
  slti x0, x0, 0

  // the same instructions unmasked do access memory
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, -1
  li a1, AREA
  li a2, AREA + 0x1000
  slti x0, x0, 26
  QUIET e32, m8, vle32.v, vse32.v
  slti x0, x0, 0
  EXPECT_TRAPS(1, 0)
  TEST_PASS
