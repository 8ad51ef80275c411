#include "common/test.h"

// v8 holds the elements, v16 the scalar operand and v24 the result, which
// is stored with vs1r.v after every reduction. s3 is VLMAX.
.macro SAVE reg=24
  vs1r.v v\reg, (s2)
  add s2, s2, s6
.endm

.macro RED op, sew, lmul
  vsetvli s3, s11, \sew, \lmul, tu, mu
  \op v24, v8, v16
  SAVE
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  \op v24, v8, v17, v0.t
  SAVE
  vsetivli t1, 1, \sew, \lmul, tu, mu
  \op v24, v8, v18
  SAVE
.endm

.macro REDUCE sew, lmul, widen=1
  .irp op, vredsum.vs, vredand.vs, vredor.vs, vredxor.vs, vredminu.vs, vredmin.vs, vredmaxu.vs, vredmax.vs
  RED \op, \sew, \lmul
  .endr
.if \widen
  RED vwredsumu.vs, \sew, \lmul
  RED vwredsum.vs, \sew, \lmul
.endif

  // vl 0 writes nothing, every element masked off gives vs1[0]
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vredsum.vs v24, v8, v19
  vredmax.vs v24, v8, v19, v0.t
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vmv.v.i v0, 0
  vredminu.vs v24, v8, v19, v0.t
  SAVE

  // the destination inside the vs2 group, or equal to vs1, and a masked
  // reduction into v0
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v0, (a1)
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vmv.v.v v24, v8
  vredsum.vs v24, v24, v16
  SAVE
  vmv.v.v v24, v8
  vredxor.vs v31, v24, v31
  SAVE 31
  vredmaxu.vs v19, v8, v19
  SAVE 19
  vredor.vs v0, v8, v16, v0.t
  SAVE 0
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v0, (a1)
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
.endm

// Every reduction at every SEW and LMUL, at vl 0, 1 and VLMAX, masked and
// with the destination inside a source
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  csrr s6, vlenb
  la a0, source
  la a1, mask_pattern
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  vle8.v v0, (a1)
  vsetvli t1, s11, e8, m1, tu, mu
  vadd.vi v17, v16, 7
  vxor.vi v18, v16, -1
  vadd.vi v19, v16, -3

  .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
  REDUCE e8, \lmul
  .endr
  .irp lmul, mf4, mf2, m1, m2, m4, m8
  REDUCE e16, \lmul
  .endr
  .irp lmul, mf2, m1, m2, m4, m8
  REDUCE e32, \lmul
  .endr
  .irp lmul, m1, m2, m4, m8
  REDUCE e64, \lmul, 0
  .endr
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(1024, 53, 7)
source:
  PATTERN_BYTES(1024, 29, 3)
