#include "common/test.h"

#define PAGES 0x801e0000
#define PAGE(n) (PAGES + (n) * PAGE_SIZE)
#define HOLE_LEAF (((HOLE_PA >> 12) << 10) | PTE_LEAF)

// Replaces the 4K leaf of the page at va
.macro LEAF va, pte
  li t2, ((\va >> 12) & 511) * 8 + 2 * PAGE_SIZE
  la t3, _page_tables
  add t3, t3, t2
  li t4, \pte
  sd t4, 0(t3)
.endm

// Elements split across two pages that both fault. The fault of the first
// page comes first in element order, so tval is the first byte of the part
// on that page and the cause is that page's. Spike has no misaligned vector
// accesses, so the model alone gives the expected traps.
TEST_BEGIN
  li s11, -1

  // pages 1 and 2 access fault, 4 and 5 page fault, 7 access faults and 8
  // page faults, 10 page faults and 11 access faults
  LEAF PAGE(1), HOLE_LEAF
  LEAF PAGE(2), HOLE_LEAF
  LEAF PAGE(4), 0
  LEAF PAGE(5), 0
  LEAF PAGE(7), HOLE_LEAF
  LEAF PAGE(8), 0
  LEAF PAGE(10), 0
  LEAF PAGE(11), HOLE_LEAF
  sfence.vma

  // distinct data in v8 to v15
  vsetvli t1, s11, e16, m8, tu, mu
  vid.v v8
  li t2, 0x0101
  vmul.vx v8, v8, t2
  vadd.vi v8, v8, 3

  // unit-stride segment, field 0 of segment 0 split, one byte on each page
  vsetivli t1, 4, e16, m1, tu, mu
  li a0, PAGE(2) - 1
  vsseg2e16.v v8, (a0)
  li a0, PAGE(5) - 1
  vsseg2e16.v v8, (a0)
  li a0, PAGE(8) - 1
  vsseg2e16.v v8, (a0)
  li a0, PAGE(11) - 1
  vsseg4e16.v v8, (a0)

  // the same element alone
  li a0, PAGE(2) - 1
  vse16.v v8, (a0)
  li a0, PAGE(11) - 1
  vse16.v v8, (a0)

  // field 1 split, field 0 whole on the first page
  li a0, PAGE(5) - 3
  vsseg2e16.v v8, (a0)

  // segment 2 split, started from vstart 2
  li a0, PAGE(8) - 1 - 2 * 4
  li t2, 2
  csrw vstart, t2
  vsseg2e16.v v8, (a0)

  // strided segment, field 0 of segment 0 split
  li a0, PAGE(11) - 1
  li a1, 64
  vssseg2e16.v v8, (a0), a1

  // strided segment from a good page, segment 0 stored, segment 1 split
  // with two bytes on each page
  vsetivli t1, 4, e32, m1, tu, mu
  li a0, PAGE(3) + 0x100
  li a1, PAGE(5) - 2 - (PAGE(3) + 0x100)
  vssseg3e32.v v8, (a0), a1

  // unordered indexed segments, index 0 is zero
  vsetivli t1, 4, e32, m2, tu, mu
  vid.v v24
  li t2, 40
  vmul.vx v24, v24, t2
  vsetivli t1, 4, e16, m1, tu, mu
  li a0, PAGE(8) - 1
  vsuxseg5ei32.v v8, (a0), v24
  li a0, PAGE(11) - 1
  vsuxseg7ei32.v v8, (a0), v24
  li a0, PAGE(2) - 1
  vsuxseg7ei32.v v8, (a0), v24

  // ordered indexed segment
  vsetivli t1, 4, e16, m1, tu, mu
  vid.v v24
  li t2, 24
  vmul.vx v24, v24, t2
  li a0, PAGE(5) - 1
  vsoxseg3ei16.v v8, (a0), v24

  // masked indexed segment, elements 0 to 2 off, element 3 split with
  // three bytes on the first page
  vsetivli t1, 4, e32, m1, tu, mu
  vid.v v24
  li t2, 0x300
  vmul.vx v24, v24, t2
  li t2, 3 * 0x300
  li a0, PAGE(2) - 3
  sub a0, a0, t2
  vsetivli t1, 1, e8, m1, tu, mu
  vmv.v.i v0, 8
  vsetivli t1, 4, e32, m1, tu, mu
  vsuxseg2ei32.v v8, (a0), v24, v0.t

  // the A-clear page before the read-only page, and the read-only page
  // before the invalid one
  vsetivli t1, 4, e16, m1, tu, mu
  li a0, FAULT_RO_PAGE - 1
  vsseg2e16.v v8, (a0)
  li a0, FAULT_INVALID_PAGE - 1
  vsseg2e16.v v8, (a0)

  // segment loads over the same pairs
  li a0, PAGE(8) - 1
  vlseg2e16.v v16, (a0)
  li a0, PAGE(11) - 1
  vlseg2e16.v v16, (a0)

  EXPECT_TRAPS(1, 19)
  TEST_PASS
