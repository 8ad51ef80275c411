#include "common/test.h"

#define BINS (DATA_BASE + 0x20000)
#define RESULTS (DATA_BASE + 0x100000)

// Byte histogram over 256 bins of 64 bits: gather the bins of a chunk, add
// one, scatter them back in element order. Repeated bytes in a chunk keep the
// count of their last element, as the ordered scatter defines. Each chunk
// gathers lines that the previous chunk's scatter may still be writing.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  li a1, BINS

  // clear the bins
  vsetvli t1, s11, e64, m8, tu, mu
  vmv.v.i v24, 0
  li t3, 0
  li t4, 2048
1:
  add a2, a1, t3
  vse64.v v24, (a2)
  slli t2, t1, 3
  add t3, t3, t2
  blt t3, t4, 1b

  // chunks of VLMAX samples at SEW 64, 64 bins
  la a0, samples
  li t4, 2048
2:
  vsetvli t1, t4, e16, m2, tu, mu
  vle16.v v4, (a0)
  vsll.vi v4, v4, 3
  li t2, 0x1f8
  vand.vx v4, v4, t2
  vsetvli t1, t4, e64, m8, tu, mu
  vluxei16.v v16, (a1), v4
  vadd.vi v16, v16, 1
  vsoxei16.v v16, (a1), v4
  slli t2, t1, 1
  add a0, a0, t2
  sub t4, t4, t1
  bnez t4, 2b

  // 256 bins with a masked update
  la a0, samples
  li t4, 2048
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li t2, 0x5a
  vmv.v.x v0, t2
3:
  vsetvli t1, t4, e16, m2, tu, mu
  vle16.v v4, (a0)
  li t2, 0x7f8
  vand.vx v4, v4, t2
  vsetvli t1, t4, e64, m8, tu, mu
  vluxei16.v v16, (a1), v4
  vadd.vi v16, v16, 2
  vsoxei16.v v16, (a1), v4, v0.t
  slli t2, t1, 1
  add a0, a0, t2
  sub t4, t4, t1
  bgtz t4, 3b

  vsetvli t1, s11, e8, m8, tu, mu
  li t3, 0
  li t4, 2048
4:
  add a2, a1, t3
  vle8.v v24, (a2)
  vse8.v v24, (s2)
  add s2, s2, t1
  add t3, t3, t1
  blt t3, t4, 4b
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
  // a few bins far more often than the rest, repeated within every chunk
samples:
  .set i, 0
  .rept 4096
  .byte ((i * i * 5 + i * 3) >> 3) & 0x3f
  .set i, i + 1
  .endr
