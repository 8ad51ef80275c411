#include "common/test.h"

#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

.macro STORE_ALL
  vsetvli t1, s11, e8, m8, tu, mu
  vse8.v v0, (s2)
  add s2, s2, t1
  vse8.v v8, (s2)
  add s2, s2, t1
  vse8.v v16, (s2)
  add s2, s2, t1
  vse8.v v24, (s2)
  add s2, s2, t1
.endm

// Dependent LMUL=8 adds and multiplies, each reading the one before
.macro CHAIN count
  vsetvli t1, s11, e64, m8, tu, mu
  .rept \count
  vadd.vv v8, v8, v16
  vmul.vv v16, v8, v24
  vsub.vx v24, v16, s4
  .endr
.endm

// Cross-lane work back to back, each reading the one before
.macro CROSS count
  vsetvli t1, s11, e32, m4, tu, mu
  .rept \count
  vrgather.vv v4, v8, v12
  vslideup.vx v12, v4, s5
  vslidedown.vi v20, v12, 3
  vredsum.vs v28, v20, v4
  vcompress.vm v24, v20, v0
  vslide1down.vx v8, v24, s4
  vmv.x.s t3, v28
  .endr
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s11, -1
  li s4, 0x0123456789abcdef
  li s5, 5
  la a0, source
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  add a1, a0, t1
  vle8.v v24, (a1)
  vsetvli t1, s11, e8, m1, tu, mu
  la a1, mask_pattern
  vle8.v v0, (a1)

  // fill the page before the A-clear page
  vsetvli t1, s11, e8, m8, tu, mu
  li a1, NORMAL_PAGE
  li t2, PAGE_SIZE
  li t3, 0
1:
  add a2, a1, t3
  vse8.v v8, (a2)
  add t3, t3, t1
  blt t3, t2, 1b

  // FULL QUEUES
  CHAIN 8
  CROSS 4
  STORE_ALL
  CHAIN 3
  CROSS 3
  CHAIN 3
  STORE_ALL
  EXPECT_TRAPS(1, 0)

  // TRAPS RIGHT AFTER BURSTS
  // an illegal instruction behind a cross-lane burst
  CROSS 4
  vsetvli t1, s11, e8, m2, tu, mu
  vadd.vv v1, v2, v4
  vadd.vv v2, v2, v4
  STORE_ALL

  // an illegal instruction behind a dependent chain
  CHAIN 6
  vsetvli t1, s11, e8, m4, tu, mu
  vrgather.vv v4, v4, v8
  vrgather.vv v4, v12, v8
  STORE_ALL

  // a load page fault behind both, whose group the burst reads
  CROSS 3
  CHAIN 3
  vsetvli t1, s11, e8, m8, tu, mu
  li a2, FAULT_NOA_PAGE - 40
  vle8.v v16, (a2)
  vadd.vv v8, v16, v24
  STORE_ALL

  // a store page fault behind a burst
  CROSS 3
  vsetvli t1, s11, e32, m4, tu, mu
  li a2, FAULT_NOA_PAGE - 12
  vse32.v v24, (a2)
  vadd.vv v4, v24, v20
  STORE_ALL
  EXPECT_TRAPS(2, 4)

  // TRAPS WITH LOADS RIGHT BEHIND
  // The harness offers the next instructions while a trap is owed, so these
  // loads are often accepted, renamed and squashed.
  CHAIN 2
  vsetvli t1, s11, e8, m8, tu, mu
  li a2, FAULT_NOA_PAGE - 40
  vle8.v v16, (a2)
  vle8.v v8, (a0)
  vle8.v v24, (a0), v0.t
  CROSS 2
  vsetvli t1, s11, e16, m2, tu, mu
  vadd.vv v3, v4, v6
  vle16.v v2, (a0)
  li t2, 6
  vlse16.v v4, (a0), t2
  CHAIN 2
  vsetvli t1, s11, e32, m4, tu, mu
  li a2, FAULT_NOA_PAGE - 8
  vse32.v v4, (a2)
  vle32.v v4, (a0)
  vle32.v v8, (a0)
  STORE_ALL
  EXPECT_TRAPS(4, 7)

  // a long stream of all of it, for a reset in mid-traffic
  li t4, 3
2:
  CHAIN 3
  CROSS 2
  vsetvli t1, s11, e8, m8, tu, mu
  li a2, FAULT_NOA_PAGE - 72
  vle8.v v16, (a2)
  vse8.v v8, (s2)
  addi t4, t4, -1
  bnez t4, 2b
  EXPECT_TRAPS(3, 10)
  STORE_ALL
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 89, 13)
source:
  PATTERN_BYTES(2048, 29, 3)
