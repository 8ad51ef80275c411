#include "common/test.h"

// Whole-register moves do not depend on vtype, so they execute with vill
// set. Spike traps them, so this program runs against the model alone and
// counts Spike's traps.
TEST_BEGIN
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  la a0, source
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  li t2, 0x8000000000000000
  vsetvl t1, t0, t2
  vmv1r.v v5, v9
  vmv2r.v v2, v10
  vmv4r.v v28, v12
  vmv8r.v v24, v8
  vadd.vv v2, v2, v2
  EXPECT_TRAPS(1, 5)

  // vl = 0 and a reserved vtype leave the moves whole as well
  vsetivli t1, 0, e64, m1, tu, mu
  vmv2r.v v0, v16
  vmv1r.v v31, v17
  li s2, DATA_BASE + 0x100000
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v0, (s2)
  vse8.v v24, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 5)
