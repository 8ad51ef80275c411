#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define SCATTER_AREA (DATA_BASE + 0x80000)
#define RESULTS (DATA_BASE + 0x100000)

// Indices of EEW ieew at EMUL ilmul from the pattern, kept below range and
// aligned to the data element, then an unordered and an ordered gather and
// an unordered and an ordered scatter at SEW sew and LMUL lmul.
.macro INDEXED sew, lmul, isew, ilmul, iload, ux, ox, sux, sox, unit, range
  vsetvli t1, s11, \isew, \ilmul, tu, mu
  la a0, source
  \iload v8, (a0)
  li t2, \range
  vand.vx v8, v8, t2
  vsetvli t1, s11, \sew, \lmul, tu, mu
  li a1, AREA
  \ux v16, (a1), v8
  \unit v16, (s2)
  addi s2, s2, 1024
  vmv.v.i v24, -1
  \ox v24, (a1), v8, v0.t
  \unit v24, (s2)
  addi s2, s2, 1024
  vadd.vi v16, v16, 3
  li a2, SCATTER_AREA
  \sux v16, (a2), v8
  vadd.vi v16, v16, 1
  \sox v16, (a2), v8, v0.t
  \ux v24, (a2), v8
  \unit v24, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  // initial contents of both areas
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v24, (a0)
  li a1, AREA
  li t3, 0
  li t4, 0x50000
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  vadd.vi v24, v24, 7
  add t3, t3, t1
  blt t3, t4, 1b

  // index EMUL equal to, above and below the data EMUL
  INDEXED e8, m1, e8, m1, vle8.v, vluxei8.v, vloxei8.v, vsuxei8.v, vsoxei8.v, vse8.v, 0xff
  INDEXED e8, m1, e16, m2, vle16.v, vluxei16.v, vloxei16.v, vsuxei16.v, vsoxei16.v, vse8.v, 0x3fff
  INDEXED e8, mf2, e64, m4, vle64.v, vluxei64.v, vloxei64.v, vsuxei64.v, vsoxei64.v, vse8.v, 0xffff
  INDEXED e16, m2, e8, m1, vle8.v, vluxei8.v, vloxei8.v, vsuxei8.v, vsoxei8.v, vse16.v, 0xfe
  INDEXED e32, m4, e16, m2, vle16.v, vluxei16.v, vloxei16.v, vsuxei16.v, vsoxei16.v, vse32.v, 0x7ffc
  INDEXED e64, m8, e8, m1, vle8.v, vluxei8.v, vloxei8.v, vsuxei8.v, vsoxei8.v, vse64.v, 0xf8
  INDEXED e64, m1, e32, mf2, vle32.v, vluxei32.v, vloxei32.v, vsuxei32.v, vsoxei32.v, vse64.v, 0x3fff8
  INDEXED e32, m1, e64, m2, vle64.v, vluxei64.v, vloxei64.v, vsuxei64.v, vsoxei64.v, vse32.v, 0xfffc
  INDEXED e16, mf4, e32, mf2, vle32.v, vluxei32.v, vloxei32.v, vsuxei32.v, vsoxei32.v, vse16.v, 0x1fffe
  INDEXED e8, m4, e16, m8, vle16.v, vluxei16.v, vloxei16.v, vsuxei16.v, vsoxei16.v, vse8.v, 0xffff
  INDEXED e64, m4, e64, m4, vle64.v, vluxei64.v, vloxei64.v, vsuxei64.v, vsoxei64.v, vse64.v, 0x3fff8

  // 64-bit indices that wrap below the base
  vsetvli t1, s11, e64, m2, tu, mu
  la a0, source
  vle64.v v8, (a0)
  li t2, 0xfff8
  vand.vx v8, v8, t2
  vrsub.vi v8, v8, 0
  li a1, AREA + 0x20000
  vluxei64.v v16, (a1), v8
  vse64.v v16, (s2)
  addi s2, s2, 1024

  // destination equal to the index register
  vsetvli t1, s11, e32, m1, tu, mu
  vle32.v v8, (a0)
  li t2, 0x3ffc
  vand.vx v8, v8, t2
  vluxei32.v v8, (a1), v8
  vse32.v v8, (s2)
  addi s2, s2, 256

  // nonzero vstart on a gather and a scatter
  vsetvli t1, s11, e16, m2, tu, mu
  vle16.v v8, (a0)
  li t2, 0x1ffe
  vand.vx v8, v8, t2
  vmv.v.i v16, 1
  li t2, 3
  csrw vstart, t2
  vloxei16.v v16, (a1), v8
  vse16.v v16, (s2)
  addi s2, s2, 1024
  li t2, 2
  csrw vstart, t2
  vsoxei16.v v16, (s2), v8
  li t2, 0x2000
  add s2, s2, t2

  // page fault at element 5 and access fault at element 3
  vsetvli t1, s11, e64, m2, tu, mu
  la a0, fault_index
  vle64.v v8, (a0)
  vmv.v.i v16, 2
  li a1, AREA
  vluxei64.v v16, (a1), v8
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 5)
  vse64.v v16, (s2)
  addi s2, s2, 1024
  addi a0, a0, 64
  vle64.v v8, (a0)
  vsoxei64.v v16, (a1), v8
  EXPECT_TRAPS(4, 2)
  EXPECT_CAUSE(5, CAUSE_STORE_ACCESS)
  EXPECT_VSTART(6, 3)

  // indexed segments
  vsetvli t1, s11, e16, m1, tu, mu
  la a0, source
  vle16.v v8, (a0)
  li t2, 0x3ff8
  vand.vx v8, v8, t2
  vsetvli t1, s11, e32, m2, tu, mu
  vluxseg3ei16.v v16, (a1), v8
  vse32.v v20, (s2)
  addi s2, s2, 1024
  vsetvli t1, s11, e8, mf2, tu, mu
  vloxseg4ei16.v v16, (a1), v8, v0.t
  vsuxseg4ei16.v v16, (s2), v8
  li t2, 0x10000
  add s2, s2, t2
  vsetvli t1, s11, e64, m1, tu, mu
  vle64.v v8, (a0)
  li t2, 0xfff8
  vand.vx v8, v8, t2
  vluxseg8ei64.v v16, (a1), v8
  vsoxseg2ei64.v v22, (s2), v8
  li t2, 0x10000
  add s2, s2, t2
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
  PATTERN_BYTES(1024, 53, 201)
fault_index:
  .dword 0, 8, 16, 24, 32, FAULT_INVALID_PAGE - AREA, 48, 56
  .dword 64, 72, 80, ACCESS_FAULT_PAGE - AREA, 96, 104, 112, 120
