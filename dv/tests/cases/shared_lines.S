#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// Unit-stride loads of 64-bit elements that start 16 bytes into a line, so
// every register ends inside the line that the next register starts in.
// The first register is then masked off, below vstart, the only one inside
// vl, or stopped by a fault or a trim before the line it would share.
TEST_BEGIN
  li s2, RESULTS
  li s11, -1
  csrr s3, vlenb
  slli s6, s3, 2
  srli s3, s3, 3
  la s4, source
  addi s4, s4, 16

  // shared lines at LMUL 2 and 4
  vsetvli t1, s11, e64, m4, tu, mu
  vmv.v.i v8, -1
  vle64.v v8, (s4)
  vse64.v v8, (s2)
  add s2, s2, s6
  vsetvli t1, s11, e64, m2, tu, mu
  vmv.v.i v12, -1
  vle64.v v12, (s4)
  vse64.v v12, (s2)
  add s2, s2, s6

  // first register masked off
  vid.v v4
  vmsgeu.vx v0, v4, s3
  vmv.v.i v8, -1
  vle64.v v8, (s4), v0.t
  vse64.v v8, (s2)
  add s2, s2, s6

  // first register below vstart
  vmv.v.i v8, -1
  csrw vstart, s3
  vle64.v v8, (s4)
  vse64.v v8, (s2)
  add s2, s2, s6

  // vl ends with the first register
  vmv.v.i v8, -1
  vsetvli t1, s3, e64, m2, tu, mu
  vle64.v v8, (s4)
  vsetvli t1, s11, e64, m2, tu, mu
  vse64.v v8, (s2)
  add s2, s2, s6

  // fault at element 2, before or on the shared line
  vmv.v.i v8, -1
  li a1, FAULT_INVALID_PAGE - 16
  vle64.v v8, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 2)
  vse64.v v8, (s2)
  add s2, s2, s6

  // the same as a fault-only-first load, trimmed to two elements
  vmv.v.i v8, -1
  vle64ff.v v8, (a1)
  csrr t2, vl
  li t3, 2
  beq t2, t3, 1f
  TEST_FAIL(4)
1:
  vsetvli t1, s11, e64, m2, tu, mu
  vse64.v v8, (s2)
  add s2, s2, s6

  // fault at element 0
  vmv.v.i v8, -1
  li a1, FAULT_INVALID_PAGE + 16
  vle64.v v8, (a1)
  EXPECT_TRAPS(5, 2)
  EXPECT_VSTART(6, 0)
  vse64.v v8, (s2)
  add s2, s2, s6

  // shared lines still work after the traps
  vsetvli t1, s11, e64, m4, tu, mu
  vmv.v.i v8, -1
  vle64.v v8, (s4)
  vse64.v v8, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(2048, 37, 11)
