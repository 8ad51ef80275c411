#include "common/test.h"
#include "common/arith.h"

// Results are 2*SEW wide in v24 and v25
.macro WIDEN sew, wide, lmul
  SOURCES \sew, \lmul
  RES_VV vwaddu.vv, \wide
  RES_VX vwaddu.vx, \wide
  RES_VV vwadd.vv, \wide
  RES_VX vwadd.vx, \wide
  RES_VV vwsubu.vv, \wide
  RES_VX vwsubu.vx, \wide
  RES_VV vwsub.vv, \wide
  RES_VX vwsub.vx, \wide
  RES_VV vwaddu.wv, \wide
  RES_VX vwaddu.wx, \wide
  RES_VV vwadd.wv, \wide
  RES_VX vwadd.wx, \wide
  RES_VV vwsubu.wv, \wide
  RES_VX vwsubu.wx, \wide
  RES_VV vwsub.wv, \wide
  RES_VX vwsub.wx, \wide
  RES_VV vwmulu.vv, \wide
  RES_VX vwmulu.vx, \wide
  RES_VV vwmul.vv, \wide
  RES_VX vwmul.vx, \wide
  RES_VV vwmulsu.vv, \wide
  RES_VX vwmulsu.vx, \wide
  RES_MVV vwmaccu.vv, \wide
  RES_MVX vwmaccu.vx, \wide
  RES_MVV vwmacc.vv, \wide
  RES_MVX vwmacc.vx, \wide
  RES_MVV vwmaccsu.vv, \wide
  RES_MVX vwmaccsu.vx, \wide
  RES_MVX vwmaccus.vx, \wide
.endm

.macro NARROW sew, eew, lmul
  SOURCES \sew, \lmul
  RES_VV vnsrl.wv, \eew
  RES_VX vnsrl.wx, \eew
  RES_VI vnsrl.wi, \eew, 0, 31
  RES_VV vnsra.wv, \eew
  RES_VX vnsra.wx, \eew
  RES_VI vnsra.wi, \eew, 1, 17
.endm

.macro EXTEND sew, eew, lmul
  SOURCES \sew, \lmul
  RES_V vzext.vf2, \eew
  RES_V vsext.vf2, \eew
.endm

.macro EXTEND4 sew, eew, lmul
  EXTEND \sew, \eew, \lmul
  RES_V vzext.vf4, \eew
  RES_V vsext.vf4, \eew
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

  WIDEN e8, 16, m1
  WIDEN e16, 32, mf2
  WIDEN e32, 64, m1
  WIDEN e8, 16, mf8
  NARROW e8, 8, m1
  NARROW e16, 16, mf4
  NARROW e32, 32, m1
  EXTEND e16, 16, m1
  EXTEND4 e32, 32, m1
  EXTEND4 e64, 64, m1
  SOURCES e64, m1
  RES_V vzext.vf8, 64
  RES_V vsext.vf8, 64
  SOURCES e16, mf2
  RES_V vzext.vf2, 16
  RES_V vsext.vf2, 16

  // The other LMUL up to the widest legal group
  WIDEN e8, 16, m2
  WIDEN e16, 32, m4
  WIDEN e32, 64, mf2
  WIDEN e16, 32, mf4
  NARROW e8, 8, m2
  NARROW e16, 16, m4
  NARROW e32, 32, mf2
  NARROW e8, 8, mf8
  EXTEND e16, 16, m4
  EXTEND4 e32, 32, m8
  EXTEND e64, 64, m2
  SOURCES e64, m8
  RES_V vzext.vf8, 64
  RES_V vsext.vf8, 64

  // Overlaps that RVV allows: the wide destination over the highest part
  // of a source at LMUL 2, a narrow destination over the lowest part of the
  // wide source, and an extension into the highest part
  SOURCES e8, m2
  vwadd.vv v8, v10, v14
  vwmul.vx v16, v18, s4
  vnsrl.wi v12, v12, 3
  vsetvli t1, t0, e64, m8, tu, mu
  vzext.vf4 v0, v6
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)
  EXPECT_TRAPS(1, 0)

  // Overlaps that RVV forbids
  SOURCES e8, m2
  vwadd.vv v8, v8, v14
  vwadd.wv v8, v8, v8
  vnsrl.wi v13, v12, 3
  vsetvli t1, t0, e8, mf2, tu, mu
  vwaddu.vv v8, v8, v9
  vsetvli t1, t0, e16, m1, tu, mu
  vzext.vf2 v8, v8
  EXPECT_TRAPS(2, 5)

  // Illegal widths: SEW 64 widening, LMUL 8 widening, vf8 below SEW 64
  SOURCES e64, m1
  vwadd.vv v24, v8, v12
  vnsrl.wi v24, v8, 1
  SOURCES e8, m8
  vwadd.vv v0, v8, v16
  SOURCES e32, m1
  vzext.vf8 v24, v8
  EXPECT_TRAPS(3, 9)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
