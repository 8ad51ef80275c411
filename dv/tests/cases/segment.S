#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

// Unit-stride segment load, a masked segment store back, and a plain load
// of the stored area.
.macro SEGMENT sew, lmul, load, store, unit, regs
  vsetvli t1, s11, \sew, \lmul, tu, mu
  la a0, source
  \load v8, (a0)
  vadd.vi v8, v8, 1
  li a1, AREA
  \store v8, (a1)
  \store v16, (a1), v0.t
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v24, (a1)
  vse8.v v24, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // every field count
  SEGMENT e8, m1, vlseg2e8.v, vsseg2e8.v, vse8.v, 2
  SEGMENT e16, m1, vlseg3e16.v, vsseg3e16.v, vse16.v, 3
  SEGMENT e32, m1, vlseg4e32.v, vsseg4e32.v, vse32.v, 4
  SEGMENT e64, m1, vlseg5e64.v, vsseg5e64.v, vse64.v, 5
  SEGMENT e8, mf2, vlseg6e8.v, vsseg6e8.v, vse8.v, 6
  SEGMENT e16, mf4, vlseg7e16.v, vsseg7e16.v, vse16.v, 7
  SEGMENT e8, m1, vlseg8e8.v, vsseg8e8.v, vse8.v, 8
  SEGMENT e32, m2, vlseg2e32.v, vsseg2e32.v, vse32.v, 4
  SEGMENT e16, m4, vlseg2e16.v, vsseg2e16.v, vse16.v, 8
  SEGMENT e64, m2, vlseg3e64.v, vsseg3e64.v, vse64.v, 6
  SEGMENT e8, m2, vlseg4e8.v, vsseg4e8.v, vse8.v, 8

  // EEW differs from SEW
  vsetvli t1, s11, e8, m1, tu, mu
  li a1, AREA
  vlseg2e32.v v8, (a1)
  vsseg2e32.v v8, (s2)
  addi s2, s2, 1024

  // three byte fields at VLMAX, more elements than half the store queue
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, source
  vle8.v v8, (a0)
  vadd.vi v9, v8, 1
  vadd.vi v10, v8, 2
  vsseg3e8.v v8, (s2)
  vsetvli t1, s11, e8, m2, tu, mu
  vle8.v v12, (a0)
  vadd.vi v14, v12, 3
  vadd.vi v16, v12, 5
  vsseg3e8.v v12, (s2)
  vsseg3e8.v v12, (s2), v0.t
  vlseg3e8.v v18, (s2)
  li t2, 0x800
  add s2, s2, t2

  // nonzero vstart
  vsetvli t1, s11, e16, m1, tu, mu
  li t2, 3
  csrw vstart, t2
  vlseg4e16.v v8, (a0)
  li t2, 2
  csrw vstart, t2
  vsseg4e16.v v8, (s2)
  addi s2, s2, 1024

  // fill the page before the fault pages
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

  // field 1 of segment 5 is the first on the page with A clear
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v8, -1
  vmv.v.i v9, -2
  vmv.v.i v10, -3
  li a1, FAULT_NOA_PAGE - 5 * 12 - 4
  vlseg3e32.v v8, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 5)
  vse32.v v8, (s2)
  addi s2, s2, 256
  vse32.v v9, (s2)
  addi s2, s2, 256
  vse32.v v10, (s2)
  addi s2, s2, 256

  // same with two registers per field
  vsetvli t1, s11, e64, m2, tu, mu
  vmv.v.i v8, -1
  vmv.v.i v10, -2
  li a1, FAULT_NOA_PAGE - 3 * 16 - 8
  vlseg2e64.v v8, (a1)
  EXPECT_TRAPS(4, 2)
  EXPECT_VSTART(5, 3)
  vse64.v v8, (s2)
  addi s2, s2, 1024
  vse64.v v10, (s2)
  addi s2, s2, 1024

  // segment store with field 2 of segment 4 on the page with A clear
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 4 * 8 - 4
  vsseg4e16.v v8, (a1)
  EXPECT_TRAPS(6, 3)
  EXPECT_CAUSE(7, CAUSE_STORE_PAGE)
  EXPECT_VSTART(8, 4)
  li a1, FAULT_NOA_PAGE - 64
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 64
  vsetvli t1, t2, e8, m4, tu, mu
  vle8.v v24, (a1)
  vse8.v v24, (s2)
  addi s2, s2, 256

  // the faulting segment is masked off, the next one faults
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0xef
  vmv.v.x v0, t2
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 4 * 8 - 4
  vsseg4e16.v v8, (a1), v0.t
  EXPECT_TRAPS(9, 4)
  EXPECT_VSTART(10, 5)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(2048, 37, 11)
