#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// Every implemented arithmetic form, unmasked and masked, into v24
.macro OPS_VV op, store
  vmv.v.v v24, v16
  \op v24, v8, v12
  \store v24, (s2)
  add s2, s2, s6
  \op v24, v8, v12, v0.t
  \store v24, (s2)
  add s2, s2, s6
.endm

.macro OPS_VX op, store
  vmv.v.v v24, v16
  \op v24, v8, s4
  \store v24, (s2)
  add s2, s2, s6
  \op v24, v8, s5, v0.t
  \store v24, (s2)
  add s2, s2, s6
.endm

.macro OPS_VI op, imm_a, imm_b, store
  vmv.v.v v24, v16
  \op v24, v8, \imm_a
  \store v24, (s2)
  add s2, s2, s6
  \op v24, v8, \imm_b, v0.t
  \store v24, (s2)
  add s2, s2, s6
.endm

// One SEW at LMUL 2, with vl one short of VLMAX to leave a tail
.macro ALL_OPS sew, lmul, tail, mask, store
  li t0, -1
  vsetvli t1, t0, e8, m2, tu, mu
  la a0, source_a
  vle8.v v8, (a0)
  la a0, source_b
  vle8.v v12, (a0)
  la a0, source_c
  vle8.v v16, (a0)
  slli s6, t1, 0
  vsetvli t1, t0, \sew, \lmul, \tail, \mask
  addi t1, t1, -1
  vsetvli t1, t1, \sew, \lmul, \tail, \mask

  OPS_VV vadd.vv, \store
  OPS_VX vadd.vx, \store
  OPS_VI vadd.vi, -16, 15, \store
  OPS_VV vsub.vv, \store
  OPS_VX vsub.vx, \store
  OPS_VX vrsub.vx, \store
  OPS_VI vrsub.vi, 0, -1, \store
  OPS_VV vand.vv, \store
  OPS_VX vand.vx, \store
  OPS_VI vand.vi, -8, 7, \store
  OPS_VV vor.vv, \store
  OPS_VX vor.vx, \store
  OPS_VI vor.vi, 1, -16, \store
  OPS_VV vxor.vv, \store
  OPS_VX vxor.vx, \store
  OPS_VI vxor.vi, -1, 9, \store
  OPS_VV vsll.vv, \store
  OPS_VX vsll.vx, \store
  OPS_VI vsll.vi, 0, 31, \store
  OPS_VV vsrl.vv, \store
  OPS_VX vsrl.vx, \store
  OPS_VI vsrl.vi, 7, 17, \store
  OPS_VV vsra.vv, \store
  OPS_VX vsra.vx, \store
  OPS_VI vsra.vi, 3, 30, \store
  OPS_VV vminu.vv, \store
  OPS_VX vminu.vx, \store
  OPS_VV vmin.vv, \store
  OPS_VX vmin.vx, \store
  OPS_VV vmaxu.vv, \store
  OPS_VX vmaxu.vx, \store
  OPS_VV vmax.vv, \store
  OPS_VX vmax.vx, \store

  // merge and move
  vmv.v.v v24, v16
  vmerge.vvm v24, v8, v12, v0
  \store v24, (s2)
  add s2, s2, s6
  vmerge.vxm v24, v8, s4, v0
  \store v24, (s2)
  add s2, s2, s6
  vmerge.vim v24, v8, -5, v0
  \store v24, (s2)
  add s2, s2, s6
  vmv.v.v v24, v12
  \store v24, (s2)
  add s2, s2, s6
  vmv.v.x v24, s5
  \store v24, (s2)
  add s2, s2, s6
  vmv.v.i v24, -11
  \store v24, (s2)
  add s2, s2, s6
.endm

TEST_BEGIN
  li s2, RESULTS
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  la t2, mask_pattern
  vle8.v v0, (t2)
  li s4, 0x8000000180000003
  li s5, -0x123456789ab

  ALL_OPS e8, m2, tu, mu, vse8.v
  ALL_OPS e16, m2, ta, mu, vse16.v
  ALL_OPS e32, m2, tu, ma, vse32.v
  ALL_OPS e64, m2, ta, ma, vse64.v
  li s4, 0x7f
  li s5, 65
  ALL_OPS e8, m2, tu, mu, vse8.v
  ALL_OPS e16, m2, tu, mu, vse16.v
  li s4, 0x7fffffff
  li s5, 63
  ALL_OPS e32, m2, tu, mu, vse32.v
  ALL_OPS e64, m2, tu, mu, vse64.v
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 29, 77)
source_a:
  PATTERN_BYTES(512, 37, 11)
source_b:
  PATTERN_BYTES(512, 53, 200)
source_c:
  PATTERN_BYTES(512, 17, 3)
