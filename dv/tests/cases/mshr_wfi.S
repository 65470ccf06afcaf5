// Misses of one hart on every MSHR while the other sleeps in WFI
// Hart 1 writes its exit word, raises an I/O flag and sleeps in a WFI loop. Hart 0 waits for
// the flag (with PARTNER_FLAG set) and then until cycle START_AT, and runs MISSES independent
// loads, or stores with MISS_STORES set, to cold lines STEP bytes apart in the slow region, one
// line per L1D set. A FENCE follows, then the check of the values.
#include "jc_test.h"

#define SLOW_BASE 0x8a000000
#define STEP 4160
#define MISSES 40
#define SLEEP_FLAG 0x0200d000
#define START_AT 2000
#define LOAD_VALUE 0x4c0ad00000000000
#define STORE_VALUE 0x5702e00000000000

  .option norvc
  .text
  .globl main
main:
#if JC_HART == 0
  li TESTNUM, 1

#ifdef PARTNER_FLAG
  // Wait for hart 1's flag
  li t0, SLEEP_FLAG
1:
  ld t3, 0(t0)
  beqz t3, 1b
#else
  li t3, 1
#endif

  // Wait until cycle START_AT, after the settings of the testbench
  li t0, START_AT
2:
  csrr t1, cycle
  bltu t1, t0, 2b

  // A path that leaves a wait too early is predicted while the flag load or the cycle read is
  // still open. Its misses would take the slow lines ahead of time, so its base is the own line.
  seqz t2, t3
  sltu t4, t1, t0
  or t2, t2, t4
  neg t2, t2
  li s0, SLOW_BASE
  la t5, own_line
  xor t5, t5, s0
  and t5, t5, t2
  xor s0, s0, t5

  // Miss on every line, each address one add from the last
  li s4, STEP
#ifdef MISS_STORES
  li s1, STORE_VALUE
  .rept MISSES
  sd s1, 0(s0)
  addi s1, s1, 1
  add s0, s0, s4
  .endr
#else
  .rept MISSES / 8
  .irp reg, x10, x11, x12, x13, x14, x15, x16, x17
  ld \reg, 0(s0)
  add s0, s0, s4
  .endr
  .endr
#endif
  fence

#ifndef MISS_STORES
  // Check the last eight loads
  li TESTNUM, 2
  CHECK(x10, LOAD_VALUE + MISSES - 8)
  CHECK(x11, LOAD_VALUE + MISSES - 7)
  CHECK(x12, LOAD_VALUE + MISSES - 6)
  CHECK(x13, LOAD_VALUE + MISSES - 5)
  CHECK(x14, LOAD_VALUE + MISSES - 4)
  CHECK(x15, LOAD_VALUE + MISSES - 3)
  CHECK(x16, LOAD_VALUE + MISSES - 2)
  CHECK(x17, LOAD_VALUE + MISSES - 1)
  li s1, LOAD_VALUE
#else
  li s1, STORE_VALUE
#endif

  // Read every line back
  li TESTNUM, 3
  li s0, SLOW_BASE
  li s2, MISSES
3:
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s1)
  add s0, s0, s4
  addi s1, s1, 1
  addi s2, s2, -1
  bnez s2, 3b
  PASS

  .data
  .align 6
own_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0

  // The load values, one doubleword at the start of each line
  .section .slow, "aw"
  .set line, 0
  .rept MISSES
  .dword LOAD_VALUE + line
  .skip STEP - 8
  .set line, line + 1
  .endr

#else
  // Write the exit word, raise the flag and sleep
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
  fence
  li t0, SLEEP_FLAG
  sd t1, 0(t0)
  fence
1:
  wfi
  j 1b
#endif
