#include "common/test.h"

// Reductions whose scalar destination lies inside the vs2 group or equals
// vs1. Every micro-op must read the sources as they were before the
// instruction.
TEST_BEGIN
  la a0, source
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v0, (a0)
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  vle8.v v24, (a0)

  .irp sew, e8, e16, e32, e64
  vsetvli t1, t0, \sew, m8, tu, mu
  vredsum.vs v9, v8, v1
  vredxor.vs v15, v8, v15
  vredmax.vs v17, v16, v17
  vredminu.vs v24, v24, v24
  vredsum.vs v10, v8, v9, v0.t
  .endr

  .irp sew, e8, e16, e32
  vsetvli t1, t0, \sew, m4, tu, mu
  vwredsum.vs v9, v8, v9
  vwredsumu.vs v12, v12, v1
  .endr

  // vl below VLMAX, and vl = 0, which writes nothing
  li t2, 37
  vsetvli t1, t2, e16, m8, tu, mu
  vredsum.vs v11, v8, v11
  vsetivli t1, 0, e16, m8, tu, mu
  vredsum.vs v12, v8, v1
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 5)
