#include "common/test.h"

// v8 holds the source, v24 the result, stored whole with vs8r.v after every
// slide. s3 is VLMAX of the current vtype.
.macro SAVE
  vs8r.v v24, (s2)
  add s2, s2, s6
.endm

.macro FRESH
  vsetvli t1, s11, e8, m8, tu, mu
  vmv.v.x v24, s4
.endm

.macro SLIDE_X op, sew, lmul, offset
  FRESH
  vsetvli s3, s11, \sew, \lmul, tu, mu
  li t2, \offset
  \op v24, v8, t2
  SAVE
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  \op v24, v8, t2, v0.t
  SAVE
.endm

.macro SLIDES sew, lmul
  // offsets 0, 1, 2^63 and 2^64 - 1, then VLMAX - 1, VLMAX and VLMAX + 5
  .irp op, vslideup.vx, vslidedown.vx
  SLIDE_X \op, \sew, \lmul, 0
  SLIDE_X \op, \sew, \lmul, 1
  SLIDE_X \op, \sew, \lmul, 0x8000000000000000
  SLIDE_X \op, \sew, \lmul, -1
  FRESH
  vsetvli s3, s11, \sew, \lmul, tu, mu
  addi t2, s3, -1
  \op v24, v8, t2
  SAVE
  \op v24, v8, s3, v0.t
  SAVE
  addi t2, s3, 5
  \op v24, v8, t2
  SAVE
  .endr

  // immediates, at vl 1 and 0
  FRESH
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vslideup.vi v24, v8, 31
  SAVE
  vslidedown.vi v24, v8, 31, v0.t
  SAVE
  vslidedown.vi v24, v8, 1
  SAVE
  FRESH
  vsetivli t1, 1, \sew, \lmul, tu, mu
  vslideup.vi v24, v8, 0
  SAVE
  vslidedown.vi v24, v8, 3
  SAVE
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vslideup.vi v24, v8, 0
  vslidedown.vi v24, v8, 0
  vslide1up.vx v24, v8, s5
  vslide1down.vx v24, v8, s5
  SAVE

  // slides by one, with rs1 wider than SEW
  FRESH
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vslide1up.vx v24, v8, s5
  SAVE
  vslide1down.vx v24, v8, s5, v0.t
  SAVE
  vsetivli t1, 1, \sew, \lmul, tu, mu
  vslide1up.vx v24, v8, s4
  SAVE
  vslide1down.vx v24, v8, s4
  SAVE
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  vslide1down.vx v24, v8, s5, v0.t
  SAVE

  // slide down in place
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vmv.v.v v24, v8
  vslidedown.vi v24, v24, 1
  vslide1down.vx v24, v24, s5
  SAVE
.endm

// Slides at every SEW and LMUL by 0, 1, VLMAX - 1, VLMAX and beyond,
// masked, with a tail, and at vl 0, 1 and VLMAX
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  li s4, 0x5a5a5a5a5a5a5a5a
  li s5, 0x8123456789abcdef
  csrr s6, vlenb
  slli s6, s6, 3
  la a0, source
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  la a0, mask_pattern
  vsetvli t1, s11, e8, m1, tu, mu
  vle8.v v0, (a0)

  .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
  SLIDES e8, \lmul
  .endr
  .irp lmul, mf4, mf2, m1, m2, m4, m8
  SLIDES e16, \lmul
  .endr
  .irp lmul, mf2, m1, m2, m4, m8
  SLIDES e32, \lmul
  .endr
  .irp lmul, m1, m2, m4, m8
  SLIDES e64, \lmul
  .endr
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 13)
source:
  PATTERN_BYTES(1024, 37, 5)
