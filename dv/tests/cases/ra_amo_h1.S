// LR and SC pairs on a line that only this hart writes, each SC close behind its LR
#include "jc_test.h"

#define PAIRS 1500
#define SHARED 0x80F00000

  .text
  .globl main
main:
  li s4, SHARED
  li s2, PAIRS
  li s3, 0
  sd zero, 0(s4)

1:
  lr.d t0, (s4)
  addi t0, t0, 1
  sc.d t1, t0, (s4)
  beqz t1, 2f
  addi s3, s3, 1
  j 1b
2:
  li t2, 6
3:
  addi t2, t2, -1
  bnez t2, 3b
  addi s2, s2, -1
  bnez s2, 1b

  // No SC failed, and the line counted every pair
  li TESTNUM, 2
  bnez s3, jc_fail
  li TESTNUM, 3
  ld t0, 0(s4)
  li t1, PAIRS
  bne t0, t1, jc_fail
  PASS
