#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

.macro STORE_GROUP reg
  vsetvli t1, s11, e8, m8, tu, mu
  vse8.v \reg, (s2)
  add s2, s2, t1
.endm

// Unit-stride loads of every EEW at LMUL 8 from base a0 + offset, each
// read at once by an add
.macro UNIT offset
  addi a2, a0, \offset
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a2)
  vadd.vv v24, v8, v16
  vsetvli t1, s11, e16, m8, tu, mu
  vle16.v v16, (a2)
  vadd.vv v24, v24, v16
  vsetvli t1, s11, e32, m8, tu, mu
  vle32.v v8, (a2), v0.t
  vadd.vv v24, v24, v8
  vsetvli t1, s11, e64, m8, tu, mu
  vle64.v v16, (a2)
  vadd.vv v24, v24, v16
  STORE_GROUP v24
.endm

TEST_BEGIN
  li s2, RESULTS
  li s11, -1
  csrr s5, vlenb
  la a0, source
  vsetvli t1, s11, e8, m1, tu, mu
  la a1, mask_pattern
  vle8.v v0, (a1)

  // UNIT STRIDE
  // Aligned, then off the line so that every register shares a line with
  // the next
  UNIT 0
  UNIT 32
  UNIT 40
  UNIT 56

  // write after read and write after write on one group: the older add
  // must read the old v8, and v8 must end with the last load
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  addi a2, a0, 96
  vadd.vv v16, v8, v8
  vle8.v v8, (a2)
  addi a2, a0, 17
  vle8.v v8, (a2)
  vsetvli t1, s11, e16, m8, tu, mu
  vle16.v v8, (a0), v0.t
  STORE_GROUP v8
  STORE_GROUP v16

  // LMUL 4 and 2 groups back to back, so that micro-ops of several loads
  // are in flight together
  vsetvli t1, s11, e32, m4, tu, mu
  vle32.v v4, (a0)
  addi a2, a0, 64
  vle32.v v12, (a2)
  addi a2, a0, 132
  vle32.v v20, (a2), v0.t
  vsetvli t1, s11, e64, m2, tu, mu
  addi a2, a0, 200
  vle64.v v28, (a2)
  vadd.vv v30, v28, v4
  STORE_GROUP v0
  STORE_GROUP v8
  STORE_GROUP v16
  STORE_GROUP v24

  // STRIDED
  // strides below a line, of one line, across lines and negative
  vsetvli t1, s11, e16, m8, tu, mu
  li t2, 6
  vlse16.v v8, (a0), t2
  li t2, 64
  vlse16.v v16, (a0), t2, v0.t
  vsetvli t1, s11, e64, m8, tu, mu
  li t2, 72
  vlse64.v v24, (a0), t2
  li t2, -24
  li t3, 3504
  add a2, a0, t3
  vlse64.v v8, (a2), t2
  vadd.vv v16, v16, v8
  STORE_GROUP v8
  STORE_GROUP v16
  STORE_GROUP v24

  // a store and a load of the same bytes, in flight together
  vsetvli t1, s11, e32, m8, tu, mu
  vadd.vi v24, v24, 7
  li a3, RESULTS + 0x40000
  vse32.v v24, (a3)
  vle32.v v8, (a3)
  addi a3, a3, 36
  vle32.v v16, (a3)
  STORE_GROUP v8
  STORE_GROUP v16
  EXPECT_TRAPS(1, 0)

  // SHARED LINES
  // From a base 16 bytes into a line, the first two registers of a group
  // share a line on both builds. Each case leaves the first register
  // without a request of its own: every element masked off, below vstart,
  // or past vl so the second register has none.
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a0)
  addi a2, a0, 16
  srli t5, s5, 3
  vsetvli t1, s11, e64, m2, tu, mu
  vid.v v2
  addi t3, t5, -1
  vmsgtu.vx v0, v2, t3
  vle64.v v8, (a2), v0.t
  vadd.vv v12, v8, v8
  csrw vstart, t5
  vle64.v v10, (a2)
  vadd.vv v14, v10, v8
  vsetvli t1, t5, e64, m2, tu, mu
  vle64.v v16, (a2)
  vsetvli t1, s11, e64, m2, tu, mu
  vadd.vv v18, v16, v10
  vsetvli t1, s11, e8, m1, tu, mu
  la a1, mask_pattern
  vle8.v v0, (a1)
  STORE_GROUP v8
  STORE_GROUP v16
  EXPECT_TRAPS(6, 0)

  // PAGE FAULT IN THE MIDDLE OF AN LMUL=8 GROUP
  // fill the page before the A-clear page
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  li a1, NORMAL_PAGE
  li t2, PAGE_SIZE
  li t3, 0
1:
  add a2, a1, t3
  vse8.v v8, (a2)
  add t3, t3, t1
  blt t3, t2, 1b

  // the fault falls in the fifth register, and earlier registers are kept
  li a2, FAULT_NOA_PAGE
  slli t3, s5, 2
  addi t3, t3, 9
  sub a2, a2, t3
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a2)
  EXPECT_TRAPS(2, 1)
  EXPECT_CAUSE(3, CAUSE_LOAD_PAGE)
  vadd.vv v24, v16, v8
  STORE_GROUP v16
  STORE_GROUP v24

  // a masked load that faults in its third register, and the same as a
  // fault-only-first load that trims vl
  li a2, FAULT_NOA_PAGE
  slli t3, s5, 1
  addi t3, t3, 8
  sub a2, a2, t3
  vsetvli t1, s11, e64, m8, tu, mu
  vle64.v v8, (a2), v0.t
  EXPECT_TRAPS(4, 2)
  vle64ff.v v16, (a2)
  csrr t5, vl
  vsetvli t1, s11, e64, m8, tu, mu
  vadd.vv v24, v16, v8
  STORE_GROUP v8
  STORE_GROUP v16
  STORE_GROUP v24

  // a strided load that faults part way, and more loads behind it
  li t2, 40
  li a2, FAULT_NOA_PAGE - 400
  vsetvli t1, s11, e32, m8, tu, mu
  vlse32.v v8, (a2), t2
  EXPECT_TRAPS(5, 3)
  vle32.v v16, (a0)
  vadd.vv v24, v8, v16
  STORE_GROUP v8
  STORE_GROUP v24

  // the first register faults on the line it shares with the second, as a
  // trap and as a fault-only-first trim
  li a2, FAULT_NOA_PAGE - 8
  srli t3, s5, 1
  sub a2, a2, t3
  vsetvli t1, s11, e8, m2, tu, mu
  vle8.v v8, (a2)
  EXPECT_TRAPS(7, 4)
  vsetvli t1, s11, e64, m2, tu, mu
  vle64.v v10, (a2)
  EXPECT_TRAPS(8, 5)
  vle64ff.v v12, (a2)
  csrr t5, vl
  vsetvli t1, s11, e64, m2, tu, mu
  vadd.vv v14, v12, v10
  STORE_GROUP v8

  // LOAD STREAM
  // four passes of loads into every group, for a reset in mid-traffic
  li t4, 4
2:
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v8, (a0)
  addi a2, a0, 33
  vle8.v v16, (a2)
  addi a2, a0, 70
  vle8.v v24, (a2), v0.t
  vadd.vv v8, v8, v16
  vse8.v v8, (s2)
  addi t4, t4, -1
  bnez t4, 2b
  STORE_GROUP v24
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 89, 13)
source:
  PATTERN_BYTES(4096, 29, 3)
  PATTERN_BYTES(1024, 53, 9)
