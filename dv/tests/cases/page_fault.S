#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

TEST_BEGIN
  li s2, RESULTS
  li s11, -1
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // fill the pages before the fault pages
  vsetvli t1, s11, e64, m8, tu, mu
  la a0, source
  vle64.v v16, (a0)
  li a1, NORMAL_PAGE
  li t2, PAGE_SIZE
  li t3, 0
1:
  add a2, a1, t3
  vse64.v v16, (a2)
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  add t3, t3, t1
  blt t3, t2, 1b

  // load running into the invalid page at element 5
  vsetvli t1, s11, e32, m2, tu, mu
  vmv.v.i v8, -3
  li a1, FAULT_INVALID_PAGE - 20
  vle32.v v8, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 5)
  vse32.v v8, (s2)
  addi s2, s2, 256

  // masked-off elements never fault
  vmv.v.i v8, -3
  li t3, 5
  vsetvli t1, t3, e32, m2, tu, mu
  vle32.v v8, (a1)
  vsetvli t1, s11, e32, m2, tu, mu
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li t3, 1
  vsetvli t1, t3, e8, m1, tu, mu
  li t3, 0x1f
  vmv.v.x v0, t3
  vsetvli t1, s11, e32, m2, tu, mu
  vle32.v v8, (a1), v0.t
  EXPECT_TRAPS(4, 1)
  vse32.v v8, (s2)
  addi s2, s2, 256

  // store running into the page with A clear at element 4
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v12, 7
  li a1, FAULT_NOA_PAGE - 16
  vse32.v v12, (a1)
  EXPECT_TRAPS(5, 2)
  EXPECT_CAUSE(6, CAUSE_STORE_PAGE)
  EXPECT_VSTART(7, 4)
  vle32.v v14, (a1)
  EXPECT_TRAPS(8, 3)
  EXPECT_VSTART(9, 4)
  vse32.v v14, (s2)
  addi s2, s2, 256

  // loads and stores on the read-only page
  li a1, FAULT_RO_PAGE
  vle32.v v12, (a1)
  vse32.v v12, (s2)
  addi s2, s2, 256
  vse32.v v12, (a1)
  EXPECT_TRAPS(10, 4)
  EXPECT_CAUSE(11, CAUSE_STORE_PAGE)
  EXPECT_VSTART(12, 0)

  // a load started at a nonzero vstart
  vsetvli t1, s11, e16, m4, tu, mu
  vmv.v.i v16, -1
  la a0, source
  csrwi vstart, 9
  vle16.v v16, (a0)
  vse16.v v16, (s2)
  addi s2, s2, 1024
  csrwi vstart, 3
  vse16.v v16, (s2), v0.t
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
