#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define LAZY (0x801e0000)  // 4K pages unmapped below, mapped by the handler
#define LAZY_PAGES 8

// Strided, indexed and fault-only-first accesses with one field over pages
// that the handler maps on their first fault. Each instruction resumes from
// the vstart of its trap.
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

  // unmap every lazy page
  la t3, _page_tables
  li t2, ((LAZY >> 12) & 511) * 8 + 2 * PAGE_SIZE
  add t3, t3, t2
  li t4, LAZY_PAGES
1:
  sd zero, 0(t3)
  addi t3, t3, 8
  addi t4, t4, -1
  bnez t4, 1b
  sfence.vma
  li t2, 1
  la t3, demand_paging
  sd t2, 0(t3)

  // strided load over pages 0 and 1: element 0 faults, then the first
  // element on page 1
  vsetvli t1, s11, e32, m4, tu, mu
  vmv.v.i v8, -1
  li a1, LAZY + 0x1000 - 16
  li a2, 24
  vlse32.v v8, (a1), a2
  vse32.v v8, (s2)
  addi s2, s2, 1024

  // strided store over pages 2 and 3, masked, with a negative stride
  vsetvli t1, s11, e64, m2, tu, mu
  li a1, LAZY + 0x3000 + 0x20
  li a2, -40
  vsse64.v v8, (a1), a2, v0.t

  // unordered gather from pages 4 and 5, an ordered scatter back to them
  vsetvli t1, s11, e16, m2, tu, mu
  la a0, source
  vle16.v v16, (a0)
  li t2, 0x1ffe
  vand.vx v16, v16, t2
  li a1, LAZY + 0x4000
  vluxei16.v v20, (a1), v16
  vse16.v v20, (s2)
  addi s2, s2, 1024
  vadd.vi v20, v20, 1
  vsoxei16.v v20, (a1), v16, v0.t

  // fault-only-first: element 0 on page 6 traps and is mapped, then the
  // resumed load meets page 7 at element 2 and is trimmed
  vsetvli t1, s11, e64, m1, tu, mu
  vmv.v.i v12, 3
  li a1, LAZY + 0x7000 - 16
  vle64ff.v v12, (a1)
  csrr t2, vl
  sd t2, 0(s2)
  addi s2, s2, 64
  vsetvli t1, s11, e64, m1, tu, mu
  vse64.v v12, (s2)
  addi s2, s2, 256

  // unordered scatter whose element 1 faults on page 7
  vsetvli t1, s11, e32, m2, tu, mu
  vid.v v2
  li t2, 24
  vmul.vx v2, v2, t2
  vsetvli t1, s11, e64, m4, tu, mu
  vid.v v12
  vadd.vi v12, v12, 5
  li a1, LAZY + 0x7000 - 24
  vsuxei32.v v12, (a1), v2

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
