#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (ACCESS_FAULT_PAGE - 2 * PAGE_SIZE)
#define BEFORE_NOA (FAULT_NOA_PAGE - PAGE_SIZE)

// Strided and indexed elements with one field that straddle a line or a
// 4K page, and faults on the second part of a split element. Spike has no
// misaligned vector accesses, so the model alone gives the expected state.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents of the area and of the pages before the fault pages
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, AREA
  li t3, 0
  li t4, 0x4000
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 1
  add t3, t3, t1
  blt t3, t4, 1b
  li a1, BEFORE_NOA
  li a3, NORMAL_PAGE
  li t3, 0
  li t4, PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add a2, a3, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 7
  add t3, t3, t1
  blt t3, t4, 1b

  // strided, every element across a line, at each EEW
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, AREA + 63
  li a2, 64
  vlse16.v v8, (a1), a2
  vse16.v v8, (s2)
  addi s2, s2, 256
  vsetvli t1, s11, e32, m2, tu, mu
  li a1, AREA + 62
  vlse32.v v8, (a1), a2
  vadd.vi v8, v8, 1
  li a1, AREA + 0x2000 + 61
  vsse32.v v8, (a1), a2, v0.t
  vlse32.v v10, (a1), a2
  vse32.v v10, (s2)
  addi s2, s2, 512
  vsetvli t1, s11, e64, m4, tu, mu
  li a1, AREA + 0x1000 + 57
  li a2, -72
  vlse64.v v8, (a1), a2
  vse64.v v8, (s2)
  addi s2, s2, 1024
  vsse64.v v8, (a1), a2, v0.t

  // strided across a 4K boundary, stores then loads
  vsetvli t1, s11, e64, m1, tu, mu
  li a1, NORMAL_PAGE + PAGE_SIZE - 3 - 2 * 40
  li a2, 40
  vsse64.v v8, (a1), a2
  vlse64.v v12, (a1), a2
  vse64.v v12, (s2)
  addi s2, s2, 256

  // gathers and scatters at odd offsets, ordered and unordered
  vsetvli t1, s11, e16, m1, tu, mu
  la a0, source
  vle16.v v4, (a0)
  li t2, 0x1fff
  vand.vx v4, v4, t2
  vsetvli t1, s11, e64, m4, tu, mu
  li a1, AREA
  vluxei16.v v16, (a1), v4
  vse64.v v16, (s2)
  addi s2, s2, 1024
  vadd.vi v16, v16, 3
  vsoxei16.v v16, (a1), v4, v0.t
  vloxei16.v v20, (a1), v4
  vse64.v v20, (s2)
  addi s2, s2, 1024
  vsetvli t1, s11, e32, m2, tu, mu
  vsuxei16.v v20, (a1), v4
  vluxei16.v v12, (a1), v4, v0.t
  vse32.v v12, (s2)
  addi s2, s2, 512

  // index EEW 8: offsets 61 down to 54, so most elements cross the line at 64
  vsetvli t1, s11, e8, mf2, tu, mu
  vid.v v4
  vand.vi v4, v4, 7
  vrsub.vi v4, v4, 0
  li t2, 61
  vadd.vx v4, v4, t2
  vsetvli t1, s11, e64, m4, tu, mu
  li a1, AREA + 0x3000
  vluxei8.v v8, (a1), v4
  vse64.v v8, (s2)
  addi s2, s2, 1024

  // ordered scatter whose split elements overlap one another, so every
  // byte keeps the highest element that wrote it
  vsetvli t1, s11, e64, m4, tu, mu
  vid.v v8
  vsoxei8.v v8, (a1), v4
  li t2, 128
  vsetvli t1, t2, e8, m8, tu, mu
  vle8.v v16, (a1)
  vse8.v v16, (s2)
  addi s2, s2, 256

  // gather with an element split across a 4K boundary
  vsetvli t1, s11, e32, m1, tu, mu
  vid.v v4
  li t2, 36
  vmul.vx v4, v4, t2
  li a1, NORMAL_PAGE + PAGE_SIZE - 2 - 3 * 36
  vloxei32.v v8, (a1), v4
  vse32.v v8, (s2)
  addi s2, s2, 256

  // split element 3 faults on its second page: the load traps at element
  // 3 with tval at the first byte of the page with A clear
  vsetvli t1, s11, e64, m1, tu, mu
  vmv.v.i v12, -1
  li a1, FAULT_NOA_PAGE - 3 * 24 - 5
  li a2, 24
  vlse64.v v12, (a1), a2
  vse64.v v12, (s2)
  addi s2, s2, 256
  vmv.v.i v12, -2
  vid.v v4
  vmul.vx v4, v4, a2
  vluxei64.v v12, (a1), v4
  vse64.v v12, (s2)
  addi s2, s2, 256

  // the same on stores into the page with A clear and into the hole:
  // elements 0 to 2 are written and no byte of element 3, not even on the
  // writable page
  li a1, FAULT_NOA_PAGE - 3 * 24 - 5
  vid.v v12
  vadd.vi v12, v12, 11
  vsse64.v v12, (a1), a2
  li a1, ACCESS_FAULT_PAGE - 3 * 24 - 5
  vsoxei64.v v12, (a1), v4
  li t2, 128
  vsetvli t1, t2, e8, m8, tu, mu
  li a1, FAULT_NOA_PAGE - 128
  vle8.v v16, (a1)
  vse8.v v16, (s2)
  addi s2, s2, 256
  li a1, ACCESS_FAULT_PAGE - 128
  vle8.v v16, (a1)
  vse8.v v16, (s2)
  addi s2, s2, 256

  // the faulting split element masked off: nothing faults
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0xf7
  vmv.v.x v0, t2
  li t2, 4
  vsetvli t1, t2, e64, m1, tu, mu
  li a1, FAULT_NOA_PAGE - 3 * 24 - 5
  vlse64.v v12, (a1), a2, v0.t
  vse64.v v12, (s2)
  addi s2, s2, 256

  // fault-only-first: split element 2 trims, split element 0 traps
  vsetvli t1, s11, e32, m1, tu, mu
  vmv.v.i v12, 5
  li a1, FAULT_NOA_PAGE - 2 * 4 - 1
  vle32ff.v v12, (a1)
  vsetvli t1, s11, e32, m1, tu, mu
  vse32.v v12, (s2)
  addi s2, s2, 256
  li a1, FAULT_NOA_PAGE - 3
  vle32ff.v v12, (a1)
  vsetvli t1, s11, e32, m1, tu, mu
  vse32.v v12, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
