#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Ordered and unordered scatters whose indices repeat inside one line, so
// the highest active element of each address must remain, then a gather of
// the same line while the scatter may still be draining.
.macro DUPLICATES sew, lmul, unit, store, load, index_table
  vsetvli t1, s11, e16, m4, tu, mu
  la a0, \index_table
  vle16.v v8, (a0)
  vsetvli t1, s11, \sew, \lmul, tu, mu
  la a0, source
  \unit v16, (a0)
  li a1, AREA
  \store v16, (a1), v8
  \load v24, (a1), v8
  \unit v24, (s2)
  addi s2, s2, 1024
  vadd.vi v16, v16, 9
  \store v16, (a1), v8, v0.t
  \load v24, (a1), v8
  \unit v24, (s2)
  addi s2, s2, 1024
.endm

TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)

  DUPLICATES e64, m8, vle64.v, vsoxei16.v, vluxei16.v, line_indices_8
  DUPLICATES e32, m8, vle32.v, vsoxei16.v, vloxei16.v, line_indices_4
  DUPLICATES e16, m4, vle16.v, vsoxei16.v, vluxei16.v, line_indices_2
  DUPLICATES e8, m2, vle8.v, vsoxei16.v, vluxei16.v, line_indices_1
  DUPLICATES e64, m8, vle64.v, vsuxei16.v, vluxei16.v, line_indices_8
  DUPLICATES e32, m8, vle32.v, vsuxei16.v, vloxei16.v, line_indices_4

  // histogram bins: read, add one, write back with repeated bins
  vsetvli t1, s11, e64, m8, tu, mu
  vle64.v v24, (a1)
  vse64.v v24, (s2)
  addi s2, s2, 1024
  li t3, 4
1:
  vsetvli t1, s11, e16, m4, tu, mu
  la a0, line_indices_8
  vle16.v v8, (a0)
  vsetvli t1, s11, e64, m8, tu, mu
  vluxei16.v v16, (a1), v8
  vadd.vi v16, v16, 1
  vsoxei16.v v16, (a1), v8
  addi t3, t3, -1
  bnez t3, 1b
  vle64.v v24, (a1)
  vse64.v v24, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(1024, 37, 11)
  // byte offsets inside lines 0 to 2, many repeated, in every order
line_indices_8:
  .rept 16
  .hword 0, 8, 0, 56, 8, 64, 0, 120, 64, 64, 8, 16, 128, 0, 56, 8
  .endr
line_indices_4:
  .rept 16
  .hword 4, 4, 60, 0, 4, 68, 124, 60, 0, 0, 4, 8, 64, 4, 60, 12
  .endr
line_indices_2:
  .rept 16
  .hword 2, 62, 2, 0, 64, 2, 62, 62, 0, 2, 126, 6, 2, 2, 64, 0
  .endr
line_indices_1:
  .rept 16
  .hword 1, 63, 1, 1, 0, 64, 63, 1, 127, 0, 1, 2, 3, 1, 63, 0
  .endr
