#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Fully masked gathers and scatters access no memory, so region 24 must see
// no AXI transaction. Their indices point at pages that would fault.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  vsetvli t1, s11, e64, m8, tu, mu
  la a0, fault_offsets
  vle64.v v8, (a0)
  vmv.v.i v16, 7
  vsetvli t1, s11, e8, m1, tu, mu
  vmv.v.i v0, 0
  li a1, AREA

  slti x0, x0, 24
  vsetvli t1, s11, e64, m8, tu, mu
  vluxei64.v v16, (a1), v8, v0.t
  vloxei64.v v16, (a1), v8, v0.t
  vsuxei64.v v16, (a1), v8, v0.t
  vsoxei64.v v16, (a1), v8, v0.t
  vsetvli t1, s11, e16, m2, tu, mu
  vluxei64.v v16, (a1), v8, v0.t
  vluxseg4ei64.v v16, (a1), v8, v0.t
  vlse16.v v16, (a1), t1, v0.t
  vsetvli t1, s11, e32, m4, tu, mu
  vle32.v v16, (a1), v0.t
  vse32.v v16, (a1), v0.t
  slti x0, x0, 0

  vsetvli t1, s11, e64, m8, tu, mu
  vse64.v v16, (s2)
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
fault_offsets:
  .set i, 0
  .rept 128
  .dword FAULT_INVALID_PAGE - AREA + (i % 3) * (FAULT_NOA_PAGE - FAULT_INVALID_PAGE)
  .set i, i + 1
  .endr
