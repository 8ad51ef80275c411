#include "common/test.h"
#include "common/arith.h"

.macro COMPARES sew, lmul
  SOURCES \sew, \lmul
  RES_VV vmseq.vv, 8
  RES_VX vmseq.vx, 8
  RES_VI vmseq.vi, 8, -1, 0
  RES_VV vmsne.vv, 8
  RES_VX vmsne.vx, 8
  RES_VI vmsne.vi, 8, 15, -16
  RES_VV vmsltu.vv, 8
  RES_VX vmsltu.vx, 8
  RES_VV vmslt.vv, 8
  RES_VX vmslt.vx, 8
  RES_VV vmsleu.vv, 8
  RES_VX vmsleu.vx, 8
  RES_VI vmsleu.vi, 8, -1, 5
  RES_VV vmsle.vv, 8
  RES_VX vmsle.vx, 8
  RES_VI vmsle.vi, 8, -16, 15
  RES_VX vmsgtu.vx, 8
  RES_VI vmsgtu.vi, 8, -2, 0
  RES_VX vmsgt.vx, 8
  RES_VI vmsgt.vi, 8, -1, 7
.endm

// vadc and vsbc always take the carry from v0, vmadc and vmsbc with or
// without it
.macro CARRIES sew, eew, lmul
  SOURCES \sew, \lmul
  vadc.vvm v24, v8, v12, v0
  STORE_RESULT \eew
  vadc.vxm v24, v8, s4, v0
  STORE_RESULT \eew
  vadc.vim v24, v8, -1, v0
  STORE_RESULT \eew
  vsbc.vvm v24, v8, v12, v0
  STORE_RESULT \eew
  vsbc.vxm v24, v8, s5, v0
  STORE_RESULT \eew
  vmadc.vvm v28, v8, v12, v0
  STORE_RESULT 8, 28
  vmadc.vxm v28, v8, s4, v0
  STORE_RESULT 8, 28
  vmadc.vim v28, v8, 15, v0
  STORE_RESULT 8, 28
  vmadc.vv v28, v8, v12
  STORE_RESULT 8, 28
  vmadc.vx v28, v8, s5
  STORE_RESULT 8, 28
  vmadc.vi v28, v8, -16
  STORE_RESULT 8, 28
  vmsbc.vvm v28, v8, v12, v0
  STORE_RESULT 8, 28
  vmsbc.vxm v28, v8, s4, v0
  STORE_RESULT 8, 28
  vmsbc.vv v28, v8, v12
  STORE_RESULT 8, 28
  vmsbc.vx v28, v8, s5
  STORE_RESULT 8, 28
.endm

.macro INDEX sew, eew, lmul
  SOURCES \sew, \lmul
  vmv.v.v v24, v16
  vid.v v24
  STORE_RESULT \eew
  vid.v v24, v0.t
  STORE_RESULT \eew
  vmv.v.v v24, v16
  vmv.s.x v24, s5
  STORE_RESULT \eew
.endm

.macro MASK_LOGIC
  vmand.mm v24, v8, v12
  vmnand.mm v25, v8, v12
  vmandn.mm v26, v8, v12
  vmxor.mm v27, v8, v12
  vmor.mm v28, v8, v12
  vmnor.mm v29, v8, v12
  vmorn.mm v30, v8, v12
  vmxnor.mm v31, v8, v12
  vmand.mm v8, v8, v8
  vmxor.mm v12, v12, v12
.endm

TEST_BEGIN
  li s2, DATA_BASE + 0x100000
  li s4, 0x80818283848586f7
  li s5, 0x7f00ff017f00ff21
  li s8, 0
  la a0, mask_pattern
  li t0, -1
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)

  COMPARES e8, m1
  COMPARES e16, m2
  COMPARES e32, mf2
  COMPARES e64, m4
  CARRIES e8, 8, m1
  CARRIES e16, 16, m4
  CARRIES e32, 32, mf2
  CARRIES e64, 64, m1
  INDEX e8, 8, m2
  INDEX e16, 16, m1
  INDEX e32, 32, m1
  INDEX e64, 64, m1

  // Mask logic at several vl, with every tail bit kept
  SOURCES e8, m1
  MASK_LOGIC
  SOURCES e64, m8
  MASK_LOGIC
  vsetivli t1, 1, e16, m1, tu, mu
  MASK_LOGIC

  // A masked compare may write v0, and an LMUL 4 compare may write the
  // first register of its source group
  SOURCES e32, m4
  vmslt.vv v0, v8, v12, v0.t
  vmseq.vx v8, v8, s4
  vmsne.vv v12, v16, v12
  vmadc.vvm v0, v16, v20, v0
  EXPECT_TRAPS(1, 0)

  // Forbidden: a mask destination inside the source group past its first
  // register, vadc into v0, vid with a source register
  SOURCES e32, m4
  vmseq.vv v9, v8, v12
  vmsltu.vx v13, v12, s4
  vadc.vvm v0, v8, v12, v0
  .insn r 0x57, 2, 0x29, x24, x17, x1
  EXPECT_TRAPS(2, 4)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
