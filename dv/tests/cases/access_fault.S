#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// Pages that translate to a physical hole give access faults
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v12, 5

  li a1, ACCESS_FAULT_PAGE
  vle32.v v12, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_ACCESS)
  EXPECT_VSTART(3, 0)
  vse32.v v12, (a1)
  EXPECT_TRAPS(4, 2)
  EXPECT_CAUSE(5, CAUSE_STORE_ACCESS)

  // fault at a later element
  li a1, ACCESS_FAULT_PAGE - 8
  vle32.v v12, (a1)
  EXPECT_TRAPS(6, 3)
  EXPECT_VSTART(7, 2)
  vse32.v v12, (s2)
  vse32.v v12, (a1)
  EXPECT_TRAPS(8, 4)
  EXPECT_VSTART(9, 2)
  li t2, 2
  vsetvli t1, t2, e32, m1, tu, mu
  vle32.v v13, (a1)
  addi s2, s2, 64
  vse32.v v13, (s2)
  TEST_PASS
