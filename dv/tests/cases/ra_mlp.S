// Pointer chase with eight independent misses behind every step
#include "jc_test.h"
#include "ra_chase.h"

#ifndef RA_STEPS
#define RA_STEPS 300
#endif
#define FAR_STEP 512

  .data
  RA_CHASE_REGION
  .align 6
ra_far:
  .zero RA_STEPS * FAR_STEP

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  la s3, ra_far
  li s2, RA_STEPS
  li s5, 0

1:
  ld s1, 0(s1)
  ld t0, 0(s3)
  ld t1, 64(s3)
  ld t2, 128(s3)
  ld t3, 192(s3)
  ld t4, 256(s3)
  ld a0, 320(s3)
  ld a1, 384(s3)
  ld a2, 448(s3)
  add s5, s5, t0
  add s5, s5, t1
  add s5, s5, t2
  add s5, s5, t3
  add s5, s5, t4
  add s5, s5, a0
  add s5, s5, a1
  add s5, s5, a2
  sd s5, 8(s3)
  addi s3, s3, FAR_STEP
  addi s2, s2, -1
  bnez s2, 1b

  // The far region holds zeros, so the sum stays zero
  li TESTNUM, 2
  bnez s5, jc_fail
  PASS

  RA_TRAP_HANDLER
