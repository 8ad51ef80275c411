#include "common/test.h"

#define TABLE (DATA_BASE + 0x40000)   // 4096 buckets of key and value
#define TABLE_MASK 4095
#define RESULTS (DATA_BASE + 0x100000)
#define KEYS 1024

// Hash of the keys in v8 into byte offsets of their buckets in v16:
// ((k ^ (k >> 7)) + (k << 3)) mod 4096, times 16
.macro HASH
  vsrl.vi v16, v8, 7
  vxor.vv v16, v16, v8
  vsll.vi v24, v8, 3
  vadd.vv v16, v16, v24
  li t2, TABLE_MASK
  vand.vx v16, v16, t2
  vsll.vi v16, v16, 4
.endm

// Probe of the first count keys: the value where the bucket holds the key,
// otherwise zero, stored at s2
.macro PROBE count
  la a0, keys
  li t4, \count
1:
  vsetvli t1, t4, e64, m8, tu, mu
  vle64.v v8, (a0)
  HASH
  vluxei64.v v24, (s3), v16
  vxor.vv v24, v24, v8
  vminu.vx v24, v24, t6
  vadd.vi v24, v24, -1
  vluxei64.v v8, (s4), v16
  vand.vv v8, v8, v24
  vse64.v v8, (s2)
  slli t2, t1, 3
  add a0, a0, t2
  add s2, s2, t2
  sub t4, t4, t1
  bnez t4, 1b
.endm

// Build a hash table with ordered scatters (a later key takes a shared
// bucket), probe it, change some buckets with scalar stores, probe again.
TEST_BEGIN
  li s11, -1
  li s2, RESULTS
  li s3, TABLE
  addi s4, s3, 8
  li t6, 1

  // empty table
  vsetvli t1, s11, e64, m8, tu, mu
  vmv.v.i v24, 0
  li t3, 0
  li t4, 16 * (TABLE_MASK + 1)
1:
  add a2, s3, t3
  vse64.v v24, (a2)
  slli t2, t1, 3
  add t3, t3, t2
  blt t3, t4, 1b

  // insert
  la a0, keys
  li t4, KEYS / 2
2:
  vsetvli t1, t4, e64, m8, tu, mu
  vle64.v v8, (a0)
  HASH
  vsoxei64.v v8, (s3), v16
  vadd.vi v24, v8, 1
  vsoxei64.v v24, (s4), v16
  slli t2, t1, 3
  add a0, a0, t2
  sub t4, t4, t1
  bnez t4, 2b

  // half the keys are present
  PROBE KEYS

  // scalar updates of the buckets of the first 16 keys
  la a0, keys
  li t4, 16
3:
  ld t2, 0(a0)
  srli t3, t2, 7
  xor t3, t3, t2
  slli t5, t2, 3
  add t3, t3, t5
  li t5, TABLE_MASK
  and t3, t3, t5
  slli t3, t3, 4
  add t3, t3, s3
  not t5, t2
  sd t5, 8(t3)
  addi a0, a0, 8
  addi t4, t4, -1
  bnez t4, 3b

  PROBE 64
  TEST_PASS

  .section .testdata, "aw", @progbits
  .align 6
keys:
  .set i, 0
  .rept KEYS
  .dword ((i * 2654435761) ^ (i << 20)) & 0x3fffffff
  .set i, i + 1
  .endr
