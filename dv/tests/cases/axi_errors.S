#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Loads and stores over many lines, each loaded value stored again, so that
// zeroed read data and refused writes reach memory where they can be compared.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  la a0, source
  li a1, AREA
  li s3, 24
1:
  vsetvli t1, s11, e64, m8, tu, mu
  vle64.v v8, (a0)
  vse64.v v8, (a1)
  vle64.v v16, (a1)
  vadd.vi v16, v16, 1
  vse64.v v16, (s2)
  vsetvli t1, s11, e8, m2, tu, mu
  vle8.v v24, (s2)
  vse8.v v24, (a1)
  addi a1, a1, 1024
  addi s2, s2, 1024
  addi s3, s3, -1
  bnez s3, 1b
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 11)
