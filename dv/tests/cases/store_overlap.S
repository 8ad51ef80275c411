#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Distinct values in every element of v8 at the current SEW and LMUL
.macro DISTINCT step
  vid.v v8
  li t2, \step
  vmul.vx v8, v8, t2
  vadd.vi v8, v8, 9
.endm

// Strided stores whose elements write the same bytes. The memory left
// behind is the last element's whether or not the elements were merged, so
// these rely on the harness counting the strobes of every byte.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  li x11, 0
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // stride zero through x11, 16 elements at LMUL 1
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  li a0, AREA
  vsse32.v v8, (a0), x11
  vsetivli t1, 16, e64, m1, tu, mu
  DISTINCT 0x0102030405
  li a0, AREA + 0x40
  vsse64.v v8, (a0), x11
  vsetivli t1, 16, e16, m1, tu, mu
  DISTINCT 0x0101
  li a0, AREA + 0x80
  vsse16.v v8, (a0), x11
  vsetivli t1, 16, e8, m1, tu, mu
  DISTINCT 7
  li a0, AREA + 0xc0
  vsse8.v v8, (a0), x11

  // stride zero at VLMAX of larger groups, unmasked and masked
  vsetvli t1, s11, e32, m4, tu, mu
  DISTINCT 0x00010001
  li a0, AREA + 0x104
  vsse32.v v8, (a0), x11
  vsetvli t1, s11, e64, m8, tu, mu
  DISTINCT 0x0100000001
  li a0, AREA + 0x148
  vsse64.v v8, (a0), x11
  li a0, AREA + 0x188
  vsse64.v v8, (a0), x11, v0.t
  vsetvli t1, s11, e16, m2, tu, mu
  DISTINCT 0x0301
  li a0, AREA + 0x1c2
  vsse16.v v8, (a0), x11, v0.t

  // stride zero encoded as x0
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  li a0, AREA + 0x200
  vsse32.v v8, (a0), zero

  // strided segments whose stride is below the segment size, so a field of
  // one segment writes the bytes of a field of the next
  vsetivli t1, 16, e32, m1, tu, mu
  DISTINCT 0x01010101
  vadd.vi v9, v8, 1
  li a0, AREA + 0x400
  li a2, 4
  vssseg2e32.v v8, (a0), a2
  vsetivli t1, 8, e64, m1, tu, mu
  DISTINCT 0x0102030405
  vadd.vi v9, v8, 1
  vadd.vi v10, v8, 2
  li a0, AREA + 0x500
  li a2, 8
  vssseg3e64.v v8, (a0), a2
  vsetivli t1, 12, e16, m1, tu, mu
  DISTINCT 0x0101
  vadd.vi v9, v8, 1
  vadd.vi v10, v8, 2
  vadd.vi v11, v8, 3
  li a0, AREA + 0x600
  vssseg4e16.v v8, (a0), x11

  // two stores of the same bytes back to back
  vsetivli t1, 8, e64, m1, tu, mu
  DISTINCT 0x0102030405
  vadd.vi v9, v8, 3
  li a0, AREA + 0x700
  vse64.v v8, (a0)
  vse64.v v9, (a0)

  // every stored area read back
  vsetvli t1, s11, e8, m8, tu, mu
  li a0, AREA
  vle8.v v16, (a0)
  vse8.v v16, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
