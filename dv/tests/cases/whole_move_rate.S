#include "common/test.h"

// The hint slti x0, x0, N opens measured region N in kok_sim, and N = 0
// closes it. The harness waits for the unit to go idle at every mark.
#define MARK(n) slti x0, x0, n

// vmv<nr>r.v with a reserved register count or with vm clear
#define WHOLE_MOVE(vd, vs2, count, vm) \
  .word (0x27 << 26) | ((vm) << 25) | ((vs2) << 20) | (((count) - 1) << 15) | (3 << 12) | ((vd) << 7) | 0x57

.macro STORE_ALL
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v0, (s2)
  add s2, s2, t1
  vse8.v v8, (s2)
  add s2, s2, t1
  vse8.v v16, (s2)
  add s2, s2, t1
  vse8.v v24, (s2)
  add s2, s2, t1
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  la a0, source
  vle8.v v0, (a0)
  add a1, a0, t1
  vle8.v v8, (a1)
  add a1, a1, t1
  vle8.v v16, (a1)
  add a1, a1, t1
  vle8.v v24, (a1)

  // FIGURE
  // An LMUL=8 vadd.vv and a vmv8r.v, each alone, from the first issue to
  // the last register write
  vsetvli t1, t0, e64, m8, ta, ma
  MARK(3)
  vadd.vv v16, v8, v24
  MARK(4)
  vmv8r.v v24, v8
  MARK(0)
  STORE_ALL

  // DATA
  // every count, under every SEW and LMUL and with vl of zero, each
  // followed by work that reads the copy
  vsetvli t1, t0, e8, mf8, tu, mu
  vmv1r.v v3, v17
  vmv2r.v v6, v20
  vsetivli t1, 0, e32, m4, tu, mu
  vmv4r.v v12, v24
  vmv8r.v v16, v0
  vsetvli t1, t0, e16, m2, tu, mu
  vadd.vv v2, v6, v12
  vsetvli t1, t0, e64, m1, tu, mu
  vmv1r.v v31, v3
  vmv1r.v v30, v31
  vmv2r.v v28, v30
  vmv4r.v v24, v28
  vmv8r.v v8, v24
  vxor.vv v1, v8, v15
  STORE_ALL

  // a move onto itself, moves that chain through each other, and a move
  // between two writes of its source
  vsetvli t1, t0, e8, m4, tu, mu
  vmv4r.v v4, v4
  vmv2r.v v0, v2
  vmv2r.v v2, v0
  vadd.vi v16, v16, 1
  vmv8r.v v0, v16
  vadd.vi v16, v16, 1
  vmv1r.v v9, v16
  vmv4r.v v20, v8
  STORE_ALL

  // one move from each of many sources, to fill the queues
  vmv1r.v v1, v8
  vmv1r.v v2, v9
  vmv1r.v v3, v10
  vmv1r.v v4, v11
  vmv1r.v v5, v12
  vmv1r.v v6, v13
  vmv1r.v v7, v14
  vmv2r.v v10, v16
  vmv2r.v v12, v18
  vmv2r.v v14, v20
  vmv4r.v v24, v0
  vmv8r.v v16, v0
  STORE_ALL
  EXPECT_TRAPS(1, 0)

  // ILLEGAL
  // misaligned groups, a reserved count and vm clear, each followed by a
  // move that must run
  vmv2r.v v1, v2
  vmv1r.v v1, v2
  vmv4r.v v4, v6
  vmv4r.v v4, v8
  vmv8r.v v8, v4
  vmv8r.v v8, v16
  WHOLE_MOVE(4, 8, 3, 1)
  vmv2r.v v4, v26
  WHOLE_MOVE(2, 4, 2, 0)
  vmv2r.v v2, v28
  EXPECT_TRAPS(2, 5)
  STORE_ALL
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(4096, 37, 5)
