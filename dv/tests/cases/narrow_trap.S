#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

.macro STORE_GROUP reg
  vsetvli t1, s11, e8, m8, tu, mu
  vse8.v \reg, (s2)
  add s2, s2, t1
.endm

TEST_BEGIN
  li s2, RESULTS
  li s11, -1
  li s4, 0x0123456789abcdef
  csrr s5, vlenb
  la a0, source
  vsetvli t1, s11, e8, m1, tu, mu
  la a1, mask_pattern
  vle8.v v0, (a1)
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  vle8.v v24, (a0)

  // fill the page before the A-clear page
  li a1, NORMAL_PAGE
  li t2, PAGE_SIZE
  li t3, 0
1:
  add a2, a1, t3
  vse8.v v8, (a2)
  add t3, t3, t1
  blt t3, t2, 1b

  // LOAD FAULT BEHIND NARROWING GROUPS
  // The narrowings read v16 to v23, which the faulting load then writes.
  // The fault falls in the fourth register of the load group.
  li a2, FAULT_NOA_PAGE
  slli t3, s5, 1
  add t3, t3, s5
  addi t3, t3, 5
  sub a2, a2, t3
  vsetvli t1, s11, e8, m4, tu, mu
  vnclip.wi v24, v16, 3
  vnsrl.wv v28, v16, v24, v0.t
  vsetvli t1, s11, e16, m4, tu, mu
  vnclipu.wx v4, v16, s4, v0.t
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a2)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)

  // the partly loaded group feeds the next narrowing
  vsetvli t1, s11, e8, m4, tu, mu
  vnsra.wi v12, v16, 2
  vnclip.wv v16, v16, v12
  STORE_GROUP v16
  STORE_GROUP v24
  STORE_GROUP v0

  // MASKED LOAD FAULT
  vsetvli t1, s11, e16, m8, tu, mu
  vle8.v v16, (a0)
  vsetvli t1, s11, e16, m2, tu, mu
  vnclip.wi v2, v16, 1
  vsetvli t1, s11, e16, m8, tu, mu
  li a2, FAULT_NOA_PAGE - 64
  vle16.v v16, (a2), v0.t
  EXPECT_TRAPS(3, 2)
  STORE_GROUP v0
  STORE_GROUP v16

  // STORE FAULT OF A NARROW RESULT
  // Elements before the A-clear page are stored, none after.
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a0)
  vsetvli t1, s11, e8, m4, tu, mu
  vnclipu.wv v8, v16, v24
  vnsrl.wi v12, v16, 4
  vsetvli t1, s11, e8, m8, tu, mu
  li a2, FAULT_NOA_PAGE
  sub a2, a2, s5
  addi a2, a2, -3
  vse8.v v8, (a2)
  EXPECT_TRAPS(4, 3)
  EXPECT_CAUSE(5, CAUSE_STORE_PAGE)
  li a1, NORMAL_PAGE
  vle8.v v16, (a1)
  STORE_GROUP v16

  // ILLEGAL NARROWING IN A STREAM OF NARROWINGS
  vsetvli t1, s11, e16, m4, tu, mu
  vnclip.wi v4, v8, 1
  vnsra.wv v24, v8, v4
  vnclipu.wi v12, v8, 2
  vnsrl.wx v28, v16, s4
  vnclip.wv v24, v16, v28
  EXPECT_TRAPS(6, 4)
  STORE_GROUP v0
  STORE_GROUP v24

  // a second pass of all of it under the load fault, for a reset in
  // mid-traffic to land on
  li t4, 4
2:
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a0)
  vsetvli t1, s11, e8, m4, tu, mu
  vnclip.wi v24, v16, 3
  vnsrl.wv v28, v16, v24, v0.t
  vsetvli t1, s11, e8, m8, tu, mu
  li a2, FAULT_NOA_PAGE
  sub a2, a2, s5
  addi a2, a2, -7
  vle8.v v16, (a2)
  vsetvli t1, s11, e8, m4, tu, mu
  vnsra.wi v12, v16, 2
  STORE_GROUP v8
  addi t4, t4, -1
  bnez t4, 2b
  EXPECT_TRAPS(7, 8)

  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 89, 13)
source:
  PATTERN_BYTES(2048, 29, 3)
