// Bursts of translated loads and stores, each to another page and line, under Sv39 in S mode
#include "priv_test.h"

#define PAGES 256
#define ROUNDS 3
#define LOADS 40
#define STORES 40
#define LATE_STORES 8
#define MIXED 60
#define VA_POOL 0xC0000000
#define POOL_PA (0x80800000 + JC_HART * 0x100000)
#define ASID (3 + JC_HART)
#define KEY 0x5bd1e9955bd1e995
#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

// Offsets into the pool step by an odd number of pages plus some lines, so that each access
// of a burst goes to another page and line. Each round starts elsewhere. Stores use the upper
// half of the pool, whose PTE lines the loads never read, so that their walks miss the L1D.
#define BURST_MASK 0x3ffc0
#define STORE_HALF 0x80000
#define STEP_LOAD (37 * 4096 + 5 * 64)
#define STEP_STORE (53 * 4096 + 7 * 64)
#define STEP_MIXED (71 * 4096 + 13 * 64)
#define ROUND_START (17 * 4096 + 3 * 64)

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Identity gigapage for the code, and 256 pages of the hart's pool at VA_POOL through one
  // level-0 table
  la s0, root
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 0, s3, PTE_V)
  srli t0, s0, 12
  li t1, SATP_SV39 | (ASID << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

s_start:
  li s5, KEY
  li s1, VA_POOL
  li a5, 0
  li s3, 0
  li s4, ROUNDS
1:
  call burst
  fence rw, rw
  li t0, ROUND_START
  add s3, s3, t0
  addi s4, s4, -1
  bnez s4, 1b

  // Every 8-byte store of the last round holds its value
  li TESTNUM, 4
  li t0, ROUND_START
  sub s3, s3, t0
  .set off, 0
  .rept STORES
  .set off, (off + STEP_STORE) & BURST_MASK
  li t5, off + STORE_HALF
  add t5, t5, s3
  add t5, t5, s1
  xor a6, t5, s5
  ld t6, 8(t5)
  FAIL_IF_NE(a6, t6)
  .endr
  CHECK_NO_TRAP
  TO_M
  PASS

  // One round at offset s3 into the pool, called once a round so that its code is fetched
  // from the L1I after the first
burst:
  // Loads, independent of each other, summed
  li TESTNUM, 1
  .set off, 0
  .rept LOADS
  .set off, (off + STEP_LOAD) & BURST_MASK
  li t5, off
  add t5, t5, s3
  add t5, t5, s1
  ld a6, 0(t5)
  add a5, a5, a6
  .endr

  // Stores of a value made from the address. The addresses of the oldest wait for a divide,
  // so younger stores are translated first.
  li TESTNUM, 2
  mul t4, a5, zero
  divu t4, t4, s5
  .set off, 0
  .set store, 0
  .rept STORES
  .set off, (off + STEP_STORE) & BURST_MASK
  li t5, off + STORE_HALF
  add t5, t5, s3
  add t5, t5, s1
  .if store < LATE_STORES
  add t5, t5, t4
  .endif
  xor a6, t5, s5
  sd a6, 8(t5)
  .set store, store + 1
  .endr

  // 8-byte stores and 4-byte loads in turn
  li TESTNUM, 3
  .set off, 0
  .rept MIXED / 2
  .set off, (off + STEP_MIXED) & BURST_MASK
  li t5, off
  add t5, t5, s3
  add t5, t5, s1
  xor a6, t5, s5
  sd a6, 16(t5)
  .set off, (off + STEP_MIXED) & BURST_MASK
  li t5, off
  add t5, t5, s3
  add t5, t5, s1
  lw a6, 28(t5)
  add a5, a5, a6
  .endr
  ret

  PRIV_HANDLERS

  .data
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
  // Written by the assembler, so that no store brings its lines into the L1D
l0_table:
  .set page, 0
  .rept PAGES
  .dword (((POOL_PA + page * 4096) >> 12) << 10) | RW_AD
  .set page, page + 1
  .endr
