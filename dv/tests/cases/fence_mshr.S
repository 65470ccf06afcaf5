// Fences of one hart while the other hart's store misses hold every MSHR
#include "jc_test.h"

// KIND selects hart 1's fence
#define KIND_FENCE_RW 1
#define KIND_FENCE_I 2
#define KIND_SFENCE 3

#ifndef KIND
#define KIND KIND_FENCE_RW
#endif

// Hart 0's cold lines, one per L1D set, in the slow region
#define SLOW_BASE 0x8a000000
#define SLOW_STEP 4160
#define SLOW_LINES 64

// I/O words: hart 0's start flag, and the count of open reads of the slow region
#define GO_FLAG 0x0200c000
#define OPEN_COUNT 0x0200c040
#define MSHRS 16

// Reads of the count in a row that end the wait when they see the same nonzero count
#define STEADY_READS 8

// Rounds of store and fence
#define ROUNDS 24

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

  // Store to every cold line
  li s1, SLOW_BASE
  li s2, SLOW_LINES
  li s3, SLOW_STEP
2:
  sd s2, 8(s1)
  add s1, s1, s3
  addi s2, s2, -1
  bnez s2, 2b
  PASS

#else
  // Make the own line held
  la s0, own_line
  li t0, 1
  sd t0, 0(s0)
  fence

  // Time the fences with hart 0 spinning
  li TESTNUM, 1
  call rounds

  // Release hart 0 and wait until its store misses take every MSHR, or as many as it gets.
  // Eight equal reads take about 200 cycles, far less than a fill.
  li t0, GO_FLAG
  li t1, 1
  sd t1, 0(t0)
  li t0, OPEN_COUNT
  li t2, MSHRS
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

  // Time them again beside hart 0's store misses
  li TESTNUM, 2
  call rounds

  // Check the last value
  li TESTNUM, 3
  ld t0, 0(s0)
  li t1, ROUNDS
  bne t0, t1, jc_fail
  PASS

  // Store to the own line, fence, and 12 addi per round
rounds:
  li s1, ROUNDS
  li s2, 1
  j 2f
  .align 6
2:
  sd s2, 0(s0)
#if KIND == KIND_FENCE_I
  fence.i
#elif KIND == KIND_SFENCE
  sfence.vma
#else
  fence rw, rw
#endif
  addi s1, s1, -1
  addi s2, s2, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  addi t3, t3, 1
  bnez s1, 2b
  ret

  .data
  .align 6
own_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
#endif
