#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)

// Loaded fields land in v8 onwards, indices are in v24 and v8 to v15 are
// stored whole after every load. a0 is the source, s2 the results.
.macro SAVE
  vs8r.v v8, (s2)
  add s2, s2, s6
.endm

.macro MARK
  vsetvli t1, s11, e8, m8, tu, mu
  vmv.v.i v8, -3
.endm

// Indices i * step at EEW ieew, built with LMUL ilmul at the same vl
.macro INDICES sew, lmul, ieew, ilmul, step
  vsetvli t1, s11, e\sew, \lmul, tu, mu
  vsetvli t1, t1, e\ieew, \ilmul, tu, mu
  vid.v v24
  li t2, \step
  vmul.vx v24, v24, t2
.endm

// Loads and stores of nf fields of EEW eew at SEW sew and LMUL lmul:
// unit-stride, strided forward and backward, unordered and ordered indexed
.macro FORMS nf, eew, sew, lmul, ieew, ilmul
  .set segment_bytes, \nf * \eew / 8

  MARK
  vsetvli t1, s11, e\sew, \lmul, tu, mu
  vlseg\nf\()e\eew\().v v8, (a0)
  SAVE
  li a1, AREA
  vsseg\nf\()e\eew\().v v8, (a1)
  addi t1, t1, -1
  vsetvli t1, t1, e\sew, \lmul, ta, ma
  vsseg\nf\()e\eew\().v v16, (a1), v0.t
  MARK
  vsetvli t1, s11, e\sew, \lmul, tu, mu
  vlseg\nf\()e\eew\().v v8, (a1), v0.t
  SAVE

  MARK
  vsetvli t1, s11, e\sew, \lmul, tu, mu
  li a2, segment_bytes + \eew / 8
  vlsseg\nf\()e\eew\().v v8, (a0), a2
  SAVE
  li a2, -segment_bytes
  li a1, AREA + 0x2000
  vssseg\nf\()e\eew\().v v8, (a1), a2, v0.t
  li a2, 0
  vsetivli t1, 3, e\sew, \lmul, tu, mu
  vlsseg\nf\()e\eew\().v v8, (a0), a2
  SAVE

  INDICES \sew, \lmul, \ieew, \ilmul, \nf * \sew / 8
  MARK
  vsetvli t1, s11, e\sew, \lmul, tu, mu
  vluxseg\nf\()ei\ieew\().v v8, (a0), v24
  SAVE
  li a1, AREA + 0x4000
  vsoxseg\nf\()ei\ieew\().v v8, (a1), v24
  vsuxseg\nf\()ei\ieew\().v v16, (a1), v24, v0.t
  MARK
  vsetivli t1, 5, e\sew, \lmul, tu, mu
  vloxseg\nf\()ei\ieew\().v v8, (a1), v24, v0.t
  SAVE
  vsetivli t1, 0, e\sew, \lmul, tu, mu
  vlseg\nf\()e\eew\().v v8, (a0)
  vsuxseg\nf\()ei\ieew\().v v8, (a1), v24
  vssseg\nf\()e\eew\().v v8, (a1), a2

  // the area as the stores left it
  vsetvli t1, s11, e8, m8, tu, mu
  li a1, AREA
  vle8.v v8, (a1)
  SAVE
  li a1, AREA + 0x2000 - 0x400
  vle8.v v8, (a1)
  SAVE
  li a1, AREA + 0x4000
  vle8.v v8, (a1)
  SAVE
.endm

// Segment loads and stores of every field count, unit-stride, strided and
// indexed, with EEW equal to and unlike SEW, masked and at vl 0, 3 and VLMAX
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  csrr s6, vlenb
  slli s6, s6, 3
  vsetvli t1, s11, e8, m1, tu, mu
  la a0, mask_pattern
  vle8.v v0, (a0)
  vsetvli t1, s11, e8, m8, tu, mu
  la a0, source
  vle8.v v16, (a0)
  addi a0, a0, 64

  // EEW equal to SEW at LMUL 1
  FORMS 2, 8, 8, m1, 8, m1
  FORMS 3, 16, 16, m1, 16, m1
  FORMS 4, 32, 32, m1, 32, m1
  FORMS 5, 64, 64, m1, 64, m1
  FORMS 6, 8, 8, m1, 16, m2
  FORMS 7, 16, 16, m1, 8, mf2
  FORMS 8, 32, 32, m1, 64, m2
  FORMS 8, 64, 64, m1, 16, mf4

  // EEW unlike SEW, fractional and grouped fields
  FORMS 2, 64, 16, m1, 32, m2
  FORMS 3, 8, 32, m1, 8, mf4
  FORMS 4, 16, 8, m1, 16, m2
  FORMS 5, 32, 64, m1, 32, mf2
  FORMS 6, 16, 32, mf2, 32, mf2
  FORMS 7, 8, 16, mf4, 16, mf4
  FORMS 8, 8, 8, mf8, 8, mf8
  FORMS 2, 32, 32, m4, 8, m1
  FORMS 4, 64, 64, m2, 64, m2
  FORMS 3, 16, 8, m1, 8, m1
  EXPECT_TRAPS(1, 0)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
mask_pattern:
  PATTERN_BYTES(128, 91, 5)
source:
  PATTERN_BYTES(8192, 37, 11)
