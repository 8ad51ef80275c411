#include "common/test.h"

// The core reads vxsat right after an instruction that saturates. The
// harness checks each read against the OR of the resp_vxsat bits.
TEST_BEGIN
  la a0, source
  li t0, -1
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v8, (a0)
  vle8.v v16, (a0)

  // 0x7f + 0x7f saturates at SEW 8
  vsetvli t1, t0, e8, m1, tu, mu
  vmv.v.i v1, 0
  li t2, 0x7f
  vmv.v.x v2, t2
  vsadd.vv v3, v2, v2
  csrr a1, vxsat
  li t3, 1
  bne a1, t3, fail
  csrwi vxsat, 0

  // No saturation, and vxsat stays clear
  vsadd.vv v3, v1, v2
  csrr a1, vxsat
  bnez a1, fail

  // Saturation in the last element of an LMUL 8 group only, after a long
  // dependent chain
  vsetvli t1, t0, e16, m8, tu, mu
  vmv.v.i v16, 0
  vadd.vv v16, v16, v16
  vadd.vv v16, v16, v16
  addi t2, t1, -1
  vsetvli t1, t0, e16, m8, tu, mu
  li t3, 0x7fff
  vmv.s.x v24, t3
  vslideup.vx v16, v24, t2
  vsadd.vv v24, v16, v16
  csrr a1, vxsat
  li t3, 1
  bne a1, t3, fail
  csrwi vxsat, 0

  // Every saturating kind, each read at once
  vsetvli t1, t0, e32, m2, tu, mu
  vsaddu.vv v2, v8, v8
  csrr a1, vxsat
  csrwi vxsat, 0
  vssub.vv v2, v8, v10
  csrr a1, vxsat
  csrwi vxsat, 0
  vssubu.vx v2, v8, t3
  csrr a1, vxsat
  csrwi vxsat, 0
  vsmul.vv v2, v8, v10
  csrr a1, vxsat
  csrwi vxsat, 0
  vnclip.wi v2, v8, 1
  csrr a1, vxsat
  csrwi vxsat, 0
  vnclipu.wx v2, v8, x0
  csrr a1, vxsat
  csrr a2, vcsr
  TEST_PASS

fail:
  TEST_FAIL(1)

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 5)
