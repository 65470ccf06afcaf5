// S-mode loops at the end of a page whose successor is not yet translated
#include "priv_test.h"

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Map the first 2 MiB with 4 KiB pages for S mode
  la s0, root
  la s2, l1_table
  SET_PTE(s0, 2, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 0, s3, PTE_V)
  li s1, 0x80000000
  li s4, 512
1:
  srli t0, s1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_RWX_AD
  sd t0, 0(s3)
  addi s3, s3, 8
  li t1, 4096
  add s1, s1, t1
  addi s4, s4, -1
  bnez s4, 1b
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // A loop of ALU operations whose fall-through path leaves the page
  li TESTNUM, 1
  MRET_TO(PRV_S, alu_loop_entry)

  .balign 4096
  .skip 4096 - 48
alu_loop_entry:
  li t0, 6
  li a1, 0
alu_loop:
  add a1, a1, t0
  xor s4, a1, t0
  addi t0, t0, -1
  bnez t0, alu_loop
  nop
  CHECK(a1, 21)
  TO_M
  CLEAR_TRAP
  sfence.vma

  // The same with loads and stores to another page
  li TESTNUM, 2
  MRET_TO(PRV_S, mem_loop_entry)

  .balign 4096
  .skip 4096 - 64
mem_loop_entry:
  la a2, data_page
  li t0, 6
  li a1, 0x3f
mem_loop:
  sb a1, 407(a2)
  lb s4, 244(a2)
  lwu s6, 324(a2)
  ld s5, 424(a2)
  addi t0, t0, -1
  bnez t0, mem_loop
  nop
  lbu a0, 407(a2)
  CHECK(a0, 0x3f)
  TO_M
  CLEAR_TRAP
  csrw satp, zero
  sfence.vma

  PASS

  PRIV_HANDLERS

  .data
  .align 12
root:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
data_page:
  .zero 4096
