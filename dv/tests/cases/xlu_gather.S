#include "common/test.h"

// v8 holds the data, v16 the indices, v24 the result, which is stored whole
// with vs8r.v after every gather. s3 is VLMAX of the current vtype.
.macro SAVE
  vs8r.v v24, (s2)
  add s2, s2, s6
.endm

.macro FRESH
  vsetvli s3, s11, e8, m8, tu, mu
  vmv.v.x v24, s4
.endm

// Indices 3, 10, 17 and so on below twice VLMAX, and the largest value at 0
.macro INDICES sew, lmul
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vid.v v16
  li t2, 7
  vmul.vx v16, v16, t2
  vadd.vi v16, v16, 3
  slli t2, s3, 1
  addi t2, t2, -1
  vand.vx v16, v16, t2
  li t2, -1
  vmv.s.x v16, t2
.endm

.macro GATHER sew, lmul, ei16=1
  INDICES \sew, \lmul

  // vl of VLMAX, VLMAX - 1 masked, 1 and 0
  FRESH
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vrgather.vv v24, v8, v16
  SAVE
  FRESH
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  vrgather.vv v24, v8, v16, v0.t
  SAVE
  FRESH
  vsetivli t1, 1, \sew, \lmul, tu, mu
  vrgather.vv v24, v8, v16
  SAVE
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vrgather.vv v24, v8, v16
  SAVE

  // scalar index at VLMAX - 1, VLMAX and 2^64 - 1
  FRESH
  vsetvli t1, s11, \sew, \lmul, tu, mu
  addi t2, s3, -1
  vrgather.vx v24, v8, t2
  SAVE
  vrgather.vx v24, v8, s3, v0.t
  SAVE
  FRESH
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li t2, -1
  vrgather.vx v24, v8, t2
  SAVE

  // immediate 0 and 31, 31 being past VLMAX for short groups
  FRESH
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vrgather.vi v24, v8, 31
  SAVE
  vrgather.vi v24, v8, 0, v0.t
  SAVE

  // 16-bit indices from the same bytes
.if \ei16
  FRESH
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vrgatherei16.vv v24, v8, v16
  SAVE
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, tu, mu
  vrgatherei16.vv v24, v8, v16, v0.t
  SAVE
.endif
.endm

// vrgather at every SEW and LMUL with indices past VLMAX, masked, with a
// tail, and at vl 0, 1 and VLMAX
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  li s4, 0x5a5a5a5a5a5a5a5a
  csrr s6, vlenb
  slli s6, s6, 3
  la a0, source
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  la a0, mask_pattern
  vsetvli t1, s11, e8, m1, tu, mu
  vle8.v v0, (a0)

  .irp lmul, mf8, mf4, mf2, m1, m2, m4
  GATHER e8, \lmul
  .endr
  GATHER e8, m8, 0
  .irp lmul, mf4, mf2, m1, m2, m4, m8
  GATHER e16, \lmul
  .endr
  .irp lmul, mf2, m1, m2, m4, m8
  GATHER e32, \lmul
  .endr
  .irp lmul, m1, m2, m4, m8
  GATHER e64, \lmul
  .endr
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
source:
  PATTERN_BYTES(1024, 29, 3)
