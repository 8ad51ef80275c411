#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (ACCESS_FAULT_PAGE - 2 * PAGE_SIZE)

// Elements that straddle lines and pages. Spike has no misaligned vector
// accesses, so the model alone gives the expected state.
.macro CROSS sew, lmul, load, store, offset
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li a1, AREA + \offset
  \load v8, (a1)
  vadd.vi v8, v8, 1
  li a2, AREA + 0x2000 + \offset
  \store v8, (a2)
  \store v8, (a2), v0.t
  \load v16, (a2)
  li a3, NORMAL_PAGE + PAGE_SIZE - \offset
  \store v16, (a3)
  \load v24, (a3)
  vse8.v v24, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents of the area
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v8, (a0)
  li a1, AREA
  vse8.v v8, (a1)

  CROSS e16, m1, vle16.v, vse16.v, 63
  CROSS e32, m2, vle32.v, vse32.v, 62
  CROSS e32, m1, vle32.v, vse32.v, 1
  CROSS e64, m4, vle64.v, vse64.v, 61
  CROSS e64, m8, vle64.v, vse64.v, 7
  CROSS e16, mf2, vle16.v, vse16.v, 3

  // element 3 straddles into the page with A clear
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v12, -1
  li a1, FAULT_NOA_PAGE - 14
  vle32.v v12, (a1)
  vse32.v v12, (s2)
  addi s2, s2, 256
  vse32.v v12, (a1)
  li a1, FAULT_NOA_PAGE - 16
  vle32.v v12, (a1)
  vse32.v v12, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
