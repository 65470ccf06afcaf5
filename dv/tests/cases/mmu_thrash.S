// DTLB thrash: each hart walks more pages than the DTLB holds, over and over
#include "priv_test.h"

#define REGIONS 20
#define PAGES (2 * REGIONS)
#define PASSES 8
#define VA_POOL 0xC0000000
#define REGION_SHIFT 21
#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Identity gigapage, and level-0 tables of two pages each under the level-1 table
  la s0, root
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s4, l0_tables
  la s5, pool
  li a3, 0
1:
  slli t3, a3, 12
  add t3, t3, s4
  slli t4, a3, 3
  add t4, t4, s2
  srli t0, t3, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(t4)
  slli t4, a3, 13
  add t4, t4, s5
  srli t0, t4, 12
  slli t0, t0, 10
  ori t0, t0, RW_AD
  sd t0, 0(t3)
  li t1, 1 << 10
  add t0, t0, t1
  sd t0, 8(t3)
  addi a3, a3, 1
  li t1, REGIONS
  bne a3, t1, 1b
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

  // Write every page in the first pass and read all of them back in the others, with the
  // loads of one pass independent of each other
s_start:
  li TESTNUM, 1
  li a4, 0
2:
  li a3, 0
3:
  srli t3, a3, 1
  slli t3, t3, REGION_SHIFT
  andi t4, a3, 1
  slli t4, t4, 12
  add t3, t3, t4
  li t4, VA_POOL + JC_HART * 64
  add t3, t3, t4
  xori t5, t3, 0x7e5
  bnez a4, 4f
  sd t5, 0(t3)
  j 5f
4:
  ld t6, 0(t3)
  FAIL_IF_NE(t6, t5)
5:
  addi a3, a3, 1
  li t1, PAGES
  bne a3, t1, 3b
  addi a4, a4, 1
  li t1, PASSES
  bne a4, t1, 2b
  CHECK_NO_TRAP
  TO_M
  PASS

  PRIV_HANDLERS

  .data
  .align 12
root:
  .space 4096
l1_table:
  .space 4096

  .bss
  .align 12
l0_tables:
  .space 4096 * REGIONS
pool:
  .space 4096 * PAGES
