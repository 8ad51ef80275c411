#pragma once

#define PAGE_SIZE 4096
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

#define SATP_SV39 (8 << 60)
#define MSTATUS_MPP_MASK (3 << 11)
#define MSTATUS_MPP_S (1 << 11)
#define MSTATUS_VS_DIRTY (3 << 9)

#define CAUSE_ILLEGAL 2
#define CAUSE_LOAD_MISALIGNED 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_MISALIGNED 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_S 9
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15

// Special 4K pages at the top of the first 2M
#define ACCESS_FAULT_PAGE 0x801fb000  // maps a hole in physical memory
#define HOLE_PA 0x40000000
#define FAULT_NOA_PAGE 0x801fd000      // A clear
#define FAULT_RO_PAGE 0x801fe000       // read only
#define FAULT_INVALID_PAGE 0x801ff000  // not valid

// Data region mapped with 2M pages
#define DATA_BASE 0x80200000

#ifdef __ASSEMBLER__

// Test body entry, in S mode with Sv39 on
#define TEST_BEGIN \
  .text;           \
  .globl test_main; \
test_main:

#define TEST_PASS \
  li a0, 0;       \
  ecall

// Fail with check number n
#define TEST_FAIL(n) \
  li a0, n;          \
  ecall

// Fail with check number n unless the trap count equals count
#define EXPECT_TRAPS(n, count) \
  la t0, trap_count;           \
  ld t0, 0(t0);                \
  li t1, count;                \
  beq t0, t1, 1f;              \
  TEST_FAIL(n);                \
1:

// Fail with check number n unless the last trap had this cause
#define EXPECT_CAUSE(n, cause) \
  la t0, trap_last;            \
  ld t0, 0(t0);                \
  li t1, cause;                \
  beq t0, t1, 1f;              \
  TEST_FAIL(n);                \
1:

// Fail with check number n unless the last trap left this vstart
#define EXPECT_VSTART(n, value) \
  la t0, trap_last;             \
  ld t0, 16(t0);                \
  li t1, value;                 \
  beq t0, t1, 1f;               \
  TEST_FAIL(n);                 \
1:

// Bytes with a fixed scrambled pattern
#define PATTERN_BYTES(count, mul, add) \
  .set pattern_index, 0;                 \
  .rept count;                           \
  .byte (pattern_index * mul + add) & 0xff; \
  .set pattern_index, pattern_index + 1; \
  .endr

#endif
