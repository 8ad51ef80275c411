#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define AREA (DATA_BASE + 0x40000)

// Gathers and scatters with no active element access no memory, so region
// 27 must see no AR or AW. The indices and strides point at the pages with
// A clear, read-only and invalid, so an access would also trap. Region 28
// runs the same gather with one active element and must access memory.
.macro QUIET_INDEXED sew, lmul, index
  vsetvli t1, s11, \sew, \lmul, tu, mu
  vluxei\index\().v v16, (a1), v8, v0.t
  vloxei\index\().v v16, (a1), v8, v0.t
  vsuxei\index\().v v16, (a1), v8, v0.t
  vsoxei\index\().v v16, (a1), v8, v0.t
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS

  // offsets into the three fault pages at every index EEW
  vsetvli t1, s11, e64, m8, tu, mu
  vid.v v8
  li t2, 8
  vmul.vx v8, v8, t2
  li t2, 0x2ff8
  vand.vx v8, v8, t2
  vmv.v.i v16, 7
  vmv.v.i v24, -2
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li a1, FAULT_NOA_PAGE
  li a2, 4104

  slti x0, x0, 27
  QUIET_INDEXED e64, m4, 64
  QUIET_INDEXED e32, m2, 64
  QUIET_INDEXED e8, mf2, 64
  QUIET_INDEXED e32, m4, 32
  QUIET_INDEXED e16, m2, 32
  QUIET_INDEXED e64, m8, 16
  QUIET_INDEXED e16, m1, 16
  QUIET_INDEXED e8, m1, 8
  QUIET_INDEXED e64, m8, 8

  // strided and fault-only-first with every element masked off
  vsetvli t1, s11, e32, m4, tu, mu
  vlse32.v v16, (a1), a2, v0.t
  vsse32.v v16, (a1), a2, v0.t
  vle32ff.v v16, (a1), v0.t
  vsetvli t1, s11, e64, m1, tu, mu
  vlse64.v v16, (a1), zero, v0.t
  vsse64.v v16, (a1), zero, v0.t

  // mask bits set only in the tail
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, -1
  vsetivli t1, 2, e8, m1, tu, mu
  vmv.v.i v0, 0
  vsetivli t1, 16, e64, m4, tu, mu
  vluxei64.v v16, (a1), v8, v0.t
  vsoxei64.v v24, (a1), v8, v0.t

  // vl of zero, and vstart equal to vl, unmasked
  vsetivli t1, 0, e64, m4, tu, mu
  vluxei64.v v16, (a1), v8
  vsoxei64.v v24, (a1), v8
  vsetivli t1, 5, e32, m2, tu, mu
  csrwi vstart, 5
  vloxei64.v v16, (a1), v8
  csrwi vstart, 5
  vsuxei64.v v24, (a1), v8
  slti x0, x0, 0
  EXPECT_TRAPS(1, 0)

  // the same gather with only element 1 active reads the read-only page
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li t2, 2
  vmv.s.x v0, t2
  li t2, 4096
  vsetvli t1, s11, e64, m8, tu, mu
  vadd.vx v8, v8, t2
  slti x0, x0, 28
  vsetvli t1, s11, e64, m4, tu, mu
  vluxei64.v v16, (a1), v8, v0.t
  slti x0, x0, 0
  EXPECT_TRAPS(2, 0)

  vsetvli t1, s11, e64, m8, tu, mu
  vse64.v v16, (s2)
  li t2, 1024
  add s2, s2, t2
  vse64.v v24, (s2)
  TEST_PASS
