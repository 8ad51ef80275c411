#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define LAZY 0x801d0000  // 4K pages, the odd ones unmapped and mapped by the handler
#define LAZY_PAGES 32
#define PAGE(n) (LAZY + (n) * PAGE_SIZE)

// Drops the 4K leaf of the page at va
.macro UNMAP va
  li t2, ((\va >> 12) & 511) * 8 + 2 * PAGE_SIZE
  la t3, _page_tables
  add t3, t3, t2
  sd zero, 0(t3)
.endm

.macro SAVE reg
  vs8r.v v\reg, (s2)
  add s2, s2, s6
.endm

// Destination fields start from known values, so the state after the trap
// shows which fields the first attempt wrote.
.macro MARK
  vsetvli t1, s11, e8, m8, tu, mu
  vmv.v.i v8, -1
.endm

// Segment accesses that cross from a mapped page into an unmapped one in the
// middle of a segment. The handler maps the page and returns to the
// instruction, which resumes from vstart at the faulting segment.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  csrr s6, vlenb
  slli s6, s6, 3

  // pattern in every page while all are mapped
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, LAZY
  li t3, 0
  li t4, LAZY_PAGES * PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 7
  add t3, t3, t1
  blt t3, t4, 1b

  .irp page, 1, 3, 5, 7, 9, 11, 13, 15, 17, 19, 21
  UNMAP PAGE(\page)
  .endr
  sfence.vma
  li t2, 1
  la t3, demand_paging
  sd t2, 0(t3)

  // field 1 of segment 5 is the first on page 1
  MARK
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, PAGE(1) - 5 * 12 - 4
  vlseg3e32.v v8, (a1)
  SAVE 8

  // field 5 of segment 3, eight fields
  MARK
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, PAGE(3) - 3 * 16 - 10
  vlseg8e16.v v8, (a1)
  SAVE 8

  // two fields of two registers each, field 1 of segment 6
  MARK
  vsetvli t1, s11, e64, m2, tu, mu
  li a1, PAGE(5) - 6 * 16 - 8
  vlseg2e64.v v8, (a1)
  SAVE 8

  // strided, field 2 of segment 3
  MARK
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, PAGE(7) - 3 * 100 - 8
  li a2, 100
  vlsseg4e32.v v8, (a1), a2
  SAVE 8

  // unordered indexed with 16-bit indices, field 3 of segment 4
  MARK
  vsetvli t1, s11, e16, m2, tu, mu
  vid.v v24
  li t2, 7
  vmul.vx v24, v24, t2
  vsetvli t1, s11, e8, m1, tu, mu
  li a1, PAGE(9) - 4 * 7 - 3
  vluxseg5ei16.v v8, (a1), v24
  SAVE 8

  // ordered indexed with 8-bit indices that wrap, field 3 of segment 2
  MARK
  vsetvli t1, s11, e8, mf2, tu, mu
  vid.v v24
  li t2, 12
  vmul.vx v24, v24, t2
  vsetvli t1, s11, e16, m1, tu, mu
  li a1, PAGE(11) - 2 * 12 - 6
  vloxseg6ei8.v v8, (a1), v24
  SAVE 8

  // masked: segment 5 crosses but is off, segment 6 faults in field 0
  MARK
  vsetvli t1, s11, e8, m1, tu, mu
  li t2, 0xdf
  vmv.v.x v0, t2
  vsetvli t1, s11, e32, m1, tu, mu
  li a1, PAGE(13) - 5 * 12 - 4
  vlseg3e32.v v8, (a1), v0.t
  SAVE 8

  // stores: unit-stride field 2 of segment 10, strided field 4 of
  // segment 2, indexed field 1 of segment 3
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v8, (a0)
  vsetvli t1, s11, e8, m1, tu, mu
  li a1, PAGE(15) - 10 * 5 - 2
  vsseg5e8.v v8, (a1)
  li a1, PAGE(17) - 2 * 16 - 4
  li a2, 16
  vssseg7e8.v v8, (a1), a2
  vsetvli t1, s11, e32, m1, tu, mu
  vid.v v24
  vsll.vi v24, v24, 3
  li a1, PAGE(19) - 3 * 8 - 4
  vsuxseg2ei32.v v8, (a1), v24

  // a segment load from vstart 2 that crosses in segment 4
  MARK
  vsetvli t1, s11, e16, mf2, tu, mu
  li t2, 2
  csrw vstart, t2
  li a1, PAGE(21) - 4 * 8 - 6
  vlseg4e16.v v8, (a1)
  SAVE 8

  la t3, demand_paging
  sd zero, 0(t3)
  EXPECT_TRAPS(1, 11)

  // every page read back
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
source:
  PATTERN_BYTES(1024, 37, 11)
