#include "common/test.h"

#define TABLE (DATA_BASE + 0x200000)   // 1 MiB, inside one 2 MiB page
#define TABLE_4K 0x80800000            // the same table through 4 KiB pages
#define TABLE_BYTES 0x100000
#define PASSES 16

// Random 64-bit gather over 1 MiB at VLMAX with LMUL 8. Region 20 measures
// the table through its 2 MiB page and region 21 through 4 KiB pages. The
// indices stay in registers and are scrambled between gathers, so the loop
// reads memory only through the gathers.
.macro GATHERS base
  vsetvli t1, s11, e64, m8, tu, mu
  la a0, random_offsets
  vle64.v v8, (a0)
  li a1, \base
  li t2, 0x9e3779b8
  li t3, TABLE_BYTES - 8
  li t4, PASSES
1:
  vluxei64.v v16, (a1), v8
  vadd.vx v8, v8, t2
  vand.vx v8, v8, t3
  vluxei64.v v24, (a1), v8
  vsrl.vi v0, v8, 9
  vxor.vv v8, v8, v0
  vadd.vx v8, v8, t2
  vand.vx v8, v8, t3
  addi t4, t4, -1
  bnez t4, 1b
.endm

TEST_BEGIN
  li s11, -1

  // level-1 entry 4 points to a level-0 table of 4K leaves over the table
  la t2, _page_tables
  li t3, PAGE_SIZE + 4 * 8
  add t2, t2, t3
  la t3, leaves_4k
  srli t3, t3, 12
  slli t3, t3, 10
  ori t3, t3, PTE_V
  sd t3, 0(t2)
  sfence.vma

  slti x0, x0, 20
  GATHERS TABLE
  slti x0, x0, 0

  slti x0, x0, 21
  GATHERS TABLE_4K
  slti x0, x0, 0

  vsetvli t1, s11, e64, m8, tu, mu
  li a1, DATA_BASE + 0x100000
  vse64.v v16, (a1)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 12
leaves_4k:
  .set page, 0
  .rept 512
  .dword ((((TABLE >> 12) + (page % 256)) << 10) | PTE_LEAF)
  .set page, page + 1
  .endr
random_offsets:
  .set seed, 12345
  .rept 128
  .set seed, (seed * 1103515245 + 12345) & 0x7fffffff
  .dword (seed >> 3) & (TABLE_BYTES - 8)
  .endr
