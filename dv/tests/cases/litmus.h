// Litmus test harness for two harts
#ifndef LITMUS_H
#define LITMUS_H

#include "jc_test.h"

// Shared region, the same physical lines for both programs
#define SHARED_BASE 0x82000000
#define BAR_OFS 0x000
#define X_OFS 0x040
#define Y_OFS 0x080
#define RES_OFS 0x0c0
#define ABORT_OFS 0x100

#ifndef LITMUS_ITERS
#define LITMUS_ITERS 150
#endif

// LITMUS_ORDER selects the ordering: 0 none, 1 fences, 2 acquire and release atomics
#ifndef LITMUS_ORDER
#define LITMUS_ORDER 0
#endif

#define LITMUS_OUTCOMES 16

// Registers kept across the loop
#define ITER s0
#define BASE s2
#define LFSR s3
#define BAR_TARGET s4
#define TAG s5
#define X_ADDR s6
#define Y_ADDR s7

// Both harts arrive, then neither passes until the other has. The AMO orders everything
// before it, and the fence everything after the spin.
#define BARRIER            \
  addi BAR_TARGET, BAR_TARGET, 2; \
  li t0, 1;                \
  amoadd.w.aqrl t1, t0, (BASE); \
8001:                      \
  ld t2, ABORT_OFS(BASE);  \
  bnez t2, litmus_abort;   \
  lw t1, BAR_OFS(BASE);    \
  blt t1, BAR_TARGET, 8001b; \
  fence r, rw

// Spins for 0 to 63 rounds drawn from a xorshift generator of the hart
#define DELAY              \
  slli t0, LFSR, 13;       \
  xor LFSR, LFSR, t0;      \
  srli t0, LFSR, 7;        \
  xor LFSR, LFSR, t0;      \
  slli t0, LFSR, 17;       \
  xor LFSR, LFSR, t0;      \
  andi t0, LFSR, 63;       \
8002:                      \
  beqz t0, 8003f;          \
  addi t0, t0, -1;         \
  j 8002b;                 \
8003:

// Sets dst to 1 when reg holds the value of tag plus k, else to 0. Uses t5, so reg must
// be another register.
#define IS_VALUE(dst, reg, k) \
  ori t5, TAG, k;          \
  sub dst, reg, t5;        \
  seqz dst, dst

  .globl jc_shared
  .globl jc_shared_end
  .set jc_shared, SHARED_BASE
  .set jc_shared_end, SHARED_BASE + 0x10000

// Start of the loop: each iteration stores values tagged with its number, so every store
// writes a value of its own
#define LITMUS_BEGIN               \
  .text;                           \
  .globl main;                     \
main:                              \
  li BASE, SHARED_BASE;            \
  addi X_ADDR, BASE, X_OFS;        \
  addi Y_ADDR, BASE, Y_OFS;        \
  li ITER, 0;                      \
  li BAR_TARGET, 0;                \
  li LFSR, 0x2545f491 + 0x9e3779 * JC_HART; \
litmus_loop:                       \
  BARRIER;                         \
  DELAY;                           \
  addi TAG, ITER, 1;               \
  slli TAG, TAG, 8

// Hart 1 publishes its outcome bits in a0, and hart 0 joins them with its own in a0
// through LITMUS_JOIN, which sees hart 1's bits in a1, and counts the outcome
#if JC_HART == 1
#define LITMUS_END                 \
  or t0, TAG, a0;                  \
  sd t0, RES_OFS(BASE);            \
  BARRIER;                         \
  addi ITER, ITER, 1;              \
  li t0, LITMUS_ITERS;             \
  blt ITER, t0, litmus_loop;       \
  li a0, 0;                        \
  ret;                             \
litmus_abort:                      \
  li a0, 0x3fe;                    \
  ret
#else
#define LITMUS_END                 \
  mv s8, a0;                       \
  BARRIER;                         \
  ld t0, RES_OFS(BASE);            \
  srli t1, t0, 8;                  \
  srli t2, TAG, 8;                 \
  li s11, 0x3fd;                   \
  bne t1, t2, litmus_fail;         \
  andi a1, t0, 0xff;               \
  mv a0, s8;                       \
  LITMUS_JOIN;                     \
  la t1, jc_counts;                \
  slli t2, a0, 3;                  \
  add t1, t1, t2;                  \
  ld t3, 0(t1);                    \
  addi t3, t3, 1;                  \
  sd t3, 0(t1);                    \
  li t1, LITMUS_ALLOWED;           \
  srl t1, t1, a0;                  \
  andi t1, t1, 1;                  \
  addi s11, a0, 0x200;             \
  beqz t1, litmus_fail;            \
  addi ITER, ITER, 1;              \
  li t0, LITMUS_ITERS;             \
  blt ITER, t0, litmus_loop;       \
  li a0, 0;                        \
  ret;                             \
litmus_fail:                       \
  li t0, 1;                        \
  sd t0, ABORT_OFS(BASE);          \
  mv a0, s11;                      \
  ret;                             \
litmus_abort:                      \
  li a0, 0x3fe;                    \
  ret;                             \
  .data;                           \
  .align 3;                        \
  .globl jc_counts;                \
  .globl jc_counts_end;            \
jc_counts:                         \
  .fill LITMUS_OUTCOMES, 8, 0;     \
jc_counts_end:
#endif

#endif
