#include "test.h"

  .section .text.init
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  la sp, stack_top

  // PAGE TABLES
  la t0, _page_tables            // root
  li t1, PAGE_SIZE
  add t2, t0, t1                 // level 1
  add t3, t2, t1                 // level 0
  li t4, 0
  mv t5, t0
  li t6, 3 * PAGE_SIZE
zero_tables:
  add a0, t5, t4
  sd zero, 0(a0)
  addi t4, t4, 8
  blt t4, t6, zero_tables

  // root entry 2 covers 0x80000000, pointer to level 1
  srli a0, t2, 12
  slli a0, a0, 10
  ori a0, a0, PTE_V
  sd a0, 16(t0)

  // level 1 entry 0 points to level 0, entries 1 to 3 are 2M leaves
  srli a0, t3, 12
  slli a0, a0, 10
  ori a0, a0, PTE_V
  sd a0, 0(t2)
  li a1, 1
  li a2, 4
map_2m:
  li a0, 0x80000
  slli a3, a1, 9
  add a0, a0, a3
  slli a0, a0, 10
  ori a0, a0, PTE_LEAF
  slli a3, a1, 3
  add a3, a3, t2
  sd a0, 0(a3)
  addi a1, a1, 1
  blt a1, a2, map_2m

  // level 0 maps the first 2M with 4K leaves
  li a1, 0
  li a2, 512
map_4k:
  li a0, 0x80000
  add a0, a0, a1
  slli a0, a0, 10
  ori a0, a0, PTE_LEAF
  slli a3, a1, 3
  add a3, a3, t3
  sd a0, 0(a3)
  addi a1, a1, 1
  blt a1, a2, map_4k

  // Fault pages at the top of the 4K region.
  li a0, ((FAULT_RO_PAGE >> 12) << 10) | PTE_V | PTE_R | PTE_A
  li a1, (FAULT_RO_PAGE >> 12) & 511
  slli a1, a1, 3
  add a1, a1, t3
  sd a0, 0(a1)
  li a0, ((FAULT_NOA_PAGE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_D
  li a1, (FAULT_NOA_PAGE >> 12) & 511
  slli a1, a1, 3
  add a1, a1, t3
  sd a0, 0(a1)
  li a0, ((HOLE_PA >> 12) << 10) | PTE_LEAF
  li a1, (ACCESS_FAULT_PAGE >> 12) & 511
  slli a1, a1, 3
  add a1, a1, t3
  sd a0, 0(a1)
  li a1, (FAULT_INVALID_PAGE >> 12) & 511
  slli a1, a1, 3
  add a1, a1, t3
  sd zero, 0(a1)

  // ENTER S MODE
  li t0, SATP_SV39
  la t2, _page_tables
  srli t2, t2, 12
  or t0, t0, t2
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S | MSTATUS_VS_DIRTY
  csrs mstatus, t0
  la t0, test_main
  csrw mepc, t0
  mret

  // TRAP HANDLER
  // Vector traps are recorded and skipped, with vstart cleared so the next
  // instruction starts from element 0. The handler reads mcause, mtval,
  // vstart and then mepc, which lets a log checker find the instruction.
  .align 4
trap_entry:
  csrrw sp, mscratch, sp
  la sp, trap_stack_top
  sd t0, 0(sp)
  sd t1, 8(sp)
  sd t2, 16(sp)
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, test_exit
  li t1, CAUSE_ILLEGAL
  beq t0, t1, record_trap
  li t1, CAUSE_LOAD_PAGE
  beq t0, t1, record_trap
  li t1, CAUSE_STORE_PAGE
  beq t0, t1, record_trap
  li t1, CAUSE_LOAD_ACCESS
  beq t0, t1, record_trap
  li t1, CAUSE_LOAD_MISALIGNED
  beq t0, t1, record_trap
  li t1, CAUSE_STORE_MISALIGNED
  beq t0, t1, record_trap
  li t1, CAUSE_STORE_ACCESS
  beq t0, t1, record_trap
  slli a0, t0, 8
  ori a0, a0, 0xff
  j test_exit

record_trap:
  // With demand paging on, a page fault in the 4K region maps its page
  // and returns to the instruction, which resumes from vstart.
  la t1, demand_paging
  ld t1, 0(t1)
  beqz t1, count_trap
  li t1, CAUSE_LOAD_PAGE
  beq t0, t1, map_page
  li t1, CAUSE_STORE_PAGE
  bne t0, t1, count_trap
map_page:
  csrr t1, mtval
  srli t1, t1, 12
  li t2, 0x80000
  sub t2, t1, t2
  li t0, 511
  bgtu t2, t0, count_trap
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF
  slli t2, t2, 3
  la t0, _page_tables
  add t2, t2, t0
  li t0, 2 * PAGE_SIZE
  add t2, t2, t0
  sd t1, 0(t2)
  sfence.vma
  csrr t2, vstart
  csrr t2, mepc
  la t1, trap_count
  ld t2, 0(t1)
  addi t2, t2, 1
  sd t2, 0(t1)
  ld t0, 0(sp)
  ld t1, 8(sp)
  ld t2, 16(sp)
  csrrw sp, mscratch, sp
  mret

count_trap:
  csrr t0, mcause
  la t1, trap_count
  ld t2, 0(t1)
  addi t2, t2, 1
  sd t2, 0(t1)
  la t1, trap_last
  sd t0, 0(t1)
  csrr t2, mtval
  sd t2, 8(t1)
  csrr t2, vstart
  sd t2, 16(t1)
  csrw vstart, zero
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  ld t0, 0(sp)
  ld t1, 8(sp)
  ld t2, 16(sp)
  csrrw sp, mscratch, sp
  mret

  // END OF TEST
  // a0 is zero for a pass, otherwise the failing check number.
test_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
write_tohost:
  sd a0, 0(t0)
  j write_tohost

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .data
  .align 3
  .globl trap_count
trap_count:
  .dword 0
  .globl trap_last
trap_last:
  .dword 0, 0, 0
  .globl demand_paging
demand_paging:
  .dword 0

  .bss
  .align 4
  .space 4096
stack_top:
  .space 256
trap_stack_top:
