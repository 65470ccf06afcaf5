// L1-resident loop: sums a 2 KiB table many times, beside a hart that runs ahead
#include "jc_test.h"

#ifndef L1_PASSES
#define L1_PASSES 150
#endif
#define L1_WORDS 256

  .data
  .align 6
ra_l1_table:
  .set l1_word, 0
  .rept L1_WORDS
  .dword l1_word * 3 + 1
  .set l1_word, l1_word + 1
  .endr

  .text
  .globl main
main:
  li s2, L1_PASSES
  li s5, 0

1:
  // Eight independent loads and adds a step, over every line of the table
  la s1, ra_l1_table
  li s3, L1_WORDS / 8
2:
  ld t0, 0(s1)
  ld t1, 8(s1)
  ld t2, 16(s1)
  ld t3, 24(s1)
  ld t4, 32(s1)
  ld a0, 40(s1)
  ld a1, 48(s1)
  ld a2, 56(s1)
  add t0, t0, t1
  add t2, t2, t3
  add t4, t4, a0
  add a1, a1, a2
  add t0, t0, t2
  add t4, t4, a1
  add s5, s5, t0
  add s5, s5, t4
  addi s1, s1, 64
  addi s3, s3, -1
  bnez s3, 2b
  addi s2, s2, -1
  bnez s2, 1b

  // Each pass adds 3 * (0 + ... + 255) + 256 = 98,176
  li TESTNUM, 2
  li t0, 98176 * L1_PASSES
  bne s5, t0, jc_fail
  PASS
