#include "common/test.h"
#include "common/arith.h"

.macro SATURATING sew, eew, lmul=m1
  SOURCES \sew, \lmul
  RES_VV vsaddu.vv, \eew
  RES_VX vsaddu.vx, \eew
  RES_VI vsaddu.vi, \eew, -1, 15
  RES_VV vsadd.vv, \eew
  RES_VX vsadd.vx, \eew
  RES_VI vsadd.vi, \eew, -16, 15
  RES_VV vssubu.vv, \eew
  RES_VX vssubu.vx, \eew
  RES_VV vssub.vv, \eew
  RES_VX vssub.vx, \eew
.endm

// Averaging adds and scaling shifts under the rounding mode in vxrm
.macro ROUNDING sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vaaddu.vv, \eew
  RES_VX vaaddu.vx, \eew
  RES_VV vaadd.vv, \eew
  RES_VX vaadd.vx, \eew
  RES_VV vasubu.vv, \eew
  RES_VX vasubu.vx, \eew
  RES_VV vasub.vv, \eew
  RES_VX vasub.vx, \eew
  RES_VV vssrl.vv, \eew
  RES_VX vssrl.vx, \eew
  RES_VI vssrl.vi, \eew, 0, 31
  RES_VV vssra.vv, \eew
  RES_VX vssra.vx, \eew
  RES_VI vssra.vi, \eew, 1, 7
.endm

.macro MULTIPLY sew, eew, lmul=m1
  SOURCES \sew, \lmul
  RES_VV vsmul.vv, \eew
  RES_VX vsmul.vx, \eew
.endm

// Clips narrow the two-register group v8 into v24
.macro CLIPS sew, eew, lmul=m1
  SOURCES \sew, \lmul
  RES_VV vnclipu.wv, \eew
  RES_VX vnclipu.wx, \eew
  RES_VI vnclipu.wi, \eew, 0, 3
  RES_VV vnclip.wv, \eew
  RES_VX vnclip.wx, \eew
  RES_VI vnclip.wi, \eew, 1, 31
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s4, 0x7f7f7f7f7f7f7f7f
  li s5, 0x8081828384858687
  li s8, 0
  la a0, mask_pattern
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)

  SATURATING e8, 8
  SATURATING e16, 16
  SATURATING e32, 32
  SATURATING e64, 64

  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  ROUNDING e8, 8, m1
  ROUNDING e16, 16, m2
  ROUNDING e32, 32, mf2
  ROUNDING e64, 64, m1
  MULTIPLY e8, 8
  MULTIPLY e16, 16
  MULTIPLY e32, 32
  CLIPS e8, 8
  CLIPS e16, 16
  CLIPS e32, 32
  .endr

  // The other LMUL up to 4, in one rounding mode. The operand v12 is not
  // aligned for LMUL 8, which the random streams cover.
  csrwi vxrm, 1
  SATURATING e8, 8, m4
  SATURATING e16, 16, mf4
  SATURATING e32, 32, m2
  SATURATING e64, 64, m4
  ROUNDING e8, 8, mf8
  ROUNDING e16, 16, m4
  ROUNDING e64, 64, m2
  MULTIPLY e8, 8, m4
  MULTIPLY e16, 16, m2
  MULTIPLY e32, 32, mf2
  CLIPS e8, 8, m4
  CLIPS e16, 16, mf2
  CLIPS e32, 32, m2

  // Small shift amounts, where the rounding bits decide the result
  li s4, 1
  li s5, 2
  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  SOURCES e16, m1
  RES_VX vssra.vx, 16
  RES_VX vnclip.wx, 16
  RES_VX vnclipu.wx, 16
  .endr

  // Zve64x has no vsmul at SEW 64
  SOURCES e64, m1
  vsmul.vv v24, v8, v12
  vsmul.vx v24, v8, s4
  EXPECT_TRAPS(1, 2)

  // vl = 0 changes nothing and never saturates
  vsetivli t1, 0, e8, m1, tu, mu
  vsaddu.vv v24, v8, v8
  csrr a1, vxsat
  beqz a1, 1f
  TEST_FAIL(2)
1:
  sd s8, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
