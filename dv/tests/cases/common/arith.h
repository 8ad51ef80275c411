#pragma once

// Arithmetic test macros. v8 and v12 hold the first and second vector
// operands, v16 the old destination, s4 and s5 scalar operands and v0 the
// mask. Each macro writes v24 unmasked and then masked from a copy of v16,
// stores it at EEW eew to s2 and steps s2 by s6. The core reads vxsat after
// every pair, adds it to s8 and clears it.

.macro READ_VXSAT
  csrr a1, vxsat
  add s8, s8, a1
  csrwi vxsat, 0
.endm

.macro STORE_RESULT eew, vd=24
  vse\eew\().v v\vd, (s2)
  add s2, s2, s6
.endm

.macro RES_VV op, eew, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, v8, v12
  STORE_RESULT \eew, \vd
  \op v\vd, v8, v12, v0.t
  STORE_RESULT \eew, \vd
  READ_VXSAT
.endm

.macro RES_VX op, eew, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, v8, s4
  STORE_RESULT \eew, \vd
  \op v\vd, v8, s5, v0.t
  STORE_RESULT \eew, \vd
  READ_VXSAT
.endm

.macro RES_VI op, eew, imm_a, imm_b, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, v8, \imm_a
  STORE_RESULT \eew, \vd
  \op v\vd, v8, \imm_b, v0.t
  STORE_RESULT \eew, \vd
  READ_VXSAT
.endm

.macro RES_V op, eew, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, v8
  STORE_RESULT \eew, \vd
  \op v\vd, v8, v0.t
  STORE_RESULT \eew, \vd
.endm

// Multiply-adds take the scalar or vs1 before vs2
.macro RES_MVV op, eew, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, v12, v8
  STORE_RESULT \eew, \vd
  \op v\vd, v12, v8, v0.t
  STORE_RESULT \eew, \vd
.endm

.macro RES_MVX op, eew, vd=24
  vmv.v.v v\vd, v16
  \op v\vd, s4, v8
  STORE_RESULT \eew, \vd
  \op v\vd, s5, v8, v0.t
  STORE_RESULT \eew, \vd
.endm

// Load the sources at e8 and set sew at lmul with vl one short of VLMAX,
// so every group has a tail. s6 is the byte size of two registers.
.macro SOURCES sew, lmul
  li t0, -1
  vsetvli t1, t0, e8, m4, tu, mu
  la a0, source_a
  vle8.v v8, (a0)
  la a0, source_b
  vle8.v v12, (a0)
  vsetvli t1, t0, e8, m8, tu, mu
  la a0, source_c
  vle8.v v16, (a0)
  vsetvli t1, t0, e8, m2, tu, mu
  slli s6, t1, 0
  vsetvli t1, t0, \sew, \lmul, tu, mu
  addi t1, t1, -1
  vsetvli t1, t1, \sew, \lmul, tu, mu
.endm

// Operand bytes with the extremes of every SEW at the start
#define SOURCE_DATA                                                  \
source_a:                                                            \
  .byte 0x7f, 0x80, 0xff, 0x00, 0x01, 0xfe, 0x7e, 0x81;              \
  .dword 0x7fffffffffffffff, 0x8000000000000000, 0xffffffffffffffff; \
  .dword 0x0000000080000000, 0x7fffffff00000000;                     \
  PATTERN_BYTES(464, 29, 3);                                         \
source_b:                                                            \
  .byte 0x01, 0xff, 0x01, 0x80, 0x7f, 0x02, 0x02, 0xff;              \
  .dword 0xffffffffffffffff, 0xffffffffffffffff, 0x0000000000000000; \
  .dword 0xffffffffffffffff, 0x0000000100000000;                     \
  PATTERN_BYTES(464, 83, 141);                                       \
source_c:                                                            \
  PATTERN_BYTES(1024, 57, 90)
