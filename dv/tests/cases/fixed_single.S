#include "common/test.h"
#include "common/arith.h"

// Single-width fixed point in every vxrm mode, with vxsat read after every
// pair. The harness checks each read against the OR of resp_vxsat.
.macro SATURATING sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vsaddu.vv, \eew
  RES_VX vsaddu.vx, \eew
  RES_VI vsaddu.vi, \eew, -1, 15
  RES_VV vsadd.vv, \eew
  RES_VI vsadd.vi, \eew, -16, 15
  RES_VV vssubu.vv, \eew
  RES_VX vssubu.vx, \eew
  RES_VV vssub.vv, \eew
  RES_VX vssub.vx, \eew
.endm

.macro ROUNDING sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vaaddu.vv, \eew
  RES_VX vaadd.vx, \eew
  RES_VV vasubu.vv, \eew
  RES_VX vasub.vx, \eew
  RES_VV vssrl.vv, \eew
  RES_VI vssrl.vi, \eew, 0, 31
  RES_VX vssra.vx, \eew
  RES_VI vssra.vi, \eew, 1, 7
.endm

.macro MULTIPLY sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vsmul.vv, \eew
  RES_VX vsmul.vx, \eew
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

  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  ROUNDING e8, 8, m1
  ROUNDING e16, 16, mf2
  ROUNDING e32, 32, m2
  ROUNDING e64, 64, m4
  MULTIPLY e8, 8, mf4
  MULTIPLY e16, 16, m4
  MULTIPLY e32, 32, m1
  SATURATING e8, 8, m2
  SATURATING e64, 64, m1
  .endr

  // rounding bits decide the result at small shift amounts
  li s4, 1
  li s5, 3
  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  SOURCES e16, m1
  RES_VX vssra.vx, 16
  RES_VX vssrl.vx, 16
  RES_VX vaadd.vx, 16
  SOURCES e64, m2
  RES_VX vssra.vx, 64
  RES_VX vasubu.vx, 64
  .endr

  // vxrm and vxsat written together through vcsr
  csrwi vcsr, 5
  SOURCES e32, mf2
  RES_VV vaadd.vv, 32
  csrr a1, vcsr
  add s8, s8, a1
  csrwi vcsr, 0

  // saturation in the last element of an LMUL 8 group only
  li t0, -1
  vsetvli t1, t0, e16, m8, tu, mu
  vmv.v.i v16, 1
  vadd.vv v16, v16, v16
  addi t2, t1, -1
  li t3, 0x7fff
  vmv.s.x v24, t3
  vslideup.vx v16, v24, t2
  vsadd.vv v24, v16, v16
  csrr a1, vxsat
  li t3, 1
  bne a1, t3, fail
  csrwi vxsat, 0
  vsadd.vi v24, v16, -1
  csrr a1, vxsat
  bnez a1, fail

  // Zve64x has no vsmul at SEW 64
  SOURCES e64, m1
  vsmul.vv v24, v8, v12
  vsmul.vx v24, v8, s4
  EXPECT_TRAPS(1, 2)

  // vl = 0 changes nothing and never saturates
  vsetivli t1, 0, e8, m1, tu, mu
  vsaddu.vv v24, v8, v8
  csrr a1, vxsat
  bnez a1, fail
  sd s8, 0(s2)
  TEST_PASS

fail:
  TEST_FAIL(2)

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
