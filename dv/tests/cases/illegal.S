#include "common/test.h"

#define RESULTS (DATA_BASE + 0x100000)

TEST_BEGIN
  li s2, RESULTS
  li s11, -1
  vsetvli t1, s11, e32, m2, tu, mu
  la a0, source
  vle32.v v2, (a0)
  vle32.v v4, (a0)
  vmv.v.i v6, 1
  vmv.v.i v0, 5

  // reserved encodings and floating point
  .word 0xfc000057            // OPIVV funct6 111111
  .word 0x02221357            // vfadd.vv v6, v2, v4
  .word 0x5e120357            // vmv.v.v with vs2 = 1
  .word 0x0e220357            // vrsub.vv
  .word 0x402025d7            // vmv.x.s with vm = 0
  .word 0x12056307            // vle32.v with mew set
  .word 0x02057107            // vle64.v v2 at EMUL 4, group not aligned
  EXPECT_TRAPS(2, 7)

  // misaligned register groups and forbidden overlaps
  vadd.vv v6, v3, v4
  vadd.vv v7, v2, v4
  vadd.vx v6, v2, t0, v0.t
  vadd.vv v0, v2, v4, v0.t
  vle32.v v0, (a0), v0.t
  vmerge.vvm v0, v2, v4, v0
  vsetvli t1, s11, e8, m4, tu, mu
  vle16.v v4, (a0)
  vle64.v v8, (a0)
  EXPECT_TRAPS(3, 14)

  // nonzero vstart on arithmetic and scalar moves
  vsetvli t1, s11, e32, m2, tu, mu
  csrwi vstart, 2
  vadd.vv v6, v2, v4
  csrwi vstart, 1
  vmv.x.s a1, v2
  csrwi vstart, 3
  vmv.v.i v6, 9
  EXPECT_TRAPS(4, 17)
  vse32.v v6, (s2)

  // vill set by an unsupported vtype
  li t2, 0x20
  vsetvl t1, s11, t2
  vadd.vv v6, v2, v4
  vle32.v v6, (a0)
  vse32.v v6, (s2)
  vmv.x.s a1, v2
  EXPECT_TRAPS(5, 21)

  // state after the traps
  vsetvli t1, s11, e32, m2, tu, mu
  vse32.v v6, (s2)
  vmv.x.s a1, v6
  sd a1, 8(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 11)
