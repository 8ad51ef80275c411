#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define PAGES (0x80100000)  // 4K pages, more than the micro-TLB holds

// Loads and stores that each start on a new 4K page, so a translation is
// requested for nearly every instruction.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  li s3, PAGES
  li s4, 96
  li t4, PAGE_SIZE
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v4, 0

1:
  vle8.v v8, (s3)
  vadd.vv v4, v4, v8
  vadd.vi v12, v4, 1
  add t2, s3, t4
  vse8.v v12, (t2)
  add s3, s3, t4
  addi s4, s4, -1
  bnez s4, 1b

  vse8.v v4, (s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS
