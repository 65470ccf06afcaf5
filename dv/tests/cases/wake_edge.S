// Short sleeps of hart 1 beside hart 0's misses
#include "jc_test.h"

// Hart 1's access after each wake
#define MODE_STORE_FENCE 1
#define MODE_LOAD_USE 2
#define MODE_AMO 3

#ifndef MODE
#define MODE MODE_STORE_FENCE
#endif

#ifndef SLEEPS
#define SLEEPS 12
#endif

// I/O words: hart 0's start flag, and the count of open reads of the slow region
#define GO_FLAG 0x0200c000
#define OPEN_COUNT 0x0200c040
#define MSHRS 16
#define SHARE 2
#define STEADY_READS 8

#define MIE_MEIE 0x800
#define MIP_MEIP 0x800
#define VALUE_BASE 0x5c00000000000000
#define INIT_BASE 0x0456000000000000

  .option norvc
  .text
  .globl main
main:
  // Wake on MEIP, with interrupts off in mstatus unless TAKE_IRQ is defined
  li t0, MIE_MEIE
  csrw mie, t0

  // Release hart 0 and wait until its misses hold all but hart 1's share, or their count
  // stays the same for eight reads
  li t0, GO_FLAG
  li t1, 1
  sd t1, 0(t0)
  li t0, OPEN_COUNT
  li t2, MSHRS - SHARE
  li t4, 0
  li t5, 0
  li t6, STEADY_READS
1:
  ld t1, 0(t0)
  bgeu t1, t2, 3f
  beqz t1, 2f
  bne t1, t4, 2f
  addi t5, t5, 1
  bgeu t5, t6, 3f
  j 1b
2:
  mv t4, t1
  li t5, 1
  j 1b
3:

#ifdef TAKE_IRQ
  // Take MEIP at each wake, so that the wake's trace slot is the interrupt's trap slot
  call jc_use_trap_handler
  csrsi mstatus, 8
#endif

  // Each pass stores to a cold line of its own and sleeps, and after the wake accesses
  // another cold line
  la a0, we_sleep_lines
  la a1, we_body_lines
  li a2, VALUE_BASE
  li a3, SLEEPS
  li a4, 0
  li a5, 0
  j 4f
  .align 6
4:
#ifndef NO_SLEEP_STORE
  sd a2, 0(a0)
#endif
  .globl we_mark
we_mark:
  addi a5, a5, 1
#ifdef POLL_PENDING
  // Sleep only once MEIP is pending, so that the WFI commits with it pending
  li t1, MIP_MEIP
5:
  csrr t0, mip
  and t0, t0, t1
  beqz t0, 5b
#endif
  .globl we_wfi
we_wfi:
  wfi
  addi a6, a6, 1

  // The access's address waits for a read of mip, so that it cannot run before the WFI
  csrr t2, mip
  andi t2, t2, 0
  add t3, a1, t2
#if MODE == MODE_LOAD_USE
  ld t1, 0(t3)
  add a4, a4, t1
#elif MODE == MODE_AMO
  amoadd.d t1, a2, (t3)
  add a4, a4, t1
#else
  sd a2, 0(t3)
  fence rw, rw
#endif
  .globl we_done
we_done:
  addi a0, a0, 64
  addi a1, a1, 64
  addi a2, a2, 1
  addi a3, a3, -1
  bnez a3, 4b

  // Check the stores before each sleep
  la a0, we_sleep_lines
  la a1, we_body_lines
  li a2, VALUE_BASE
  li a3, SLEEPS
  li TESTNUM, 1
6:
#ifndef NO_SLEEP_STORE
  ld t0, 0(a0)
  FAIL_IF_NE(t0, a2)
#endif
  addi a0, a0, 64
  addi a2, a2, 1
  addi a3, a3, -1
  bnez a3, 6b

  // Check the accesses after each wake: the sum of the loaded or old words, and the words
  // that the stores or AMOs left
#if MODE != MODE_STORE_FENCE
  li TESTNUM, 2
  li t0, SLEEPS * INIT_BASE + SLEEPS * (SLEEPS - 1) / 2
  FAIL_IF_NE(a4, t0)
#endif
  li TESTNUM, 3
  li a2, VALUE_BASE
  li a3, SLEEPS
  li t1, INIT_BASE
7:
  ld t0, 0(a1)
#if MODE == MODE_STORE_FENCE
  FAIL_IF_NE(t0, a2)
#elif MODE == MODE_AMO
  add t2, t1, a2
  FAIL_IF_NE(t0, t2)
#else
  FAIL_IF_NE(t0, t1)
#endif
  addi a1, a1, 64
  addi a2, a2, 1
  addi t1, t1, 1
  addi a3, a3, -1
  bnez a3, 7b
  PASS

  // Hart 1's lines, which no access touches before the one under test
  .data
  .align 6
  .globl we_lines
we_lines:
  .globl we_sleep_lines
we_sleep_lines:
  .rept SLEEPS
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .endr
  .globl we_body_lines
we_body_lines:
  .rept SLEEPS
  .dword INIT_BASE + (. - we_body_lines) / 64, 0, 0, 0, 0, 0, 0, 0
  .endr
  .globl we_lines_end
we_lines_end:
