#include "common/test.h"

// vslidedown.vi v8, v8, 1 at LMUL 8 while loads of two other LMUL 8 groups
// hold most physical registers, and a masked compare that writes v0, so the
// slide's micro-ops and the compare chain are renamed with few free registers.
TEST_BEGIN
  la a0, source
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v0, (a0)
  vle8.v v8, (a0)
  li s5, 12

loop:
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v16, (a0)
  vle8.v v24, (a0)
  vsetvli t1, t0, e64, m8, tu, mu
  vslidedown.vi v8, v8, 1
  vslideup.vi v16, v8, 3
  vsetvli t1, t0, e32, m8, tu, mu
  vmslt.vv v0, v8, v24, v0.t
  vadd.vv v8, v8, v16, v0.t
  vslidedown.vi v8, v8, 1
  addi a0, a0, 64
  addi s5, s5, -1
  bnez s5, loop

  li s2, DATA_BASE + 0x100000
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v8, (s2)
  vse8.v v0, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(2048, 37, 5)
