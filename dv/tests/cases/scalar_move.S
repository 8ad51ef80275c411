#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// vmv.x.s at every SEW and LMUL, whatever vl is, with the results stored
.macro MOVE sew, lmul
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vmv.x.s a1, v8
  vmv.x.s a2, v16
  vmv.x.s zero, v8
  vsetvli t1, zero, \sew, \lmul, tu, mu
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vmv.x.s a3, v24
  sd a1, 0(s2)
  sd a2, 8(s2)
  sd a3, 16(s2)
  addi s2, s2, 24
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v8, (a0)
  vmv.v.i v16, -1
  li t2, 0x7f
  vmv.v.x v24, t2
  vsetivli t1, 1, e64, m1, tu, mu
  li t2, 0x80
  vmv.v.x v24, t2

  MOVE e8, mf8
  MOVE e8, m1
  MOVE e16, mf4
  MOVE e16, m8
  MOVE e32, mf2
  MOVE e32, m2
  MOVE e64, m1
  MOVE e64, m4

  // results used straight away
  vsetvli t1, s11, e32, m1, tu, mu
  vadd.vi v8, v8, 1
  vmv.x.s a1, v8
  addi a1, a1, 1
  vmv.v.x v9, a1
  vmv.x.s a2, v9
  sd a2, 0(s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 151, 129)
