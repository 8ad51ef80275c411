#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

// Fault-only-first loads that run into the page with A clear. The trimmed
// vl is stored after each so the core's view is compared too.
.macro FIRST sew, lmul, load, unit, offset
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vmv.v.i v8, -5
  li a1, FAULT_NOA_PAGE - \offset
  \load v8, (a1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64
  vsetvli t1, s11, \sew, \lmul, tu, mu
  \unit v8, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // fill the page before the fault page
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, NORMAL_PAGE
  li t3, 0
  li t4, PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add t3, t3, t1
  blt t3, t4, 1b

  // trimmed at a later element
  FIRST e8, m1, vle8ff.v, vse8.v, 3
  FIRST e16, m2, vle16ff.v, vse16.v, 10
  FIRST e32, m4, vle32ff.v, vse32.v, 4
  FIRST e64, m8, vle64ff.v, vse64.v, 64
  FIRST e32, mf2, vle32ff.v, vse32.v, 8

  // no fault within vl keeps vl
  li t2, 2
  vsetvli t1, t2, e32, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 8
  vle32ff.v v8, (a1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64

  // fault at element 0 traps
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v8, 1
  li a1, FAULT_NOA_PAGE
  vle32ff.v v8, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 0)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64

  // element 0 masked off, element 1 faults
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0xfe
  vmv.v.x v0, t2
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 4
  vle32ff.v v8, (a1), v0.t
  EXPECT_TRAPS(4, 1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64

  // masked off from the fault on, no trim
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0x03
  vmv.v.x v0, t2
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 8
  vle32ff.v v8, (a1), v0.t
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64

  // started at a nonzero vstart on the faulting element itself
  vsetvli t1, s11, e32, m1, tu, mu
  li t2, 2
  csrw vstart, t2
  li a1, FAULT_NOA_PAGE - 8
  vle32ff.v v8, (a1)
  EXPECT_TRAPS(5, 1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64

  // segment fault-only-first, fault in field 1 of segment 2
  vsetvli t1, s11, e16, m1, tu, mu
  vmv.v.i v8, 3
  vmv.v.i v9, 4
  vmv.v.i v10, 5
  li a1, FAULT_NOA_PAGE - 14
  vlseg3e16ff.v v8, (a1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64
  vsetvli t1, s11, e16, m1, tu, mu
  vse16.v v8, (s2)
  addi s2, s2, 256
  vse16.v v9, (s2)
  addi s2, s2, 256
  vse16.v v10, (s2)
  addi s2, s2, 256

  // a page fault past vl is never seen
  li t2, 3
  vsetvli t1, t2, e64, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 24
  vle64ff.v v8, (a1)
  csrr t2, vl
  sd t2, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
