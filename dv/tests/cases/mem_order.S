#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Loads that meet stores still draining: same bytes, shifted bytes and the
// other half of the same line, at several SEW and LMUL.
.macro ORDER sew, lmul, load, store, bytes
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li a1, AREA
  \load v8, (a0)
  vadd.vi v8, v8, 3
  \store v8, (a1)
  \load v16, (a1)
  \store v16, (s2)
  addi s2, s2, 1024
  vxor.vv v8, v8, v16
  \store v8, (a1), v0.t
  \load v16, (a1)
  \store v16, (s2)
  addi s2, s2, 1024
  addi a2, a1, \bytes
  vadd.vi v8, v8, -1
  \store v8, (a2)
  \load v24, (a1)
  \store v24, (s2)
  addi s2, s2, 1024
  li t2, 8
  vsetvli t1, t2, \sew, \lmul, tu, mu
  \store v8, (a1)
  addi a2, a1, 32
  \load v24, (a2)
  \store v24, (s2)
  addi s2, s2, 1024
  \store v8, (a1)
  vadd.vi v8, v8, 1
  \store v8, (a1)
  \load v24, (a1)
  \store v24, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)
  la a0, source

  ORDER e8, m1, vle8.v, vse8.v, 1
  ORDER e16, m2, vle16.v, vse16.v, 2
  ORDER e32, m8, vle32.v, vse32.v, 4
  ORDER e64, m4, vle64.v, vse64.v, 8
  ORDER e64, m8, vle64.v, vse64.v, 8
  ORDER e8, mf4, vle8.v, vse8.v, 1

  // load, then a store of the same bytes, then the load again
  vsetvli t1, s11, e64, m8, tu, mu
  li a1, AREA
  vle64.v v8, (a1)
  vse64.v v16, (a1)
  vle64.v v24, (a1)
  vadd.vv v8, v8, v24
  vse64.v v8, (s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
