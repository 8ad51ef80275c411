#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define PAGES 0x801e0000

// Distinct values in every element of v8 at the current SEW and LMUL
.macro DISTINCT step
  vid.v v8
  li t2, \step
  vmul.vx v8, v8, t2
  vadd.vi v8, v8, 9
.endm

// Strided stores with strides below the element size, so each element
// overwrites part of the one before. Spike has no misaligned vector
// accesses, so the model alone gives the expected memory.
TEST_BEGIN
  li s11, -1
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // stride one, 16 elements at LMUL 1
  li x11, 1
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  li a0, AREA
  vsse32.v v8, (a0), x11
  vsetivli t1, 16, e64, m1, tu, mu
  DISTINCT 0x0102030405
  li a0, AREA + 0x40
  vsse64.v v8, (a0), x11

  // strides of -1, 2 and 3
  li x11, -1
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  li a0, AREA + 0xbc
  vsse32.v v8, (a0), x11
  li x11, 2
  vsetivli t1, 16, e64, m1, tu, mu
  DISTINCT 0x0102030405
  li a0, AREA + 0xc0
  vsse64.v v8, (a0), x11
  li x11, 3
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  li a0, AREA + 0x100
  vsse32.v v8, (a0), x11

  // stride one over a line boundary and over a 4K page boundary, at VLMAX
  // of larger groups, unmasked and masked
  li x11, 1
  vsetvli t1, s11, e32, m4, tu, mu
  DISTINCT 0x00010001
  li a0, AREA + 0x17e
  vsse32.v v8, (a0), x11
  li a0, AREA + 0x2fe
  vsse32.v v8, (a0), x11, v0.t
  vsetvli t1, s11, e64, m2, tu, mu
  DISTINCT 0x0100000001
  li a0, PAGES + PAGE_SIZE - 13
  vsse64.v v8, (a0), x11

  // strided segments with a stride of one and two
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  vadd.vi v9, v8, 1
  li a0, AREA + 0x400
  vssseg2e32.v v8, (a0), x11
  li x11, 2
  vsetivli t1, 8, e64, m1, tu, mu
  DISTINCT 0x0102030405
  vadd.vi v9, v8, 1
  vadd.vi v10, v8, 2
  li a0, AREA + 0x440
  vssseg3e64.v v8, (a0), x11
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
