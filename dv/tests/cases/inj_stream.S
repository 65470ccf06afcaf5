// L1D traffic for error injection
#include "jc_test.h"

// INJ_CONSUME stores to each line and later loads it. INJ_WRITEBACK only stores, so every dirty
// line leaves by eviction. INJ_READ loads clean lines, each twice.
#define LINES 1024
#define LINE 64
#define BATCH 16
#ifndef PASSES
#define PASSES 3
#endif
#define CAUSE_POISON 24
#ifdef INJ_CONSUME
#define STORE_OFFSET 8
#else
#define STORE_OFFSET 0
#endif

  .text
  .globl main
main:
  la t0, poison_trap
  csrw mtvec, t0
  li s2, 0
  li s4, 0
  li s3, PASSES

next_pass:
  la s0, buffer
  li s1, LINES / BATCH

next_batch:
#if defined(INJ_CONSUME) || defined(INJ_WRITEBACK)
  // Store a value of this pass into every line of the batch. The fill that the store misses on
  // writes word 0 first, so an armed L1D data flip lands in a dirty line. INJ_CONSUME stores to
  // word 1, so that its loads of word 0 read the array and no store forwards to them.
  mv t0, s0
  li t1, BATCH
1:
  slli t2, s3, 48
  xor t2, t2, t0
  sd t2, STORE_OFFSET(t0)
  addi t0, t0, LINE
  addi t1, t1, -1
  bnez t1, 1b
#endif

#ifdef INJ_CONSUME
  // Read word 0 of the lines stored two batches before, whose fills have long been installed,
  // so that the loads read the array and no store forwards to them, then word 1
  mv t0, s0
  li t3, -2 * BATCH * LINE
  add t0, t0, t3
  la t4, buffer
  bgeu t0, t4, 2f
  li t4, LINES * LINE
  add t0, t0, t4
2:
  li t1, BATCH
7:
  ld t2, 0(t0)
  add s4, s4, t2
  ld t2, 8(t0)
  add s4, s4, t2
  addi t0, t0, LINE
  addi t1, t1, -1
  bnez t1, 7b
#endif

#ifdef INJ_READ
  // Miss on this batch, and hit on the batch two before it, which has been filled
  mv t0, s0
  li t3, -2 * BATCH * LINE
  add t3, t3, s0
  la t4, buffer
  bgeu t3, t4, 3f
  li t4, LINES * LINE
  add t3, t3, t4
3:
  li t1, BATCH
4:
  ld t2, 0(t0)
  add s4, s4, t2
  ld t2, 0(t3)
  add s4, s4, t2
  addi t0, t0, LINE
  addi t3, t3, LINE
  addi t1, t1, -1
  bnez t1, 4b
#endif

  addi s0, s0, BATCH * LINE
  addi s1, s1, -1
  bnez s1, next_batch
  addi s3, s3, -1
  bnez s3, next_pass
  PASS

  // Cause 24 overwrites the whole word, which clears its poison, and skips the load
  .align 2
poison_trap:
  csrr t5, mcause
  li t6, CAUSE_POISON
  bne t5, t6, 5f
  csrr t5, mtval
  sd zero, 0(t5)
  addi s2, s2, 1
  csrr t5, mepc
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t5, t5, 2
  addi t6, t6, -3
  bnez t6, 6f
  addi t5, t5, 2
6:
  csrw mepc, t5
  mret
5:
  andi a0, t5, 0x3f
  ori a0, a0, 0x400
  j jc_exit

  .data
  .align 12
buffer:
  .set n, 0
  .rept LINES
  .dword 0x5a00000000000000 + n
  .skip LINE - 8
  .set n, n + 1
  .endr
