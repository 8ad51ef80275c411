#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// A long stream of independent and dependent work for response backpressure
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)
  la a0, source
  li s3, 300
  li s4, 0
1:
  vsetvli t1, s11, e64, m4, tu, mu
  vle64.v v4, (a0)
  vadd.vx v8, v4, s4
  vxor.vv v12, v8, v4
  vse64.v v12, (s2)
  vsetvli t1, s11, e16, m2, tu, mu
  vle16.v v16, (a0), v0.t
  vsra.vi v18, v16, 3
  vmax.vv v20, v18, v16, v0.t
  vmv.x.s a1, v20
  add s4, s4, a1
  vse16.v v20, (s2), v0.t
  vsetvli t1, s11, e32, m8, tu, mu
  vle32.v v24, (s2)
  vsub.vx v24, v24, s4
  vse32.v v24, (s2)
  andi t2, s3, 7
  slli t2, t2, 10
  add s2, s2, t2
  addi s3, s3, -1
  bnez s3, 1b
  sd s4, 0(s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
