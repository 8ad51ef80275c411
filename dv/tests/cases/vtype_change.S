#include "common/test.h"

// vtype changes while older LMUL 8 work is still in flight. Each younger
// instruction reads or writes part of the older group at another SEW and
// LMUL, so its micro-ops must see the older ones' results at their own
// element positions.
// ra and rb are aligned to lmul_b and lie inside the group v8 to v15.
.macro ROUND sew_a, sew_b, lmul_b, ra, rb
  vsetvli t1, t0, \sew_a, m8, tu, mu
  vadd.vv v8, v16, v24
  vxor.vx v16, v8, s4
  vsetvli t1, t0, \sew_b, \lmul_b, tu, mu
  vadd.vi v\ra, v\ra, 3
  vsub.vv v\rb, v\ra, v8
  vmv.x.s a1, v15
  add s8, s8, a1
  // e64 at mf2 is reserved, so there vill is set and the shift traps
  vsetivli t1, 5, \sew_a, mf2, ta, mu
  vsll.vi v8, v8, 1, v0.t
  vsetvli t1, t0, \sew_a, m8, tu, mu
  vsra.vx v16, v8, s5
  vse8.v v16, (s2)
  add s2, s2, 64
.endm

TEST_BEGIN
  la a0, source
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v0, (a0)
  vle8.v v8, (a0)
  addi a0, a0, 64
  vle8.v v16, (a0)
  vle8.v v24, (a0)
  li s2, DATA_BASE + 0x100000
  li s4, 0x5a5a5a5a5a5a5a5a
  li s5, 3
  li s8, 0

  ROUND e64, e8, m1, 9, 15
  ROUND e8, e64, m2, 14, 10
  ROUND e16, e32, m4, 12, 8
  ROUND e32, e16, mf2, 11, 13
  ROUND e64, e64, m1, 15, 9
  ROUND e8, e8, m8, 8, 8

  // vl below VLMAX for the LMUL 8 producer, full VLMAX for the reader
  li t2, 37
  vsetvli t1, t2, e16, m8, tu, mu
  vadd.vv v8, v8, v16
  vsetvli t1, t0, e64, m8, ta, ma
  vadd.vv v24, v8, v8
  vsetivli t1, 0, e8, m8, tu, mu
  vadd.vv v8, v24, v24
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v24, (s2)
  sd s8, 8(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1100, 37, 5)
