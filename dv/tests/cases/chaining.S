#include "common/test.h"

// The hint slti x0, x0, N opens measured region N in kok_sim, and N = 0
// closes it. The harness waits for the unit to go idle at every mark.
#define MARK(n) slti x0, x0, n

TEST_BEGIN
  li t0, -1
  vsetvli t1, t0, e64, m8, ta, ma
  la a0, source_a
  vle64.v v8, (a0)
  la a0, source_b
  vle64.v v24, (a0)

  // one LMUL=8 vadd alone
  MARK(3)
  vadd.vv v16, v8, v24

  // two independent ones
  MARK(2)
  vadd.vv v16, v8, v24
  vadd.vv v0, v24, v24

  // two dependent ones, the second reading every group of the first
  MARK(1)
  vadd.vv v16, v8, v24
  vadd.vv v0, v16, v8
  MARK(0)

  li s2, DATA_BASE + 0x100000
  vse64.v v0, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source_a:
  PATTERN_BYTES(1024, 37, 11)
source_b:
  PATTERN_BYTES(1024, 101, 200)
