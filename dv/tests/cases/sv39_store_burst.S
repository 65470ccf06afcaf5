// Bursts of translated stores to cold pages after committed stores, under Sv39 in S mode
#include "priv_test.h"

#ifndef BURST
#define BURST 18
#endif
#define LEAD_MIN 11
#define LEAD_SPAN 4
#define LEAD_LINES 16
#ifndef LEAD_SHIFT
#define LEAD_SHIFT 0
#endif
#define VA_POOL 0xC0000000
#define POOL_PA (0x80800000 + JC_HART * 0x100000)
#define POOL_PAGES 256
#define TABLE_PTES 512
#define ASID (3 + JC_HART)
#define KEY 0x5bd1e9955bd1e995
#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

// Store j of a round goes to page 8j + j mod 8 above the round's base, 8 pages a store above the
// last round's, so that no two stores share a PTE line and every walk misses the L1D, and to
// line j of its page
#define ROUND_PAGES (BURST * 8)
#define ROUNDS (2 * TABLE_PTES / ROUND_PAGES)
#define STORE_OFF(j) (((j) * 8 + ((j) % 8)) * 4096 + (j) * 64 + 8)

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Identity gigapage for the code and data, and 1,024 pages at VA_POOL through two level-0
  // tables that alias the hart's 256 pool pages
  la s0, root
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 0, s3, PTE_V)
  li t0, TABLE_PTES * 8
  add s3, s3, t0
  SET_PTE(s2, 1, s3, PTE_V)
  srli t0, s0, 12
  li t1, SATP_SV39 | (ASID << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

s_start:
  li s5, KEY
  li s1, VA_POOL
  la s6, lead_buf
  li s3, 0
  li s4, 0
  // The rounds run one piece of code, so that from the second round on the burst is fetched
  // from the L1I and dispatches at full rate
round:
  // Stores to lines that no cache holds, which commit at once and drain only after their
  // first reads, so that the burst takes the SQ entries above them and its youngest stores
  // take the entries they free
  li TESTNUM, 1
  addi t0, s4, LEAD_SHIFT
  andi t0, t0, LEAD_SPAN - 1
  addi t0, t0, LEAD_MIN
  mv t1, s6
1:
  sd s5, 0(t1)
  addi t1, t1, 64
  addi t0, t0, -1
  bnez t0, 1b
  addi s6, s6, LEAD_LINES * 64

  // Independent stores, each to a page that no TLB holds, with no load between them
  li TESTNUM, 2
  add s7, s1, s3
  .set store, 0
  .rept BURST
  li t5, STORE_OFF(store)
  add t5, t5, s7
  xor a6, t5, s5
  sd a6, 0(t5)
  .set store, store + 1
  .endr
  fence rw, rw

  // Every store of the round holds its value
  li TESTNUM, 3
  .set store, 0
  .rept BURST
  li t5, STORE_OFF(store)
  add t5, t5, s7
  xor a6, t5, s5
  ld t6, 0(t5)
  FAIL_IF_NE(a6, t6)
  .set store, store + 1
  .endr

  // Cold pages again for the next round
  sfence.vma
  li t0, ROUND_PAGES * 4096
  add s3, s3, t0
  addi s4, s4, 1
  li t0, ROUNDS
  bne s4, t0, round

  CHECK_NO_TRAP
  TO_M
  PASS

  PRIV_HANDLERS

  .data
  .align 6
lead_buf:
  .space ROUNDS * LEAD_LINES * 64
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
  // Written by the assembler, so that no store brings its lines into the L1D
l0_table:
  .set page, 0
  .rept 2 * TABLE_PTES
  .dword (((POOL_PA + (page % POOL_PAGES) * 4096) >> 12) << 10) | RW_AD
  .set page, page + 1
  .endr
