#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// Unit-stride loads at LMUL 8 that start 24 and 40 bytes into a line, so
// every register shares a line with the next. The loop is a measured
// region, so no random gap is left between its dispatches and the claims of
// shared lines fall on nearly the same cycles at every seed.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  la s4, source
  addi s4, s4, 24
  addi s6, s4, 16
  li s5, 12
  vsetvli t1, s11, e64, m8, tu, mu
  vle64.v v8, (s4)
  slti x0, x0, 1

1:
  vle64.v v8, (s4)
  vle64.v v16, (s6)
  vle16.v v24, (s4)
  addi s5, s5, -1
  bnez s5, 1b

  slti x0, x0, 0
  vse64.v v24, (s2)
  vse64.v v8, (s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1088, 53, 7)
