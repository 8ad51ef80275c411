#include "common/test.h"

// v8 to v15 hold mask sources, v24 the vector results, stored whole with
// vs8r.v. Scalar results are summed into s8 and also feed the next vector
// instruction, so they are read while later work is in flight.
.macro SAVE reg=24
  vs8r.v v\reg, (s2)
  add s2, s2, s6
.endm

.macro SCALARS sew, lmul, vl
  vsetvli t1, \vl, \sew, \lmul, tu, mu
  vcpop.m a2, v8
  add s8, s8, a2
  vcpop.m a2, v9, v0.t
  add s8, s8, a2
  vfirst.m a3, v10
  add s8, s8, a3
  vfirst.m a3, v11, v0.t
  add s8, s8, a3
  vfirst.m a3, v12
  add s8, s8, a3
  vmv.x.s a4, v24
  add s8, s8, a4
  vadd.vx v24, v24, a2
  vcpop.m a2, v24
  vrgather.vx v24, v16, a2
  vfirst.m a3, v24
  vslidedown.vx v24, v24, a3
  vmv.x.s a4, v24
  xor s8, s8, a4
.endm

.macro PREFIX sew, lmul
  vsetvli s3, s11, \sew, \lmul, tu, mu
  vmsbf.m v1, v8
  vmsif.m v2, v9, v0.t
  vmsof.m v3, v10
  vmsbf.m v4, v12
  vmsif.m v5, v12, v0.t
  vmsof.m v6, v11, v0.t
  SAVE 0
  vmv.v.x v24, s4
  viota.m v24, v8
  SAVE
  vmv.v.x v24, s4
  viota.m v24, v9, v0.t
  SAVE
  vmv.v.x v24, s4
  vcompress.vm v24, v16, v8
  SAVE
  vcompress.vm v24, v16, v12
  SAVE
  addi t1, s3, -1
  vsetvli t1, t1, \sew, \lmul, ta, ma
  vmv.v.x v24, s4
  vcompress.vm v24, v16, v9
  viota.m v16, v10, v0.t
  SAVE 16
  vsetivli t1, 1, \sew, \lmul, tu, mu
  vcompress.vm v24, v16, v11
  viota.m v24, v10
  vmsbf.m v1, v8
  SAVE
  vsetivli t1, 0, \sew, \lmul, tu, mu
  vcompress.vm v24, v16, v11
  viota.m v24, v10
  vmsof.m v1, v8
  SAVE
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a0)
.endm

.macro CASE sew, lmul
  SCALARS \sew, \lmul, s11
  li t2, 1
  SCALARS \sew, \lmul, t2
  li t2, 0
  SCALARS \sew, \lmul, t2
  PREFIX \sew, \lmul
.endm

// vcpop.m, vfirst.m and vmv.x.s returning scalars while the response port is
// held back, the mask prefix operations, viota and vcompress at every SEW and
// LMUL
TEST_BEGIN
  li s11, -1
  li s2, DATA_BASE + 0x100000
  li s4, 0x5a5a5a5a5a5a5a5a
  li s8, 0
  csrr s6, vlenb
  slli s6, s6, 3
  la a0, source
  la a1, mask_pattern
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v16, (a0)
  vle8.v v24, (a0)
  vsetvli t1, s11, e8, m1, tu, mu
  vle8.v v0, (a1)
  addi a1, a1, 128
  vle8.v v8, (a1)
  addi a1, a1, 128
  vle8.v v9, (a1)

  // v10 set only in its last bit, v11 from bit 5 on, v12 all clear
  la a2, last_bit_end
  csrr t3, vlenb
  sub a2, a2, t3
  vle8.v v10, (a2)
  vmv.v.i v12, 0
  vmv.v.i v11, -1
  li t2, 0xe0
  vmv.s.x v11, t2

  .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
  CASE e8, \lmul
  .endr
  .irp lmul, mf4, m1, m8
  CASE e16, \lmul
  .endr
  .irp lmul, mf2, m2, m8
  CASE e32, \lmul
  .endr
  .irp lmul, m1, m4, m8
  CASE e64, \lmul
  .endr
  EXPECT_TRAPS(1, 0)
  sd s8, 0(s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
  PATTERN_BYTES(128, 91, 200)
  PATTERN_BYTES(128, 45, 17)
  .space 127
  .byte 0x80
last_bit_end:
source:
  PATTERN_BYTES(1024, 29, 3)
