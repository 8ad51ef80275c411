#include "common/test.h"

#define TABLE (DATA_BASE + 0x40000)
#define SPARSE (DATA_BASE + 0x50000)

// Each round scatters into the odd doublewords of a hot table of four lines,
// gathers one element from each of a run of new sparse lines, and gathers
// the even doublewords of the table. The scatter drains while the sparse
// fills arrive and the table gather hits, so the line buffer sees an
// eviction, an allocation, a load hit and a store hit in one cycle.
TEST_BEGIN
  li s11, -1
  li a1, TABLE
  li a2, SPARSE
  li s3, 60
  li t2, 5

  vsetvli t1, s11, e64, m4, tu, mu
  slli s5, t1, 6
  vid.v v12
  vmul.vx v16, v12, t2
  vand.vi v16, v16, 15
  vsll.vi v16, v16, 4
  vadd.vi v8, v16, 8
  vsll.vi v12, v12, 6

  // warm the table
  vluxei64.v v24, (a1), v16
1:
  vadd.vx v4, v16, s3
  vsoxei64.v v4, (a1), v8
  vluxei64.v v20, (a2), v12
  vluxei64.v v24, (a1), v16
  add a2, a2, s5
  addi s3, s3, -1
  bnez s3, 1b
  TEST_PASS
