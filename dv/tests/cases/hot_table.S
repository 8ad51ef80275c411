#include "common/test.h"

#define HOT_A (DATA_BASE + 0x10000)
#define HOT_B (DATA_BASE + 0x14000)
#define OLD (DATA_BASE + 0x18000)
#define SPARSE_A (DATA_BASE + 0x40000)
#define SPARSE_B (DATA_BASE + 0x60000)
#define PASSES 4

// One pass: sixteen gathers of the hot table, each beside a gather that
// touches sixteen (small) or sixty-four (large) new lines of the sparse area.
// s3 holds the hot base, s4 the sparse base, s5 the sparse bytes per gather.
.macro PASS
  mv a2, s4
  li t4, 16
2:
  vluxei64.v v16, (s3), v4
  vluxei64.v v20, (a2), v8
  vadd.vv v24, v16, v20
  add a2, a2, s5
  addi t4, t4, -1
  bnez t4, 2b
.endm

// The hot table at s3 with s6 bytes is measured from the second pass on in
// region n, with a0 and a1 naming it to the harness.
.macro HOT_AND_SPARSE n
  PASS
  mv a0, s3
  mv a1, s6
  slti x0, x0, \n
  .rept PASSES - 1
  PASS
  .endr
  slti x0, x0, 0
.endm

TEST_BEGIN
  li s11, -1
  csrr t2, vlenb

  // sizes of the build: a 1.5 KiB hot table and 64 KiB sparse area on the
  // large build, 384 B and 16 KiB on the small one
  vsetvli t1, s11, e64, m4, tu, mu
  li t3, 128
  la a0, hot_offsets_large
  la a1, sparse_offsets_large
  li s6, 1536
  li s7, 2048
  beq t2, t3, 1f
  la a0, hot_offsets_small
  la a1, sparse_offsets_small
  li s6, 384
  li s7, 512
1:
  vle64.v v4, (a0)
  vle64.v v8, (a1)
  slli s5, t1, 6

  // from an empty buffer
  li s3, HOT_A
  li s4, SPARSE_A
  HOT_AND_SPARSE 22

  // from a buffer full of old temporal lines: a table as large as the
  // buffer, gathered twice
  vsetvli t1, s11, e64, m4, tu, mu
  csrr t2, vlenb
  li t3, 128
  la a0, old_offsets_large
  beq t2, t3, 3f
  la a0, old_offsets_small
3:
  vle64.v v12, (a0)
  li t5, 2
4:
  li a1, OLD
  srli t3, s7, 9
5:
  vluxei64.v v16, (a1), v12
  addi a1, a1, 512
  addi t3, t3, -1
  bnez t3, 5b
  addi t5, t5, -1
  bnez t5, 4b
  li s3, HOT_B
  li s4, SPARSE_B
  HOT_AND_SPARSE 23

  li a1, DATA_BASE + 0x100000
  vse64.v v24, (a1)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
  // words of the hot table in a scrambled order
hot_offsets_large:
  .set i, 0
  .rept 64
  .dword ((i * 73 + 13) % 192) * 8
  .set i, i + 1
  .endr
hot_offsets_small:
  .set i, 0
  .rept 16
  .dword ((i * 29 + 5) % 48) * 8
  .set i, i + 1
  .endr
  // one word in each of the gather's lines, lines in a scrambled order
sparse_offsets_large:
  .set i, 0
  .rept 64
  .dword ((i * 37) % 64) * 64 + ((i * 5) % 8) * 8
  .set i, i + 1
  .endr
sparse_offsets_small:
  .set i, 0
  .rept 16
  .dword ((i * 7) % 16) * 64 + ((i * 5) % 8) * 8
  .set i, i + 1
  .endr
  // 512 bytes of the old table per gather
old_offsets_large:
  .set i, 0
  .rept 64
  .dword i * 8
  .set i, i + 1
  .endr
old_offsets_small:
  .set i, 0
  .rept 16
  .dword i * 32
  .set i, i + 1
  .endr
