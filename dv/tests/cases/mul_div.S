#include "common/test.h"
#include "common/arith.h"

.macro MULTIPLY sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vmul.vv, \eew
  RES_VX vmul.vx, \eew
  RES_MVV vmacc.vv, \eew
  RES_MVX vmacc.vx, \eew
  RES_MVV vnmsac.vv, \eew
  RES_MVX vnmsac.vx, \eew
  RES_MVV vmadd.vv, \eew
  RES_MVX vmadd.vx, \eew
  RES_MVV vnmsub.vv, \eew
  RES_MVX vnmsub.vx, \eew
.endm

.macro HIGH sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vmulh.vv, \eew
  RES_VX vmulh.vx, \eew
  RES_VV vmulhu.vv, \eew
  RES_VX vmulhu.vx, \eew
  RES_VV vmulhsu.vv, \eew
  RES_VX vmulhsu.vx, \eew
.endm

.macro DIVIDE sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vdivu.vv, \eew
  RES_VX vdivu.vx, \eew
  RES_VV vdiv.vv, \eew
  RES_VX vdiv.vx, \eew
  RES_VV vremu.vv, \eew
  RES_VX vremu.vx, \eew
  RES_VV vrem.vv, \eew
  RES_VX vrem.vx, \eew
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s4, 0x8000000080008080
  li s5, 0xfffffffffffffffd
  li s8, 0
  la a0, mask_pattern
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)

  MULTIPLY e8, 8, m1
  MULTIPLY e16, 16, mf2
  MULTIPLY e32, 32, m2
  MULTIPLY e64, 64, m1
  HIGH e8, 8, m1
  HIGH e16, 16, m2
  HIGH e32, 32, mf2
  DIVIDE e8, 8, m1
  DIVIDE e16, 16, m1
  DIVIDE e32, 32, m2
  DIVIDE e64, 64, m1

  // The other LMUL up to 4. The operand v12 is not aligned for LMUL 8,
  // which the random streams cover.
  MULTIPLY e8, 8, m4
  MULTIPLY e16, 16, m4
  MULTIPLY e64, 64, m2
  MULTIPLY e32, 32, mf2
  HIGH e8, 8, mf4
  HIGH e16, 16, m4
  HIGH e32, 32, m4
  DIVIDE e8, 8, m4
  DIVIDE e16, 16, mf2
  DIVIDE e64, 64, m4

  // Division by zero and the signed overflow case
  li s4, 0
  li s5, -1
  DIVIDE e8, 8, m1
  DIVIDE e64, 64, m1

  // Zve64x has no high-half multiply at SEW 64
  SOURCES e64, m1
  vmulh.vv v24, v8, v12
  vmulhu.vx v24, v8, s4
  vmulhsu.vv v24, v8, v12
  EXPECT_TRAPS(1, 3)

  // A masked multiply-add may not write v0
  vmacc.vv v0, v8, v12, v0.t
  EXPECT_TRAPS(2, 4)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
