#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)
#define SCRATCH (DATA_BASE + 0x180000)

// Narrowing shifts and clips between single-width work. Each destination is
// rewritten in full before it is read again.
TEST_BEGIN
  li s2, RESULTS
  li s3, SCRATCH
  li s11, -1
  vsetvli t1, s11, e32, m2, tu, mu
  la a0, source
  vle32.v v2, (a0)
  vle32.v v4, (a0)
  vmv.v.i v6, 1
  vmv.v.i v8, 2
  li t2, 12

  vmul.vv v6, v2, v4
  vadd.vv v10, v2, v4
  vse32.v v10, (s2)
  addi s2, s2, 256
  vid.v v8
  vmseq.vv v8, v2, v4
  vsub.vv v10, v10, v2
  vse32.v v10, (s2)
  addi s2, s2, 256
  vnsrl.wv v8, v4, v2
  vdivu.vv v6, v2, v4
  vsaddu.vv v6, v2, v4
  vnclipu.wv v8, v4, v2

  // rewrite the destinations and carry on
  vsetvli t1, s11, e32, m8, tu, mu
  vmv.v.i v8, 0
  vsetvli t1, s11, e32, m2, tu, mu
  vmv.v.i v6, -2
  vxor.vv v6, v6, v10
  vse32.v v6, (s2)
  vmv.x.s a1, v6
  sd a1, 256(s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 11)
