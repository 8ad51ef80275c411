#include "common/test.h"

// The hint slti x0, x0, N opens measured region N in kok_sim, and N = 0
// closes it.
#define MARK(n) slti x0, x0, n

#define ELEMENTS 4096

// The axpy kernel with vadd.vv in place of vmacc.vx, so the load and store
// pipeline can be measured before the multiplier exists. The loop alternates between
// two pairs of register groups and loads the next strip before the vmacc
// of the current one, so loads overlap the add and the store.
TEST_BEGIN
  li a0, 0x9e3779b97f4a7c15
  la a1, x_values
  la a2, y_values
  mv a4, a2
  li a3, ELEMENTS
  vsetvli t0, a3, e64, m8, ta, ma
  slli t1, t0, 3
  slli t2, t0, 1
  divu a5, a3, t2

  MARK(1)
  vle64.v v0, (a1)
  add a1, a1, t1
  vle64.v v8, (a2)
  add a2, a2, t1

loop:
  vle64.v v16, (a1)
  add a1, a1, t1
  vle64.v v24, (a2)
  add a2, a2, t1
  vadd.vv v8, v8, v0
  vse64.v v8, (a4)
  add a4, a4, t1
  addi a5, a5, -1
  beqz a5, last
  vle64.v v0, (a1)
  add a1, a1, t1
  vle64.v v8, (a2)
  add a2, a2, t1
  vadd.vv v24, v24, v16
  vse64.v v24, (a4)
  add a4, a4, t1
  j loop

last:
  vadd.vv v24, v24, v16
  vse64.v v24, (a4)
  MARK(0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
x_values:
  .set value_index, 0
  .rept ELEMENTS
  .dword value_index * 0x10003 + 0x123456789
  .set value_index, value_index + 1
  .endr
y_values:
  .set value_index, 0
  .rept ELEMENTS
  .dword value_index * 0x7fff1 + 0xfedcba987
  .set value_index, value_index + 1
  .endr
