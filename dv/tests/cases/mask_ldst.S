#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

// Mask loads and stores move ceil(vl / 8) bytes whatever SEW and LMUL are.
.macro MASKS sew, lmul, count
  li t2, \count
  vsetvli t1, t2, \sew, \lmul, tu, mu
  vlm.v v4, (a0)
  vsm.v v4, (s2)
  addi s2, s2, 64
  vsetvli t1, s11, e8, m1, tu, mu
  vse8.v v4, (s2)
  addi s2, s2, 256
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  la a0, source
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v4, -1

  MASKS e8, m1, 1
  MASKS e8, m8, 9
  MASKS e16, m4, 17
  MASKS e32, m1, 7
  MASKS e64, m8, 63
  MASKS e8, m8, 0
  MASKS e8, mf8, 3

  vsetvli t1, s11, e8, m8, tu, mu
  vlm.v v0, (a0)
  vsetvli t1, s11, e32, m8, tu, mu
  vle32.v v8, (a0), v0.t
  vse32.v v8, (s2)
  li t2, 1024
  add s2, s2, t2

  // nonzero vstart in bytes
  vsetvli t1, s11, e8, m8, tu, mu
  li t2, 2
  csrw vstart, t2
  vlm.v v5, (a0)
  li t2, 1
  csrw vstart, t2
  vsm.v v5, (s2)
  addi s2, s2, 256

  // fill the page before the fault page, then fault at byte 2
  vle8.v v24, (a0)
  li a1, NORMAL_PAGE
  li t3, 0
  li t4, PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add t3, t3, t1
  blt t3, t4, 1b
  li a1, FAULT_NOA_PAGE - 2
  vlm.v v5, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_VSTART(2, 2)
  vsm.v v5, (a1)
  EXPECT_TRAPS(3, 2)
  EXPECT_CAUSE(4, CAUSE_STORE_PAGE)
  vsetvli t1, s11, e8, m1, tu, mu
  vse8.v v5, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 11)
