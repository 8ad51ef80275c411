#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (ACCESS_FAULT_PAGE - 2 * PAGE_SIZE)

// Strided, indexed and segment elements that straddle lines and 4K pages.
// Spike has no misaligned vector accesses, so the model alone gives the
// expected state.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, AREA
  li t3, 0
  li t4, 0x4000
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 1
  add t3, t3, t1
  blt t3, t4, 1b

  // strided with every element across a line
  vsetvli t1, s11, e32, m2, tu, mu
  li a1, AREA + 62
  li a2, 64
  vlse32.v v8, (a1), a2
  vadd.vi v8, v8, 1
  li a1, AREA + 0x2000 + 61
  vsse32.v v8, (a1), a2, v0.t
  vse32.v v8, (s2)
  addi s2, s2, 256

  // strided across the 4K page boundary
  vsetvli t1, s11, e64, m1, tu, mu
  li a1, NORMAL_PAGE + PAGE_SIZE - 3 - 2 * 40
  li a2, 40
  vsse64.v v8, (a1), a2
  vlse64.v v12, (a1), a2
  vse64.v v12, (s2)
  addi s2, s2, 256

  // gather and scatter with misaligned offsets
  vsetvli t1, s11, e16, m1, tu, mu
  la a0, source
  vle16.v v4, (a0)
  li t2, 0x1fff
  vand.vx v4, v4, t2
  vsetvli t1, s11, e64, m4, tu, mu
  li a1, AREA
  vluxei16.v v16, (a1), v4
  vse64.v v16, (s2)
  addi s2, s2, 1024
  vadd.vi v16, v16, 3
  vsoxei16.v v16, (a1), v4, v0.t
  vloxei16.v v20, (a1), v4
  vse64.v v20, (s2)
  addi s2, s2, 1024

  // segment with a field across a line and a page
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, NORMAL_PAGE + PAGE_SIZE - 30
  vlseg3e32.v v8, (a1)
  vsseg3e32.v v8, (s2)
  addi s2, s2, 512
  li a1, AREA + 0x3000 + 1
  vsseg3e32.v v8, (a1)
  vlseg3e32.v v12, (a1)
  vse32.v v12, (s2)
  addi s2, s2, 256

  // straddling element on the page with A clear: fault on the second page
  vsetvli t1, s11, e64, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 2 * 24 - 5
  li a2, 24
  vlse64.v v12, (a1), a2
  vse64.v v12, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
