#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)
#define BEFORE_HOLE (ACCESS_FAULT_PAGE - PAGE_SIZE)

// Fault-only-first loads with one field. A fault at element 0 traps and a
// fault at a later element trims vl. The vl the core holds after each load
// is stored, and so is the destination group.
.macro SAVE_VL
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64
.endm

.macro SAVE_GROUP sew, lmul, unit
  vsetvli t1, s11, \sew, \lmul, tu, mu
  \unit v8, (s2)
  addi s2, s2, 1024
.endm

.macro TRIMMED sew, lmul, load, unit, address, masked=0
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vmv.v.i v8, -5
  li a1, \address
  .if \masked
  \load v8, (a1), v0.t
  .else
  \load v8, (a1)
  .endif
  SAVE_VL
  SAVE_GROUP \sew, \lmul, \unit
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // fill the pages before the fault pages
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li t4, PAGE_SIZE
  li a1, NORMAL_PAGE
  li a3, BEFORE_HOLE
  li t3, 0
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add a2, a3, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 5
  add t3, t3, t1
  blt t3, t4, 1b

  // trimmed at a later element, every SEW and fractional LMUL
  TRIMMED e8, m1, vle8ff.v, vse8.v, FAULT_NOA_PAGE - 3
  TRIMMED e16, m2, vle16ff.v, vse16.v, FAULT_NOA_PAGE - 10
  TRIMMED e32, m4, vle32ff.v, vse32.v, FAULT_NOA_PAGE - 4
  TRIMMED e64, m8, vle64ff.v, vse64.v, FAULT_NOA_PAGE - 64
  TRIMMED e32, mf2, vle32ff.v, vse32.v, FAULT_NOA_PAGE - 8
  TRIMMED e8, mf8, vle8ff.v, vse8.v, FAULT_NOA_PAGE - 2
  TRIMMED e64, m1, vle64ff.v, vse64.v, FAULT_INVALID_PAGE - 8
  TRIMMED e16, m1, vle16ff.v, vse16.v, FAULT_NOA_PAGE - 6, 1
  EXPECT_TRAPS(1, 0)

  // an access fault past element 0 trims too
  TRIMMED e32, m2, vle32ff.v, vse32.v, ACCESS_FAULT_PAGE - 12
  EXPECT_TRAPS(2, 0)

  // EEW unlike SEW
  vsetvli t1, s11, e32, m4, tu, mu
  vmv.v.i v8, 2
  li a1, FAULT_NOA_PAGE - 5
  vle8ff.v v8, (a1)
  SAVE_VL
  SAVE_GROUP e8, m1, vse8.v

  // the trimmed vl holds for the next instructions
  vsetvli t1, s11, e16, m2, tu, mu
  vmv.v.i v8, 1
  li a1, FAULT_NOA_PAGE - 14
  vle16ff.v v8, (a1)
  vadd.vi v8, v8, 3
  vse16.v v8, (s2)
  addi s2, s2, 1024
  SAVE_VL
  SAVE_GROUP e16, m2, vse16.v

  // no fault within vl keeps vl
  li t2, 2
  vsetvli t1, t2, e32, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 8
  vle32ff.v v8, (a1)
  SAVE_VL

  // a fault past vl is never seen
  li t2, 3
  vsetvli t1, t2, e64, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 24
  vle64ff.v v8, (a1)
  SAVE_VL
  EXPECT_TRAPS(3, 0)

  // page fault at element 0 traps and changes nothing
  vsetvli t1, s11, e32, m4, tu, mu
  vmv.v.i v8, 1
  li a1, FAULT_NOA_PAGE
  vle32ff.v v8, (a1)
  EXPECT_TRAPS(4, 1)
  EXPECT_CAUSE(5, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(6, 0)
  SAVE_VL
  SAVE_GROUP e32, m4, vse32.v

  // invalid page at element 0
  vsetvli t1, s11, e8, m2, tu, mu
  vmv.v.i v8, 4
  li a1, FAULT_INVALID_PAGE + 17
  vle8ff.v v8, (a1)
  EXPECT_TRAPS(7, 2)
  EXPECT_CAUSE(8, CAUSE_LOAD_PAGE)
  SAVE_VL
  SAVE_GROUP e8, m2, vse8.v

  // access fault at element 0
  vsetvli t1, s11, e64, m2, tu, mu
  vmv.v.i v8, 6
  li a1, ACCESS_FAULT_PAGE + 64
  vle64ff.v v8, (a1)
  EXPECT_TRAPS(9, 3)
  EXPECT_CAUSE(10, CAUSE_LOAD_ACCESS)
  EXPECT_VSTART(11, 0)
  SAVE_VL
  SAVE_GROUP e64, m2, vse64.v

  // element 0 alone on the page with A clear: masked off it is never
  // accessed and the rest reads the read-only page, unmasked it traps
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0xfe
  vmv.v.x v0, t2
  TRIMMED e32, m1, vle32ff.v, vse32.v, FAULT_RO_PAGE - 4, 1
  EXPECT_TRAPS(12, 3)
  TRIMMED e32, m1, vle32ff.v, vse32.v, FAULT_RO_PAGE - 4
  EXPECT_TRAPS(13, 4)
  EXPECT_CAUSE(14, CAUSE_LOAD_PAGE)

  // element 0 masked off and element 1 faulting trims to one
  TRIMMED e32, m1, vle32ff.v, vse32.v, FAULT_NOA_PAGE - 4, 1
  EXPECT_TRAPS(15, 4)

  // masked off from the fault on, no trim
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0x03
  vmv.v.i v0, 0
  vmv.s.x v0, t2
  TRIMMED e32, m1, vle32ff.v, vse32.v, FAULT_NOA_PAGE - 8, 1
  EXPECT_TRAPS(16, 4)

  // every element masked off
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  TRIMMED e16, m4, vle16ff.v, vse16.v, FAULT_NOA_PAGE, 1
  EXPECT_TRAPS(17, 4)

  // started at a nonzero vstart on the faulting element, then before it.
  // The element index counts from element 0, so neither traps.
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v8, 9
  csrwi vstart, 2
  li a1, FAULT_NOA_PAGE - 8
  vle32ff.v v8, (a1)
  SAVE_VL
  SAVE_GROUP e32, m1, vse32.v
  vsetvli t1, s11, e64, m2, tu, mu
  vmv.v.i v8, 10
  csrwi vstart, 1
  li a1, FAULT_NOA_PAGE - 24
  vle64ff.v v8, (a1)
  SAVE_VL
  SAVE_GROUP e64, m2, vse64.v
  EXPECT_TRAPS(18, 4)

  // a trimmed load followed by one that traps
  vsetvli t1, s11, e16, m1, tu, mu
  vmv.v.i v8, 3
  li a1, FAULT_NOA_PAGE - 4
  vle16ff.v v8, (a1)
  li a1, FAULT_NOA_PAGE + 2
  vle16ff.v v8, (a1)
  EXPECT_TRAPS(19, 5)
  SAVE_VL
  SAVE_GROUP e16, m1, vse16.v
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
