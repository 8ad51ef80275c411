#include "common/test.h"
#include "common/arith.h"

.macro PERMUTE sew, eew, lmul
  SOURCES \sew, \lmul
  li s4, 3
  li s5, 1000
  RES_VV vrgather.vv, \eew
  RES_VX vrgather.vx, \eew
  RES_VI vrgather.vi, \eew, 0, 31
  RES_VX vslideup.vx, \eew
  RES_VI vslideup.vi, \eew, 1, 31
  RES_VX vslidedown.vx, \eew
  RES_VI vslidedown.vi, \eew, 0, 5
  li s4, 0x123456789abcdef0
  li s5, -7
  RES_VX vslide1up.vx, \eew
  RES_VX vslide1down.vx, \eew
  vmv.v.v v24, v16
  vcompress.vm v24, v8, v12
  STORE_RESULT \eew
.endm

// The scalar result lands in v24 and, masked, in v25
.macro RED op, eew
  vmv.v.v v24, v16
  \op v24, v8, v12
  \op v25, v8, v13, v0.t
  STORE_RESULT \eew
.endm

.macro REDUCE sew, eew, lmul
  SOURCES \sew, \lmul
  RED vredsum.vs, \eew
  RED vredand.vs, \eew
  RED vredor.vs, \eew
  RED vredxor.vs, \eew
  RED vredminu.vs, \eew
  RED vredmin.vs, \eew
  RED vredmaxu.vs, \eew
  RED vredmax.vs, \eew
.endm

.macro MASK_PREFIX sew, eew, lmul
  SOURCES \sew, \lmul
  vmsbf.m v4, v12
  vmsif.m v5, v12, v0.t
  vmsof.m v6, v13
  vmv.v.v v24, v16
  viota.m v24, v12
  STORE_RESULT \eew
  viota.m v24, v13, v0.t
  STORE_RESULT \eew
  vcpop.m a1, v12
  add s8, s8, a1
  vcpop.m a1, v12, v0.t
  add s8, s8, a1
  vfirst.m a1, v13
  add s8, s8, a1
  vfirst.m a1, v13, v0.t
  add s8, s8, a1
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s8, 0
  la a0, mask_pattern
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)

  PERMUTE e8, 8, m1
  PERMUTE e16, 16, m4
  PERMUTE e32, 32, mf2
  PERMUTE e64, 64, m2
  SOURCES e16, m1
  vrgatherei16.vv v24, v8, v12
  vrgatherei16.vv v24, v8, v12, v0.t
  SOURCES e8, m1
  vrgatherei16.vv v24, v8, v12
  SOURCES e64, m4
  vrgatherei16.vv v24, v8, v14
  REDUCE e8, 8, m1
  REDUCE e16, 16, m8
  REDUCE e32, 32, mf2
  REDUCE e64, 64, m4
  SOURCES e8, m2
  vwredsumu.vs v24, v8, v12
  vwredsum.vs v25, v8, v13, v0.t
  SOURCES e32, m1
  vwredsum.vs v24, v8, v12
  MASK_PREFIX e8, 8, m1
  MASK_PREFIX e32, 32, m4
  MASK_PREFIX e64, 64, m8

  // whole-register moves, which ignore vtype
  vmv1r.v v24, v9
  vmv2r.v v26, v10
  vmv4r.v v28, v12
  vmv8r.v v16, v8
  vsetivli t1, 0, e8, m1, tu, mu
  vmv2r.v v2, v26
  EXPECT_TRAPS(1, 0)

  // forbidden overlaps and encodings
  SOURCES e32, m2
  vslideup.vi v8, v8, 1
  vrgather.vv v8, v12, v8
  vrgather.vv v12, v12, v8
  viota.m v12, v12
  vmsbf.m v12, v12
  vslide1up.vx v9, v9, s4
  .insn r 0x57, 2, 0x2e, x24, x12, x8
  vmv2r.v v25, v8
  EXPECT_TRAPS(2, 8)

  sd s8, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
