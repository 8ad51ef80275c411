#include "common/test.h"
#include "common/arith.h"

// Narrow results are written to v24 at SEW from the wide group at v8 and
// the narrow vs1 group at v12. Each pair runs unmasked and masked.
.macro SHIFTS eew
  RES_VV vnsrl.wv, \eew
  RES_VX vnsrl.wx, \eew
  RES_VI vnsrl.wi, \eew, 0, 31
  RES_VV vnsra.wv, \eew
  RES_VX vnsra.wx, \eew
  RES_VI vnsra.wi, \eew, 1, 17
.endm

.macro CLIPS eew
  RES_VV vnclipu.wv, \eew
  RES_VX vnclipu.wx, \eew
  RES_VI vnclipu.wi, \eew, 0, 5
  RES_VV vnclip.wv, \eew
  RES_VX vnclip.wx, \eew
  RES_VI vnclip.wi, \eew, 3, 31
.endm

// Every form at one SEW and LMUL, the clips under every vxrm, first with
// undisturbed and then with agnostic tail and mask
.macro NARROW_ALL sew, eew, lmul
  SOURCES \sew, \lmul
  SHIFTS \eew
  csrwi vxrm, 0
  CLIPS \eew
  csrwi vxrm, 1
  CLIPS \eew
  csrwi vxrm, 2
  CLIPS \eew
  csrwi vxrm, 3
  CLIPS \eew
  vsetvli t1, t1, \sew, \lmul, ta, ma
  SHIFTS \eew
  csrwi vxrm, 2
  CLIPS \eew
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s4, 0x80818283848586f7
  li s5, 0x7f00ff017f00ff21
  li s8, 0
  la a0, mask_pattern
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)

  NARROW_ALL e8, 8, mf8
  NARROW_ALL e8, 8, mf4
  NARROW_ALL e8, 8, mf2
  NARROW_ALL e8, 8, m1
  NARROW_ALL e8, 8, m2
  NARROW_ALL e8, 8, m4
  NARROW_ALL e16, 16, mf4
  NARROW_ALL e16, 16, mf2
  NARROW_ALL e16, 16, m1
  NARROW_ALL e16, 16, m2
  NARROW_ALL e16, 16, m4
  NARROW_ALL e32, 32, mf2
  NARROW_ALL e32, 32, m1
  NARROW_ALL e32, 32, m2
  NARROW_ALL e32, 32, m4

  // Shift amounts at and past the wide SEW take only their low bits
  li s4, 63
  li s5, 64
  SOURCES e32, m1
  RES_VX vnclip.wx, 32
  RES_VX vnsra.wx, 32
  li s4, 15
  li s5, 16
  SOURCES e8, m2
  RES_VX vnclipu.wx, 8
  RES_VX vnsrl.wx, 8

  // Narrowings that read a wide group still being written, and whose
  // results the next instruction reads at once
  li t0, -1
  vsetvli t1, t0, e16, m8, tu, mu
  vadd.vv v8, v8, v16
  vsetvli t1, t0, e8, m4, tu, mu
  vnclip.wv v24, v8, v28
  vadd.vv v28, v24, v24
  vnsra.wi v4, v8, 3, v0.t
  vnclipu.wx v20, v8, s4
  vsetvli t1, t0, e16, m8, tu, mu
  vsub.vv v16, v8, v16
  vsetvli t1, t0, e16, m4, tu, mu
  vnsrl.wv v8, v16, v4
  READ_VXSAT
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v0, (s2)
  add s2, s2, t1
  vse8.v v8, (s2)
  add s2, s2, t1
  vse8.v v24, (s2)
  add s2, s2, t1

  // Saturation in the last element of an LMUL 4 result only, read at once
  vsetvli t1, t0, e32, m8, tu, mu
  vmv.v.i v8, 0
  addi t2, t1, -1
  li t3, 0x1ffffffff
  vmv.s.x v16, t3
  vslideup.vx v8, v16, t2
  vsetvli t1, t0, e16, m4, tu, mu
  vnclipu.wi v24, v8, 0
  READ_VXSAT
  vnclip.wi v24, v8, 1
  READ_VXSAT
  vse16.v v24, (s2)
  add s2, s2, s6

  // vl of 0 and 1
  SOURCES e16, m2
  vsetivli t1, 0, e16, m2, tu, mu
  RES_VI vnclip.wi, 16, 1, 2
  vsetivli t1, 1, e16, m2, tu, mu
  RES_VI vnclipu.wi, 16, 7, 9
  EXPECT_TRAPS(1, 0)

  sd s8, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
