#include "common/test.h"

// LMUL 8 work in flight ahead of each narrowing, so a trap meets a busy unit
.macro BUSY
  vsetvli t1, t0, e64, m8, tu, mu
  vadd.vv v16, v16, v24
  vadd.vv v16, v16, v16
.endm

.macro STORE lmul, reg
  vsetvli t1, t0, e8, \lmul, tu, mu
  vse8.v \reg, (s2)
  add s2, s2, s6
.endm

.macro RELOAD
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a2)
  vle8.v v24, (a0)
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a1)
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s4, 0x0123456789abcdef
  li t0, -1
  la a0, source
  la a1, mask_pattern
  la a2, source + 1024
  vsetvli t1, t0, e8, m8, tu, mu
  slli s6, t1, 0
  RELOAD

  // LEGAL OVERLAP
  // destination over the lowest register of the wide source
  BUSY
  vsetvli t1, t0, e16, m1, tu, mu
  vnsrl.wi v8, v8, 3
  vnclip.wv v10, v10, v12, v0.t
  vnsra.wx v12, v12, s4, v0.t
  STORE m8, v8
  RELOAD
  BUSY
  vsetvli t1, t0, e8, m2, tu, mu
  vnclipu.wi v8, v8, 1
  vnsrl.wv v12, v12, v20, v0.t
  STORE m8, v8
  RELOAD
  BUSY
  vsetvli t1, t0, e16, m4, tu, mu
  vnclip.wx v8, v8, s4
  STORE m8, v8
  RELOAD
  BUSY
  vsetvli t1, t0, e32, mf2, tu, mu
  vnsra.wi v9, v9, 7, v0.t
  vsetvli t1, t0, e8, mf8, tu, mu
  vnclipu.wx v11, v11, s4
  STORE m8, v8
  RELOAD

  // destination equal to the narrow source, and sources that overlap
  vsetvli t1, t0, e16, m2, tu, mu
  vnclipu.wv v12, v8, v12
  vnsrl.wv v20, v8, v10, v0.t
  vnsra.wv v2, v8, v8
  STORE m8, v8
  STORE m8, v16

  // unmasked into v0, and a masked one whose wide source holds v0
  vsetvli t1, t0, e8, m1, tu, mu
  vnsrl.wi v24, v0, 1, v0.t
  vnsrl.wi v0, v8, 2
  STORE m8, v0
  STORE m8, v24
  RELOAD
  EXPECT_TRAPS(1, 0)

  // RESERVED OVERLAP AND GROUPS
  // destination over a higher part of the wide source, each followed by
  // a dependent narrowing of the same registers
  BUSY
  vsetvli t1, t0, e16, m1, tu, mu
  vnsrl.wi v9, v8, 3
  vnsrl.wi v9, v10, 3
  BUSY
  vsetvli t1, t0, e8, m2, tu, mu
  vnclip.wi v10, v8, 1, v0.t
  vnclip.wi v10, v12, 1, v0.t
  BUSY
  vsetvli t1, t0, e16, m4, tu, mu
  vnclipu.wv v12, v8, v12
  vnclipu.wv v12, v16, v12
  vsetvli t1, t0, e32, m4, tu, mu
  vnsra.wx v12, v8, s4
  vnsra.wx v4, v8, s4
  STORE m8, v0
  STORE m8, v8
  EXPECT_TRAPS(2, 4)

  // masked into v0, misaligned groups, SEW 64 and LMUL 8
  BUSY
  vsetvli t1, t0, e8, m1, tu, mu
  vnsrl.wi v0, v8, 1, v0.t
  vnsrl.wi v4, v9, 1
  vsetvli t1, t0, e8, m2, tu, mu
  vnsra.wi v5, v8, 1
  vnclip.wv v4, v8, v13
  vsetvli t1, t0, e64, m1, tu, mu
  vnsrl.wi v4, v8, 1
  vsetvli t1, t0, e8, m8, tu, mu
  vnclipu.wi v16, v0, 1
  vsetvli t1, t0, e8, m1, tu, mu
  vnsrl.wi v1, v8, 1
  STORE m8, v0
  EXPECT_TRAPS(3, 10)

  li t2, 1
  sd t2, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 89, 13)
source:
  PATTERN_BYTES(2048, 29, 3)
