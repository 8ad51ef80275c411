#include "common/test.h"

// Each group ends by checking the running trap count, then stores a
// register so that any write by a trapping instruction would show.
.macro GROUP_END check, count
  EXPECT_TRAPS(\check, \count)
  vsetvli t1, s11, e8, m8, tu, mu
  vse8.v v8, (s2)
  add s2, s2, t1
.endm

// Reserved encodings of the cross-lane, widening and narrowing
// instructions, each of which must trap as illegal and change nothing
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  li t2, 3
  la a0, source
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  vsetvli t1, s11, e8, m1, tu, mu
  vle8.v v0, (a0)

  // gathers over their sources
  vsetvli t1, s11, e32, m1, tu, mu
  vrgather.vv v8, v8, v16
  vrgather.vv v16, v8, v16
  vrgather.vx v8, v8, t2
  vrgather.vi v12, v12, 1
  vrgatherei16.vv v8, v8, v16
  vsetvli t1, s11, e32, m2, tu, mu
  vrgather.vv v8, v12, v8
  vsetvli t1, s11, e64, m2, tu, mu
  vrgatherei16.vv v8, v12, v9
  vsetvli t1, s11, e8, m8, tu, mu
  vrgatherei16.vv v24, v8, v16
  GROUP_END 1, 8

  // slides up and compress over their sources, and masked into v0
  vsetvli t1, s11, e16, m1, tu, mu
  vslideup.vx v8, v8, t2
  vslide1up.vx v9, v9, t2
  vcompress.vm v8, v8, v16
  vcompress.vm v16, v8, v16
  vslidedown.vi v0, v8, 1, v0.t
  vslide1down.vx v0, v8, t2, v0.t
  vsetvli t1, s11, e16, m4, tu, mu
  vslideup.vi v8, v8, 1
  vsetvli t1, s11, e16, m2, tu, mu
  vcompress.vm v8, v12, v9
  .insn r 0x57, 2, 0x2e, x24, x12, x8
  GROUP_END 2, 17

  // mask prefix operations over their source or v0
  vsetvli t1, s11, e16, m1, tu, mu
  viota.m v8, v8
  viota.m v0, v8, v0.t
  vmsbf.m v8, v8
  vmsif.m v0, v8, v0.t
  vmsof.m v9, v9, v0.t
  vsetvli t1, s11, e16, m2, tu, mu
  viota.m v8, v9
  GROUP_END 3, 23

  // reductions with a misaligned group or a sum past 64 bits
  vsetvli t1, s11, e16, m2, tu, mu
  vredsum.vs v8, v9, v16
  vsetvli t1, s11, e64, m1, tu, mu
  vwredsum.vs v8, v9, v16
  vwredsumu.vs v8, v9, v16
  GROUP_END 4, 26

  // nonzero vstart
  vsetvli t1, s11, e16, m1, tu, mu
  csrwi vstart, 1
  vcpop.m a1, v8
  csrwi vstart, 1
  vfirst.m a1, v8
  csrwi vstart, 2
  vslideup.vi v8, v9, 1
  csrwi vstart, 1
  vrgather.vv v8, v9, v10
  csrwi vstart, 1
  vredsum.vs v8, v9, v10
  csrwi vstart, 1
  vcompress.vm v8, v9, v10
  csrwi vstart, 1
  viota.m v8, v9
  csrwi vstart, 1
  vwadd.vv v8, v10, v12
  GROUP_END 5, 34

  // widening and narrowing over their sources
  vsetvli t1, s11, e8, m1, tu, mu
  vwadd.vv v8, v8, v16
  vwadd.vv v8, v16, v8
  vwadd.wv v8, v8, v8
  vwmacc.vv v8, v8, v12
  vwmaccu.vx v8, t2, v8
  vnsrl.wi v9, v8, 1
  vnclip.wi v9, v8, 1
  vnsra.wv v9, v8, v10
  vsetvli t1, s11, e8, mf2, tu, mu
  vwaddu.vv v8, v8, v9
  vsetvli t1, s11, e16, m1, tu, mu
  vzext.vf2 v8, v8
  vsetvli t1, s11, e32, m4, tu, mu
  vsext.vf4 v8, v8
  vsetvli t1, s11, e8, m1, tu, mu
  vwadd.vv v0, v8, v16, v0.t
  vnsrl.wi v0, v8, 1, v0.t
  GROUP_END 6, 47

  // EEW above 64, EMUL above 8 and EEW below 8
  vsetvli t1, s11, e64, m1, tu, mu
  vwadd.vv v8, v16, v18
  vwmul.vx v8, v16, t2
  vnsrl.wi v8, v16, 1
  vnclipu.wv v8, v16, v10
  vwadd.wv v8, v16, v18
  vsetvli t1, s11, e8, m8, tu, mu
  vwadd.vv v8, v16, v24
  vnsrl.wi v8, v16, 1
  vsetvli t1, s11, e8, m1, tu, mu
  vzext.vf2 v8, v9
  vsetvli t1, s11, e16, m1, tu, mu
  vsext.vf4 v8, v9
  vsetvli t1, s11, e32, m1, tu, mu
  vzext.vf8 v8, v9
  GROUP_END 7, 57

  // memory EEW of 128 bits and above (mew set)
  .word 0x12050407
  .word 0x12050427
  .word 0x17050407
  .word 0x1a05d407
  vsetvli t1, s11, e8, m1, tu, mu
  GROUP_END 8, 61

  // whole-register moves of 3 and 16 registers, misaligned or masked
  .insn r 0x57, 3, 0x4f, x8, x2, x16
  .insn r 0x57, 3, 0x4f, x16, x15, x0
  .insn r 0x57, 3, 0x4f, x8, x1, x17
  .insn r 0x57, 3, 0x4e, x8, x0, x16
  GROUP_END 9, 65
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 29, 3)
