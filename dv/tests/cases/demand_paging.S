#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define LAZY (0x801e0000)  // 4K pages unmapped below, mapped by the handler
#define LAZY_PAGES 16

// Unit-stride loads and stores over unmapped pages. The handler maps each
// faulting page and the instruction resumes from vstart, sometimes twice.
.macro UNMAP_ALL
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
.endm

.macro CROSS sew, lmul, load, store, offset
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li a1, LAZY + \offset
  \load v8, (a1)
  vadd.vi v8, v8, 1
  li a2, LAZY + 0x8000 + \offset
  \store v8, (a2)
  \load v16, (a2), v0.t
  \store v16, (s2)
  addi s2, s2, 1024
.endm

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

  UNMAP_ALL
  li t2, 1
  la t3, demand_paging
  sd t2, 0(t3)

  CROSS e64, m8, vle64.v, vse64.v, 0x1000 - 64
  CROSS e32, m4, vle32.v, vse32.v, 0x3000 - 36
  CROSS e16, m2, vle16.v, vse16.v, 0x5000 - 2
  CROSS e8, m1, vle8.v, vse8.v, 0x7000 - 5

  // a masked load whose faulting elements are all masked off maps nothing
  UNMAP_ALL
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li t2, 1
  vsetvli t1, t2, e8, m1, tu, mu
  vmv.v.i v0, 1
  vsetvli t1, s11, e8, m1, tu, mu
  li a1, LAZY + 0x1000 - 1
  vle8.v v8, (a1), v0.t
  vse8.v v8, (s2)

  la t3, demand_paging
  sd zero, 0(t3)
  la t0, trap_count
  ld t0, 0(t0)
  sd t0, 64(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
