// Contention between the harts on shared counters and reservations
//
// Hart 0 counts in jc_counts: SC failures in the LR/SC counter, broken reservations seen
// as SC failures for the same word and for the same line, SCs failed after the other
// hart's SC, and loads of a missing line that saw the old and the new value of the other
// hart's store.
#include "litmus.h"

#define AMO_COUNT_OFS 0x140
#define SC_COUNT_OFS 0x180
#define RES_WORD_OFS 0x1c0
#define FLAG0_OFS 0x200
#define FLAG1_OFS 0x240
#define SC1_OFS 0x280
#define MISS_OFS 0x1000
#define MISS_LINES 48

#define AMO_ROUNDS 120
#define SC_ROUNDS 120
#define BREAK_ROUNDS 24
#define PAIR_ROUNDS 24

#define SC_FAILS 0
#define BREAK_SAME 1
#define BREAK_LINE 2
#define SC_AFTER_SC 3
#define MISS_OLD 4
#define MISS_NEW 5

// Adds one to count number n
#define COUNT(n)           \
  la t5, jc_counts;        \
  ld t6, 8 * (n)(t5);      \
  addi t6, t6, 1;          \
  sd t6, 8 * (n)(t5)

// Waits until the flag at ofs holds the value of reg
#define WAIT_FLAG(ofs, reg) \
  mv t1, reg;              \
8101:                      \
  ld t2, ABORT_OFS(BASE);  \
  bnez t2, litmus_abort;   \
  ld t0, ofs(BASE);        \
  bne t0, t1, 8101b;       \
  fence r, rw

#define SET_FLAG(ofs, reg) \
  fence rw, w;             \
  sd reg, ofs(BASE)

  .text
  .globl main
main:
  li BASE, SHARED_BASE
  li BAR_TARGET, 0
  li LFSR, 0x2545f491 + 0x9e3779 * JC_HART
  BARRIER

  // Both harts add to one counter with AMOADD, each old value taken once
  li s11, 1
  li ITER, 0
  addi s1, BASE, AMO_COUNT_OFS
1:
  DELAY
  li t0, 1
  amoadd.d t1, t0, (s1)
  addi ITER, ITER, 1
  li t0, AMO_ROUNDS
  blt ITER, t0, 1b
  BARRIER
  ld t0, 0(s1)
  li t1, 2 * AMO_ROUNDS
  bne t0, t1, contention_fail

  // Both harts add to one counter with LR/SC loops
  li s11, 2
  li ITER, 0
  addi s1, BASE, SC_COUNT_OFS
2:
  andi t0, LFSR, 7
  slli t1, LFSR, 13
  xor LFSR, LFSR, t1
  srli t1, LFSR, 7
  xor LFSR, LFSR, t1
3:
  lr.d t1, (s1)
  addi t1, t1, 1
  sc.d t2, t1, (s1)
  beqz t2, 4f
#if JC_HART == 0
  COUNT(SC_FAILS)
#endif
  j 3b
4:
  addi ITER, ITER, 1
  li t0, SC_ROUNDS
  blt ITER, t0, 2b
  BARRIER
  ld t0, 0(s1)
  li t1, 2 * SC_ROUNDS
  bne t0, t1, contention_fail

  // A store of hart 1 between hart 0's LR and SC breaks the reservation: to the same
  // word in even rounds, to another word of the line in odd rounds
  li s11, 3
  li ITER, 0
  addi s1, BASE, RES_WORD_OFS
5:
  addi TAG, ITER, 1
  slli TAG, TAG, 8
#if JC_HART == 0
  lr.d t1, (s1)
  SET_FLAG(FLAG0_OFS, TAG)
  WAIT_FLAG(FLAG1_OFS, TAG)
  ori t1, TAG, 1
  sc.d t2, t1, (s1)
  beqz t2, contention_fail
  andi t0, ITER, 1
  bnez t0, 6f
  COUNT(BREAK_SAME)
  j 7f
6:
  COUNT(BREAK_LINE)
7:
#else
  WAIT_FLAG(FLAG0_OFS, TAG)
  ori t1, TAG, 0x11
  andi t0, ITER, 1
  slli t0, t0, 3
  add t0, t0, s1
  sd t1, 0(t0)
  SET_FLAG(FLAG1_OFS, TAG)
#endif
  BARRIER
  addi ITER, ITER, 1
  li t0, BREAK_ROUNDS
  blt ITER, t0, 5b

  // An SC of hart 0 after hart 1's successful SC to the same line must fail
  li s11, 4
  li ITER, 0
  addi s1, BASE, RES_WORD_OFS
8:
  addi TAG, ITER, 1
  slli TAG, TAG, 8
  li t0, 0x40000
  add TAG, TAG, t0
#if JC_HART == 0
  lr.d t1, (s1)
  SET_FLAG(FLAG0_OFS, TAG)
  WAIT_FLAG(FLAG1_OFS, TAG)
  ori t1, TAG, 1
  sc.d t2, t1, (s1)
  ld t3, SC1_OFS(BASE)
  andi t3, t3, 1
  beqz t3, 9f
  beqz t2, contention_fail
  COUNT(SC_AFTER_SC)
9:
#else
  WAIT_FLAG(FLAG0_OFS, TAG)
  lr.d t1, (s1)
  ori t1, TAG, 0x11
  sc.d t2, t1, (s1)
  seqz t2, t2
  or t2, t2, TAG
  sd t2, SC1_OFS(BASE)
  SET_FLAG(FLAG1_OFS, TAG)
#endif
  BARRIER
  addi ITER, ITER, 1
  li t0, PAIR_ROUNDS
  blt ITER, t0, 8b

  // Hart 0 loads a line that no one has touched while hart 1 stores to it, so the load
  // can wait on its miss when the store arrives. A second load must not see an older value.
  li s11, 5
  li ITER, 0
  li s1, SHARED_BASE + MISS_OFS
10:
  addi TAG, ITER, 1
  slli TAG, TAG, 8
  slli t0, ITER, 6
  add s9, s1, t0
#if JC_HART == 0
  ld a1, 0(s9)
  ld a2, 0(s9)
  ori t0, TAG, 0x11
  beqz a1, 11f
  bne a1, t0, contention_fail
  bne a2, t0, contention_fail
  COUNT(MISS_NEW)
  j 12f
11:
  COUNT(MISS_OLD)
  beqz a2, 12f
  bne a2, t0, contention_fail
12:
#else
  andi t0, LFSR, 31
  slli t1, LFSR, 13
  xor LFSR, LFSR, t1
  srli t1, LFSR, 7
  xor LFSR, LFSR, t1
13:
  beqz t0, 14f
  addi t0, t0, -1
  j 13b
14:
  ori t1, TAG, 0x11
  sd t1, 0(s9)
#endif
  BARRIER
#if JC_HART == 0
  ld t0, 0(s9)
  ori t1, TAG, 0x11
  bne t0, t1, contention_fail
#endif
  addi ITER, ITER, 1
  li t0, MISS_LINES
  blt ITER, t0, 10b

  li a0, 0
  ret

contention_fail:
  li t0, 1
  sd t0, ABORT_OFS(BASE)
  mv a0, s11
  ret
litmus_abort:
  li a0, 0x3fe
  ret

#if JC_HART == 0
  .data
  .align 3
  .globl jc_counts
  .globl jc_counts_end
jc_counts:
  .fill 6, 8, 0
jc_counts_end:
#endif
