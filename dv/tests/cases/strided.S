#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

// Strided load, modify, strided store with the same stride, then a unit
// read-back of the area so every stored byte is compared.
.macro STRIDE sew, lmul, load, store, unit, stride, offset
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li a1, AREA + \offset
  li a2, \stride
  \load v8, (a1), a2
  vadd.vi v8, v8, 5
  li a3, AREA + 0x10000 + \offset
  \store v8, (a3), a2
  \load v16, (a3), a2, v0.t
  vxor.vv v16, v16, v8
  \store v16, (a1), a2, v0.t
  \unit v16, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents of the area
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, AREA
  li t3, 0
  li t4, 0x20000
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add t3, t3, t1
  blt t3, t4, 1b

  // every EEW, positive, negative, zero and element-sized strides
  STRIDE e8, m1, vlse8.v, vsse8.v, vse8.v, 3, 0x100
  STRIDE e8, m2, vlse8.v, vsse8.v, vse8.v, -1, 0x8000
  STRIDE e16, m1, vlse16.v, vsse16.v, vse16.v, 2, 0x40
  STRIDE e16, m4, vlse16.v, vsse16.v, vse16.v, 130, 0x200
  STRIDE e32, m2, vlse32.v, vsse32.v, vse32.v, 4, 0x80
  STRIDE e32, mf2, vlse32.v, vsse32.v, vse32.v, -68, 0x9000
  STRIDE e64, m1, vlse64.v, vsse64.v, vse64.v, 64, 0x400
  STRIDE e64, m8, vlse64.v, vsse64.v, vse64.v, 24, 0x1000
  STRIDE e64, m2, vlse64.v, vsse64.v, vse64.v, 4104, 0x808
  STRIDE e16, m8, vlse16.v, vsse16.v, vse16.v, -258, 0xc000

  // stride zero: every element loads one address, the last store element wins
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, AREA + 0x60
  vlse32.v v8, (a1), zero
  vse32.v v8, (s2)
  addi s2, s2, 256
  vadd.vi v8, v8, 1
  la a0, source
  vle32.v v9, (a0)
  vsse32.v v9, (a1), zero
  vsse32.v v9, (a1), zero, v0.t
  lw t2, 0(a1)
  sw t2, 0(s2)
  addi s2, s2, 64

  // EEW differs from SEW, so EMUL differs from LMUL
  vsetvli t1, s11, e8, m1, tu, mu
  li a1, AREA + 0x3000
  li a2, 40
  vlse64.v v8, (a1), a2
  vsse64.v v8, (s2), a2
  addi s2, s2, 1024
  vsetvli t1, s11, e64, m4, tu, mu
  vlse8.v v8, (a1), a2
  vsse8.v v8, (s2), a2
  addi s2, s2, 1024

  // nonzero vstart
  vsetvli t1, s11, e16, m2, tu, mu
  vmv.v.i v12, -1
  li t2, 3
  csrw vstart, t2
  li a2, 6
  vlse16.v v12, (a1), a2
  li t2, 5
  csrw vstart, t2
  vsse16.v v12, (s2), a2
  addi s2, s2, 1024

  // fill the page before the fault pages
  vsetvli t1, s11, e8, m8, tu, mu
  li a1, NORMAL_PAGE
  li t3, 0
  li t4, PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add t3, t3, t1
  blt t3, t4, 1b

  // element 3 on the page with A clear
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v8, -2
  li a1, FAULT_NOA_PAGE - 3 * 96 + 8
  li a2, 96
  vlse32.v v8, (a1), a2
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 3)
  vse32.v v8, (s2)
  addi s2, s2, 256

  // descending stride reaching the page with A clear at element 0 of a
  // later page, with earlier elements masked off
  li a1, FAULT_NOA_PAGE + 8
  li a2, -16
  vmv.v.i v8, 7
  vlse32.v v8, (a1), a2, v0.t
  EXPECT_TRAPS(4, 2)
  vse32.v v8, (s2)
  addi s2, s2, 256

  // store of element 2 onto the read-only page writes elements 0 and 1
  li a1, FAULT_RO_PAGE - 4 * PAGE_SIZE + 16
  li a2, 2 * PAGE_SIZE
  vsse32.v v16, (a1), a2
  EXPECT_TRAPS(5, 3)
  EXPECT_CAUSE(6, CAUSE_STORE_PAGE)
  EXPECT_VSTART(7, 2)

  // element 1 at a non-canonical address
  vsetvli t1, s11, e64, m1, tu, mu
  li a1, AREA
  li a2, 0x4000000000
  vlse64.v v8, (a1), a2
  EXPECT_TRAPS(8, 4)
  EXPECT_CAUSE(9, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(10, 1)
  vse64.v v8, (s2)
  addi s2, s2, 256

  // strided segments
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, AREA + 0x5000
  li a2, 20
  vlsseg3e16.v v8, (a1), a2
  vsse16.v v8, (s2), a2
  addi s2, s2, 1024
  vssseg3e16.v v8, (s2), a2, v0.t
  addi s2, s2, 1024
  vsetvli t1, s11, e64, m2, tu, mu
  li a2, -72
  li a1, AREA + 0x9000
  vlsseg4e64.v v8, (a1), a2
  vssseg4e64.v v8, (s2), a2
  vse64.v v14, (s2)
  addi s2, s2, 1024
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
