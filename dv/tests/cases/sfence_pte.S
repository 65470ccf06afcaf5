// A PTE changed and fenced while a walk through the old PTE is still reading its leaf
#include "priv_test.h"

// VA_OLD's walk reaches old_table, whose line the L2 model answers late. VA_FAULT's walk fails
// quickly, and its handler points the level-1 entry at new_table and fences.
#define OLD_TABLE 0x80400000
#define PAGE_OLD 0x80401000
#define VA_X 0xC0000000
#define VA_FAULT 0xC0200000
#define VALUE_OLD 0x01d01d01d01d01d0
#define VALUE_NEW 0x0e90e90e90e90e90
#define READS 64

  .option norvc
  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0

  // Root: identity gigapage and a level-1 table. Level 1: the old table for VA_X and an empty
  // table for VA_FAULT. Each leaf table maps its own page at VA_X.
  la s0, root
  li s1, 0x80000000
  SET_PTE(s0, 2, s1, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  li s3, OLD_TABLE
  SET_PTE(s2, 0, s3, PTE_V)
  la s4, fault_table
  SET_PTE(s2, 1, s4, PTE_V)
  la s5, new_table
  la t2, page_new
  SET_PTE(s5, 0, t2, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

s_start:
  // The faulting load goes first, the load of VA_X starts its walk beside it and is skipped
  li TESTNUM, 1
  li a1, VA_FAULT
  li a2, VA_X
fault_load:
  ld a0, 0(a1)
skipped_load:
  ld a3, 0(a2)
after_skip:

  // Every read of VA_X, also after the old walk has ended, sees the new page
  li TESTNUM, 2
  li s7, VALUE_NEW
  li s8, READS
1:
  ld a0, 0(a2)
  FAIL_IF_NE(a0, s7)
  li t0, 60
2:
  addi t0, t0, -1
  bnez t0, 2b
  addi s8, s8, -1
  bnez s8, 1b
  li a7, CALL_TO_M
  ecall

  // The load page fault changes the PTE and fences, and resumes after the skipped load. An ECALL
  // ends the test.
  .align 6
m_trap:
  csrr t5, mcause
  li t6, 13
  bne t5, t6, 3f
  csrr t5, mepc
  la t6, fault_load
  bne t5, t6, 4f
  la t5, l1_table
  la t6, new_table
  srli t6, t6, 12
  slli t6, t6, 10
  ori t6, t6, PTE_V
  sd t6, 0(t5)
  .globl sfence_point
sfence_point:
  sfence.vma
  la t5, after_skip
  csrw mepc, t5
  mret
3:
  li t6, 9
  bne t5, t6, 4f
  PASS
4:
  mv s11, t5
  addi s11, s11, 0x100
  j jc_fail

  .data
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
fault_table:
  .space 4096
new_table:
  .space 4096
page_new:
  .dword VALUE_NEW
  .space 4088

  .section .held, "aw", @progbits
  .align 12
old_table_data:
  .dword ((PAGE_OLD >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  .space 4088
page_old:
  .dword VALUE_OLD
  .space 4088
