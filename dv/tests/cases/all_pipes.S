#include "common/test.h"

// Loads, stores, the two integer pipes and the multiply-accumulate pipe
// busy at once on independent register groups, so bank ports conflict.
TEST_BEGIN
  la a1, source
  li s2, DATA_BASE + 0x100000
  li s4, 0x0123456789abcdef
  li t0, -1
  vsetvli t1, t0, e64, m2, tu, mu
  vle64.v v2, (a1)
  vle64.v v4, (a1)
  vle64.v v6, (a1)
  vle64.v v8, (a1)
  li s5, 40

loop:
  vle64.v v10, (a1)
  vadd.vv v12, v2, v4
  vsadd.vv v14, v4, v6
  vmacc.vx v16, s4, v8
  vse64.v v6, (s2)
  vle64.v v18, (a1)
  vxor.vv v20, v2, v6
  vssubu.vv v22, v6, v4
  vmul.vv v24, v8, v4
  vse64.v v12, (s2)
  vadd.vv v2, v2, v10
  vsadd.vx v4, v4, s4
  vmacc.vv v8, v18, v2
  vse64.v v16, (s2)
  addi s5, s5, -1
  bnez s5, loop

  csrr a2, vxsat
  vse64.v v8, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 5)
