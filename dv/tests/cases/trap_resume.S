#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define LAZY (0x801f0000)  // 4K pages unmapped below, mapped by the handler
#define LAZY_PAGES 8

// Drops the 4K leaf of the page at va
.macro UNMAP va
  li t2, ((\va >> 12) & 511) * 8 + 2 * PAGE_SIZE
  la t3, _page_tables
  add t3, t3, t2
  sd zero, 0(t3)
.endm

// Page faults that the handler resolves by mapping the page, after which
// the instruction resumes from vstart, for every kind of access.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents while mapped
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, LAZY
  li t3, 0
  li t4, LAZY_PAGES * PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 3
  add t3, t3, t1
  blt t3, t4, 1b

  UNMAP LAZY
  UNMAP (LAZY + 0x1000)
  UNMAP (LAZY + 0x2000)
  UNMAP (LAZY + 0x3000)
  UNMAP (LAZY + 0x4000)
  UNMAP (LAZY + 0x5000)
  UNMAP (LAZY + 0x6000)
  UNMAP (LAZY + 0x7000)
  sfence.vma
  li t2, 1
  la t3, demand_paging
  sd t2, 0(t3)

  // unit-stride load across pages 0 and 1, faulting at element 0, then
  // at the first element on page 1
  vsetvli t1, s11, e64, m8, tu, mu
  li a1, LAZY + 0x1000 - 32
  vle64.v v8, (a1)
  vse64.v v8, (s2)
  li t2, 1024
  add s2, s2, t2

  // strided store over pages 2 and 3
  vsetvli t1, s11, e32, m4, tu, mu
  li a1, LAZY + 0x2000 + 0xff0
  li a2, 24
  vsse32.v v8, (a1), a2

  // gather from pages 4 and 5 and a scatter back
  vsetvli t1, s11, e16, m2, tu, mu
  la a0, source
  vle16.v v16, (a0)
  li t2, 0x1ffe
  vand.vx v16, v16, t2
  li a1, LAZY + 0x4000
  vsetvli t1, s11, e16, m2, tu, mu
  vluxei16.v v20, (a1), v16
  vse16.v v20, (s2)
  addi s2, s2, 1024
  vadd.vi v20, v20, 1
  vsoxei16.v v20, (a1), v16, v0.t

  // segment load with field 1 of a segment on page 7
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, LAZY + 0x7000 - 28
  vlseg3e32.v v4, (a1)
  vse32.v v4, (s2)
  addi s2, s2, 256
  vse32.v v5, (s2)
  addi s2, s2, 256
  vse32.v v6, (s2)
  addi s2, s2, 256

  la t3, demand_paging
  sd zero, 0(t3)
  EXPECT_TRAPS(1, 8)

  // everything written, read back with unit stride
  vsetvli t1, s11, e8, m8, tu, mu
  li a1, LAZY
  li t3, 0
  li t4, LAZY_PAGES * PAGE_SIZE
1:
  add a2, a1, t3
  vle8.v v24, (a2)
  vse8.v v24, (s2)
  add s2, s2, t1
  add t3, t3, t1
  blt t3, t4, 1b
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
