// One hart sleeps in WFI while the other hart's misses take the MSHRs
#include "jc_test.h"

// Hart 1's work around its sleep
#define MODE_STORE_FENCE 1
#define MODE_LOAD_USE 2
#define MODE_SLEEP_DRAIN 3
#define MODE_AMO 4
#define MODE_LRSC 5
#define MODE_AMO_PAIR 6

#ifndef MODE
#define MODE MODE_STORE_FENCE
#endif

// Hart 0's cold lines, one per L1D set, in the slow region
#define SLOW_BASE 0x8a000000
#define SLOW_STEP 4160
#ifndef SLOW_LINES
#define SLOW_LINES 96
#endif

// I/O words: hart 0's start flag, and the count of open reads of the slow region
#define GO_FLAG 0x0200c000
#define OPEN_COUNT 0x0200c040
#define MSHRS 16
#define SHARE 2
#define STEADY_READS 8

// Stores of hart 1 before its WFI when it sleeps with stores to drain
#ifndef SLEEP_STORES
#define SLEEP_STORES 16
#endif

#define MIE_MEIE 0x800
#define VALUE_BASE 0x5b00000000000000
#define INIT_BASE 0x0123000000000000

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

  // Load from or store to every cold line
  li s1, SLOW_BASE
  li s2, SLOW_LINES
  li s3, SLOW_STEP
  li s5, 0
2:
#ifdef FLOOD_LOADS
  ld t0, 0(s1)
  xor s5, s5, t0
#else
  sd s2, 8(s1)
#endif
  add s1, s1, s3
  addi s2, s2, -1
  bnez s2, 2b
  PASS

#else
  // Wake on MEIP, with interrupts off in mstatus
  li t0, MIE_MEIE
  csrw mie, t0
  la s0, ws_lines
  li s1, VALUE_BASE

#if MODE == MODE_SLEEP_DRAIN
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

  // Store to cold lines of hart 1 and sleep at once
  li TESTNUM, 1
  li s2, SLEEP_STORES
  mv s3, s0
  mv s4, s1
  j 4f
  .align 6
4:
  sd s4, 0(s3)
  addi s3, s3, 64
  addi s4, s4, 1
  addi s2, s2, -1
  bnez s2, 4b
  wfi

  // Read the stores back
  li TESTNUM, 2
  li s2, SLEEP_STORES
5:
  ld t0, 0(s0)
  FAIL_IF_NE(t0, s1)
  addi s0, s0, 64
  addi s1, s1, 1
  addi s2, s2, -1
  bnez s2, 5b
  PASS

#else
  // Run the body twice on cold lines of hart 1, first without the flag and WFI, so that its
  // code is in the L1I when hart 1 wakes
  li s5, 0
  li s9, 0
  j 1f
  .align 6
1:
  beqz s9, 2f
  li t0, GO_FLAG
  sd s9, 0(t0)
  wfi
2:
#if MODE == MODE_LOAD_USE
  // The load's address waits for a read of mip, so that it cannot run before the WFI
  csrr t2, mip
  andi t2, t2, 0
  add t3, s0, t2
  ld t1, 0(t3)
  add s4, s4, t1
#elif MODE == MODE_AMO || MODE == MODE_LRSC || MODE == MODE_AMO_PAIR
  // The locked access's address also waits for a read of mip
  csrr t2, mip
  andi t2, t2, 0
  add t3, s0, t2
#if MODE == MODE_AMO
  amoadd.d t1, s1, (t3)
  add s5, s5, t1
#elif MODE == MODE_LRSC
3:
  lr.d t1, (t3)
  add t2, t1, s1
  sc.d t4, t2, (t3)
  bnez t4, 3b
  add s5, s5, t1
#else
  // Two AMOs to two cold lines, the second line the one after the first
  amoadd.d t1, s1, (t3)
  addi t4, t3, 64
  amoswap.d t2, s1, (t4)
  add s5, s5, t1
  add s5, s5, t2
#endif
#else
  sd s1, 0(s0)
  fence rw, rw
#endif
  .globl wake_done
wake_done:
  addi s0, s0, 64
#if MODE == MODE_AMO_PAIR
  addi s0, s0, 64
#endif
  addi s1, s1, 1
  addi s9, s9, 1
  li t0, 2
  bltu s9, t0, 1b

  // Check the loaded words or the stores
  li TESTNUM, 1
  la s0, ws_lines
  li s1, VALUE_BASE
#if MODE == MODE_LOAD_USE
  li t0, 2 * INIT_BASE + 1
  FAIL_IF_NE(s4, t0)
#elif MODE == MODE_AMO || MODE == MODE_LRSC
  // Old values of lines 0 and 1, and the sums left in them
  li t0, 2 * INIT_BASE + 1
  FAIL_IF_NE(s5, t0)
  li TESTNUM, 2
  li t1, INIT_BASE
  add t1, t1, s1
  ld t0, 0(s0)
  FAIL_IF_NE(t0, t1)
  li TESTNUM, 3
  addi t1, t1, 2
  ld t0, 64(s0)
  FAIL_IF_NE(t0, t1)
#elif MODE == MODE_AMO_PAIR
  // Old values of lines 0 to 3, the sums left in lines 0 and 2 and the swapped values in
  // lines 1 and 3
  li t0, 4 * INIT_BASE + 6
  FAIL_IF_NE(s5, t0)
  li TESTNUM, 2
  li t1, INIT_BASE
  add t1, t1, s1
  ld t0, 0(s0)
  FAIL_IF_NE(t0, t1)
  li TESTNUM, 3
  ld t0, 64(s0)
  FAIL_IF_NE(t0, s1)
  li TESTNUM, 4
  addi t1, t1, 3
  ld t0, 128(s0)
  FAIL_IF_NE(t0, t1)
  li TESTNUM, 5
  addi t2, s1, 1
  ld t0, 192(s0)
  FAIL_IF_NE(t0, t2)
#else
  ld t0, 0(s0)
  FAIL_IF_NE(t0, s1)
  ld t0, 64(s0)
  addi s1, s1, 1
  FAIL_IF_NE(t0, s1)
#endif
  PASS
#endif

  // Hart 1's lines, which no access touches before the one under test
  .data
  .align 6
  .globl ws_lines
ws_lines:
  .rept 20
  .dword INIT_BASE + (. - ws_lines) / 64, 0, 0, 0, 0, 0, 0, 0
  .endr
  .globl ws_lines_end
ws_lines_end:
#endif
