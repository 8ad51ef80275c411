#include "common/test.h"

#define AREA (DATA_BASE + 0x40000)
#define RESULTS (DATA_BASE + 0x100000)
#define NORMAL_PAGE (FAULT_NOA_PAGE - PAGE_SIZE)

// Whole-register loads and stores, which use every byte of their registers
// whatever vtype and vl say, and are legal with vill set.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  la a0, source

  // one to eight registers at each EEW
  vsetvli t1, s11, e8, m1, tu, mu
  vl1re8.v v1, (a0)
  vl2re16.v v2, (a0)
  vl4re32.v v4, (a0)
  vl8re64.v v8, (a0)
  vl1re64.v v16, (a0)
  vl2re8.v v18, (a0)
  vl4re16.v v20, (a0)
  vl8re32.v v24, (a0)
  vs1r.v v1, (s2)
  addi s2, s2, 256
  vs2r.v v2, (s2)
  addi s2, s2, 512
  vs4r.v v4, (s2)
  li t2, 1024
  add s2, s2, t2
  vs8r.v v8, (s2)
  li t2, 2048
  add s2, s2, t2

  // vl = 0 and a short vl do not limit them
  li t2, 3
  vsetvli t1, t2, e64, m1, tu, mu
  vadd.vi v1, v1, 1
  vs1r.v v1, (s2)
  addi s2, s2, 256
  vsetvli t1, zero, e32, m1, tu, mu
  vsetvli t1, x0, e32, m1, tu, mu

  // context save and restore with vill set
  vsetvli t1, s11, e8, m8, tu, mu
  vadd.vi v8, v8, 2
  li t2, 0x20
  vsetvl t1, s11, t2
  vs8r.v v8, (s2)
  vl8re64.v v16, (s2)
  vl1re8.v v3, (a0)
  vs4r.v v20, (s2)
  li t2, 2048
  add s2, s2, t2
  vsetvli t1, s11, e8, m1, tu, mu
  vs8r.v v16, (s2)
  li t2, 2048
  add s2, s2, t2

  // nonzero vstart counts elements of the EEW
  li t2, 5
  csrw vstart, t2
  vl2re32.v v2, (a0)
  li t2, 3
  csrw vstart, t2
  vs2r.v v2, (s2)
  addi s2, s2, 512

  // fill the page before the fault pages
  vsetvli t1, s11, e8, m8, tu, mu
  vle8.v v24, (a0)
  li a1, NORMAL_PAGE
  li t3, 0
  li t4, PAGE_SIZE
1:
  add a2, a1, t3
  vse8.v v24, (a2)
  add t3, t3, t1
  blt t3, t4, 1b

  // a whole-register load runs into the page with A clear at element 3
  li t2, 0x20
  vsetvl t1, s11, t2
  li a1, FAULT_NOA_PAGE - 3 * 8
  vl4re64.v v4, (a1)
  EXPECT_TRAPS(1, 1)
  EXPECT_CAUSE(2, CAUSE_LOAD_PAGE)
  EXPECT_VSTART(3, 3)
  vsetvli t1, s11, e8, m1, tu, mu
  vs4r.v v4, (s2)
  li t2, 1024
  add s2, s2, t2

  // and a store at byte 9
  li a1, FAULT_NOA_PAGE - 9
  vs2r.v v4, (a1)
  EXPECT_TRAPS(4, 2)
  EXPECT_CAUSE(5, CAUSE_STORE_PAGE)
  EXPECT_VSTART(6, 9)
  li a1, FAULT_NOA_PAGE - 64
  li t2, 64
  vsetvli t1, t2, e8, m4, tu, mu
  vle8.v v24, (a1)
  vse8.v v24, (s2)
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
source:
  PATTERN_BYTES(1024, 37, 11)
  PATTERN_BYTES(1024, 61, 3)
