// Store misses to many cold lines of a slow region
// Each store writes one word of a line that no other access of the program touches before
// it, FLOOD_LINES lines FLOOD_STRIDE bytes apart, so that every store misses and holds an
// MSHR until its fill. With FLOOD_BATCH set, a FENCE follows every FLOOD_BATCH stores, so
// that the hart holds at most that many MSHRs. After the last store a FENCE and an I/O store
// to the hart's mark address, then every word is read back unless FLOOD_NO_READBACK is set.
// With FLOOD_SHARED both harts store to the same lines, hart h to word h. With FLOOD_LRSC an
// LR/SC pair and an AMO on a line of the hart follow the mark. FLOOD_SLEEP 1 sleeps in WFI
// until the machine timer is pending before the first store, and FLOOD_SLEEP 2 after the last.
#include "jc_test.h"

#ifndef FLOOD_BASE
#define FLOOD_BASE 0x8a000000
#endif
#ifndef FLOOD_LINES
#define FLOOD_LINES 64
#endif
#ifndef FLOOD_STRIDE
#define FLOOD_STRIDE 4160
#endif
#ifndef FLOOD_BATCH
#define FLOOD_BATCH 0
#endif
#ifndef FLOOD_START
#define FLOOD_START 0
#endif
#ifndef FLOOD_SLEEP
#define FLOOD_SLEEP 0
#endif
#define MIP_MTIP 0x80

// Sleep in WFI until the machine timer is pending. MIE stays clear, so the timer wakes WFI
// without a trap.
.macro sleep_until_timer
  li t0, MIP_MTIP
  csrs mie, t0
7:
  wfi
  csrr t1, mip
  and t1, t1, t0
  beqz t1, 7b
  csrc mie, t0
.endm

// Hart h's lines, and the word it writes in each
#ifdef FLOOD_SHARED
#define HART_BASE FLOOD_BASE
#define WORD_OFFSET (8 * JC_HART)
#else
#define HART_BASE (FLOOD_BASE + 0x80000 * JC_HART)
#define WORD_OFFSET 0
#endif
#define VALUE_BASE (0x5a00000000000000 + 0x0100000000000000 * JC_HART)
#define VALUE_ADD 0x0000001000000001
#define MARK_ADDR (0x0200f000 + 8 * JC_HART)

  .text
  .globl main
main:
  li TESTNUM, 1

  // Wait until the cycle counter reaches FLOOD_START
  li t0, FLOOD_START
1:
  csrr t1, cycle
  bltu t1, t0, 1b
#if FLOOD_SLEEP == 1
  sleep_until_timer
#endif

  // Store to every line: s0 address, s1 value, s2 lines left, s3 stores left in the batch
  li s0, HART_BASE + WORD_OFFSET
  li s1, VALUE_BASE
  li s2, FLOOD_LINES
  li s3, FLOOD_BATCH
  li s4, FLOOD_STRIDE
2:
  sd s1, 0(s0)
  add s0, s0, s4
  addi s1, s1, 1
  addi s2, s2, -1
#if FLOOD_BATCH > 0
  addi s3, s3, -1
  bnez s3, 3f
  fence rw, rw
  li s3, FLOOD_BATCH
3:
#endif
  bnez s2, 2b
#if FLOOD_SLEEP == 2
  sleep_until_timer
#endif
  fence iorw, iorw
  li t0, MARK_ADDR
  sd TESTNUM, 0(t0)

#ifdef FLOOD_LRSC
  // LR/SC and an AMO on the hart's own line, after the hart's stores have drained
  li TESTNUM, 2
  la s5, flood_own
  li s6, VALUE_ADD
4:
  lr.d a0, (s5)
  add a1, a0, s6
  sc.d a2, a1, (s5)
  bnez a2, 4b
  CHECK(a0, 0x0123456789abcdef)
  li TESTNUM, 3
  amoadd.d a0, s6, (s5)
  CHECK(a0, 0x0123456789abcdef + VALUE_ADD)
#endif

#ifndef FLOOD_NO_READBACK
  // Read every word back
  li TESTNUM, 4
  li s0, HART_BASE + WORD_OFFSET
  li s1, VALUE_BASE
  li s2, FLOOD_LINES
5:
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s1)
  add s0, s0, s4
  addi s1, s1, 1
  addi s2, s2, -1
  bnez s2, 5b
#endif
  PASS

#ifdef FLOOD_LRSC
  .data
  .align 6
flood_own:
  .dword 0x0123456789abcdef, 0, 0, 0, 0, 0, 0, 0
#endif
