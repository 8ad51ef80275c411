#include "common/test.h"

// A late writer whose destination is overwritten at once by a fast one,
// followed by enough fast writes to cycle the whole free list. The late
// result must never land in a register that was handed out again.
.macro LATE_THEN_MOVE late
  \late
  vmv1r.v v8, v0
  vadd.vv v10, v11, v12
  vadd.vv v12, v10, v13
  vadd.vv v13, v12, v11
  vadd.vv v14, v13, v10
  vadd.vv v15, v14, v12
  vadd.vv v16, v15, v13
  vadd.vv v17, v16, v14
  vadd.vv v18, v17, v15
  vadd.vv v19, v18, v16
  vadd.vv v20, v19, v17
  vadd.vv v21, v20, v18
  vadd.vv v22, v21, v19
  vadd.vv v23, v22, v20
  vadd.vv v24, v23, v21
  vadd.vv v25, v24, v22
  vadd.vv v26, v25, v23
.endm

TEST_BEGIN
  la a0, source
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v0, (a0)
  vle8.v v8, (a0)
  vle8.v v16, (a0)
  vle8.v v24, (a0)
  li s4, 0x1234567
  li s2, DATA_BASE + 0x100000

  .irp sew, e8, e16, e32, e64
  vsetvli t1, t0, \sew, m1, tu, mu
  LATE_THEN_MOVE "vdiv.vv v8, v9, v1"
  LATE_THEN_MOVE "vdivu.vx v8, v9, s4"
  LATE_THEN_MOVE "vremu.vv v8, v10, v2"
  LATE_THEN_MOVE "vmul.vv v8, v9, v1"
  LATE_THEN_MOVE "vmacc.vx v8, s4, v9"
  .endr

  // The same at LMUL 8, where every register of the group is replaced
  vsetvli t1, t0, e64, m8, tu, mu
  vdiv.vv v8, v16, v0
  vmv8r.v v8, v24
  vadd.vv v16, v24, v0
  vadd.vv v24, v16, v0
  vadd.vv v16, v24, v8
  vse64.v v16, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 5)
