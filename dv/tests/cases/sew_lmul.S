#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

// One vtype and vl step: load, add, store unmasked and then masked.
// s5 holds vtype, s6 VLMAX, a2 the AVL, s2 the result pointer.
.macro STEP vsew, load, store
  li t0, -1
  vsetvl t1, t0, s5
  vmv.v.i v24, -7
  vmv.v.i v16, 3
  vsetvl t1, a2, s5
  la a0, source_a
  la a1, source_b
  \load v8, (a0)
  \load v16, (a1)
  vadd.vv v24, v8, v16
  \store v24, (s2)
  sll t2, s6, \vsew
  add s2, s2, t2
  \load v8, (a1), v0.t
  vadd.vv v24, v8, v16, v0.t
  vadd.vi v24, v24, 5, v0.t
  \store v24, (s2), v0.t
  \store v8, (s2)
  add s2, s2, t2
.endm

// Every legal LMUL of one SEW, with vl 0, 1, 3, VLMAX/2+1, VLMAX-1 and VLMAX
.macro SWEEP vsew, load, store, codes
  la s3, \codes
1:
  lb s4, 0(s3)
  bltz s4, 3f
  li t0, \vsew << 3
  or s5, s4, t0
  li t0, -1
  vsetvl s6, t0, s5
  li s8, 0
2:
  li a2, 0
  beqz s8, 4f
  li a2, 1
  li t0, 1
  beq s8, t0, 4f
  li a2, 3
  li t0, 2
  beq s8, t0, 4f
  srli a2, s6, 1
  addi a2, a2, 1
  li t0, 3
  beq s8, t0, 4f
  addi a2, s6, -1
  li t0, 4
  beq s8, t0, 4f
  mv a2, s6
4:
  // odd steps use the agnostic policies
  andi t0, s8, 1
  slli t0, t0, 6
  or s5, s5, t0
  slli t0, t0, 1
  or s5, s5, t0
  STEP \vsew, \load, \store
  andi s5, s5, 0x3f
  addi s8, s8, 1
  li t0, 6
  blt s8, t0, 2b
  addi s3, s3, 1
  j 1b
3:
.endm

TEST_BEGIN
  li s2, RESULTS
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  la t2, mask_pattern
  vle8.v v0, (t2)

  SWEEP 0, vle8.v, vse8.v, codes_e8
  SWEEP 1, vle16.v, vse16.v, codes_e16
  SWEEP 2, vle32.v, vse32.v, codes_e32
  SWEEP 3, vle64.v, vse64.v, codes_e64
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .data
// vlmul codes, mf8 to m8 where SEW allows
codes_e8:
  .byte 5, 6, 7, 0, 1, 2, 3, -1
codes_e16:
  .byte 6, 7, 0, 1, 2, 3, -1
codes_e32:
  .byte 7, 0, 1, 2, 3, -1
codes_e64:
  .byte 0, 1, 2, 3, -1

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source_a:
  PATTERN_BYTES(1024, 37, 11)
source_b:
  PATTERN_BYTES(1024, 53, 200)
