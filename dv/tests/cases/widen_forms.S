#include "common/test.h"

// Narrow sources in v8 and v12, wide sources in v16, results in v24. Every
// result is stored with a whole-register store.
.macro SAVE count=8
  vs\count\()r.v v24, (s2)
  add s2, s2, s6
.endm

.macro FRESH
  vsetvli t1, s11, e8, m8, tu, mu
  vmv.v.x v24, s4
.endm

.macro WIDEN sew, lmul
  FRESH
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vwaddu.vv v24, v8, v12
  vwadd.vx v24, v8, s5
  SAVE
  vwsubu.wv v24, v16, v12
  SAVE
  vwsub.wx v24, v16, s5
  vwmulu.vv v24, v8, v12
  SAVE
  vwmul.vx v24, v8, s5
  SAVE
  vwmulsu.vv v24, v8, v12
  vwmaccu.vv v24, v8, v12
  SAVE
  vwmacc.vx v24, s5, v8
  vwmaccsu.vv v24, v12, v8
  vwmaccus.vx v24, s5, v12
  SAVE

  // masked with a tail, vl 1 and vl 0
  FRESH
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  vwadd.vv v24, v8, v12, v0.t
  vwsubu.wx v24, v16, s5, v0.t
  vwmaccsu.vx v24, s5, v12, v0.t
  SAVE
  vsetivli t1, 1, \sew, \lmul, tu, mu
  vwmul.vv v24, v8, v12
  vwaddu.wv v24, v24, v8
  SAVE
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vwmacc.vv v24, v8, v12
  vwadd.wv v24, v16, v8
  SAVE
.endm

// Widening adds, subtracts, multiplies and multiply-adds at every legal SEW
// and LMUL, masked, with a tail, at vl 1 and at vl 0
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  li s4, 0x5a5a5a5a5a5a5a5a
  li s5, 0xfedcba9876543287
  csrr s6, vlenb
  slli s6, s6, 3
  la a0, source
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  addi a0, a0, 256
  vle8.v v16, (a0)
  la a0, mask_pattern
  vsetvli t1, s11, e8, m1, tu, mu
  vle8.v v0, (a0)

  .irp lmul, mf8, mf4, mf2, m1, m2, m4
  WIDEN e8, \lmul
  .endr
  .irp lmul, mf4, mf2, m1, m2, m4
  WIDEN e16, \lmul
  .endr
  .irp lmul, mf2, m1, m2, m4
  WIDEN e32, \lmul
  .endr
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
source:
  .byte 0xff, 0x7f, 0x80, 0x00, 0x01, 0xfe, 0x81, 0x7e
  .dword 0x7fffffffffffffff, 0x8000000000000000, 0xffffffffffffffff
  PATTERN_BYTES(1000, 29, 3)
