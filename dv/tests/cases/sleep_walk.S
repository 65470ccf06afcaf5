// Page walks of a hart asleep in WFI beside the other hart's misses
#include "priv_test.h"

// Hart 0's cold lines, one per L1D set in turn, in the slow region
#define SLOW_BASE 0x8a000000
#define SLOW_STEP 4160
#define FLOOD_LINES 1024

// I/O words: hart 0's start flag, and the count of open reads of the slow region
#define GO_FLAG 0x0200c000
#define OPEN_COUNT 0x0200c040
#define MSHRS 16
#define SHARE 2

// Hart 1's page tables, data pages and done flag (the .walk section). The tables lie in the
// slow region and only the walks read them, so every PTE line of the two walks is cold.
#define WALK_ROOT 0x8a800000
#define L1_FIRST 0x8a801000
#define L1_SECOND 0x8a802000
#define L0_FIRST 0x8a803000
#define L0_SECOND 0x8a804000
#define PAGE_FIRST 0x8a805000
#define PAGE_SECOND 0x8a806000
#define DONE_FLAG 0x8a807000
#define VA_FIRST 0x200000000
#define VA_SECOND 0x240000000
#define ASID 5

#define PTE_OF(pa, flags) ((((pa) >> 12) << 10) | (flags))
#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define VALUE_FIRST 0x5e1f000000000001
#define VALUE_SECOND 0x5e1f000000000002

// Walks that start past the WFI, one or two
#ifndef WALKS
#define WALKS 2
#endif
#ifndef DIVIDES
#define DIVIDES 4
#endif
#define MIE_MEIE 0x800

  // The done flag is the one line that both harts access
  .globl jc_shared
  .globl jc_shared_end
  .set jc_shared, DONE_FLAG
  .set jc_shared_end, DONE_FLAG + 64

  .option norvc
  .text
  .globl main
main:
#if JC_HART == 0
  // Spin on the I/O flag
  li s0, GO_FLAG
1:
  ld t0, 0(s0)
  beqz t0, 1b

  // Load from 16 cold lines at a time, round the region, until hart 1 is done
  li s1, SLOW_BASE
  li s2, SLOW_BASE + FLOOD_LINES * SLOW_STEP
  li s3, SLOW_STEP
  li s4, DONE_FLAG
2:
  .rept 2
  .irp reg, x10, x11, x12, x13, x14, x15, x16, x17
  ld \reg, 0(s1)
  add s1, s1, s3
  .endr
  .endr
  bltu s1, s2, 3f
  li s1, SLOW_BASE
3:
  ld t0, 0(s4)
  beqz t0, 2b
  PASS

#else
  // Sv39 with the tables of the .walk section, wake on MEIP
  PRIV_SETUP
  li t0, SATP_SV39 | (ASID << 44) | (WALK_ROOT >> 12)
  csrw satp, t0
  sfence.vma
  li t0, MIE_MEIE
  csrw mie, t0
  MRET_TO(PRV_S, s_start)

s_start:
  // Release hart 0 and wait until its misses hold all but hart 1's share
  li t0, GO_FLAG
  li t1, 1
  sd t1, 0(t0)
  li t0, OPEN_COUNT
  li t2, MSHRS - SHARE
1:
  ld t1, 0(t0)
  bltu t1, t2, 1b

  // A path that leaves the wait too early is predicted while the count read is open. Its
  // loads would start the walks ahead of time, so their addresses are then the own word.
  sltu t3, t1, t2
  neg t3, t3
  la t4, own_word
  li a1, VA_FIRST
  xor t5, t4, a1
  and t5, t5, t3
  xor a1, a1, t5
  li a2, VA_SECOND
  xor t5, t4, a2
  and t5, t5, t3
  xor a2, a2, t5

  // Hold the WFI behind a chain of divides, so that the loads past it miss the DTLB and
  // their walks read the root line before the WFI commits
  li t5, -1
  srli t5, t5, 1
  or t5, t5, t1
  li t6, 3
  .rept DIVIDES
  divu t5, t5, t6
  .endr
  wfi

  // The wake traps to the M handler, which returns here
  .globl walk_loads
walk_loads:
  ld a3, 0(a1)
#if WALKS == 2
  ld a4, 0(a2)
#endif

  // Check the words of the walked pages and release hart 0
  li TESTNUM, 1
  CHECK(a3, VALUE_FIRST)
#if WALKS == 2
  li TESTNUM, 2
  CHECK(a4, VALUE_SECOND)
#endif
  li t0, DONE_FLAG
  li t1, 1
  sd t1, 0(t0)
  TO_M
  PASS

  PRIV_HANDLERS

  .data
  .align 6
own_word:
  .dword 0, 0, 0, 0, 0, 0, 0, 0

  // Root: an I/O gigapage, the code gigapage and one table for each walk, all on root line 1
  .section .walk, "aw", @progbits
  .dword PTE_OF(0, RW_AD | PTE_G)
  .dword 0
  .dword PTE_OF(0x80000000, PTE_RWX_AD | PTE_G)
  .skip 5 * 8
  .dword PTE_OF(L1_FIRST, PTE_V)
  .dword PTE_OF(L1_SECOND, PTE_V)
  .skip 4096 - 10 * 8

  // Level 1 and level 0 of each walk, then the pages
  .dword PTE_OF(L0_FIRST, PTE_V)
  .skip 4096 - 8
  .dword PTE_OF(L0_SECOND, PTE_V)
  .skip 4096 - 8
  .dword PTE_OF(PAGE_FIRST, RW_AD)
  .skip 4096 - 8
  .dword PTE_OF(PAGE_SECOND, RW_AD)
  .skip 4096 - 8
  .dword VALUE_FIRST
  .skip 4096 - 8
  .dword VALUE_SECOND
  .skip 4096 - 8
  .dword 0
  .skip 64 - 8
#endif
