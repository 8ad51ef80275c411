#include "common/test.h"
#include "common/arith.h"

// Results are SEW wide in v24, from the sources in v8
.macro EXT2 sew, eew, lmul
  SOURCES \sew, \lmul
  RES_V vzext.vf2, \eew
  RES_V vsext.vf2, \eew
.endm

.macro EXT4 sew, eew, lmul
  EXT2 \sew, \eew, \lmul
  RES_V vzext.vf4, \eew
  RES_V vsext.vf4, \eew
.endm

.macro EXT8 sew, eew, lmul
  EXT4 \sew, \eew, \lmul
  RES_V vzext.vf8, \eew
  RES_V vsext.vf8, \eew
.endm

// The same at a short vl, which leaves a tail in every destination register
.macro EXT_SHORT sew, eew, lmul, avl
  SOURCES \sew, \lmul
  li t1, \avl
  vsetvli t1, t1, \sew, \lmul, tu, mu
  RES_V vzext.vf2, \eew
  RES_V vsext.vf2, \eew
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

  // Every factor at every SEW and LMUL where the source EEW and EMUL exist
  EXT2 e16, 16, mf4
  EXT2 e16, 16, mf2
  EXT2 e16, 16, m1
  EXT2 e16, 16, m2
  EXT2 e16, 16, m4
  EXT2 e16, 16, m8
  EXT4 e32, 32, mf2
  EXT4 e32, 32, m1
  EXT4 e32, 32, m2
  EXT4 e32, 32, m4
  EXT4 e32, 32, m8
  EXT8 e64, 64, m1
  EXT8 e64, 64, m2
  EXT8 e64, 64, m4
  EXT8 e64, 64, m8

  // Short and empty bodies
  EXT_SHORT e16, 16, m4, 3
  EXT_SHORT e32, 32, m8, 17
  EXT_SHORT e64, 64, m2, 1
  EXT_SHORT e16, 16, m1, 0

  // Back to back, each result feeding the next extension
  SOURCES e64, m1
  vzext.vf2 v24, v8
  vsext.vf4 v25, v24
  vzext.vf8 v26, v25
  vsext.vf2 v27, v26, v0.t
  STORE_RESULT 64, 27
  SOURCES e16, m8
  vsext.vf2 v24, v8
  vzext.vf2 v16, v28, v0.t
  STORE_RESULT 16, 16

  // Overlaps that RVV allows: the destination over the highest part of a
  // source group of one register or more
  SOURCES e64, m8
  vzext.vf4 v16, v22
  vsext.vf2 v24, v28, v0.t
  vsext.vf8 v8, v15
  SOURCES e16, m2
  vzext.vf2 v8, v9
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (a0)
  EXPECT_TRAPS(1, 0)

  // Overlaps that RVV forbids: the lowest part of the destination, a
  // fractional source, and a masked destination over v0
  SOURCES e16, m2
  vzext.vf2 v8, v8
  SOURCES e16, m1
  vzext.vf2 v8, v8
  SOURCES e32, m1
  vsext.vf4 v8, v8
  SOURCES e16, m1
  vzext.vf2 v0, v8, v0.t
  EXPECT_TRAPS(2, 4)

  // Illegal widths and groups: source EEW below 8, a misaligned
  // destination or source group
  SOURCES e32, m1
  vzext.vf8 v24, v8
  SOURCES e16, m4
  vsext.vf4 v24, v8
  SOURCES e8, m1
  vzext.vf2 v24, v8
  SOURCES e16, m2
  vzext.vf2 v25, v8
  SOURCES e16, m8
  vsext.vf2 v24, v10
  EXPECT_TRAPS(3, 9)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 53, 7)
SOURCE_DATA
