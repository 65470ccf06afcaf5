// An LR reservation held across a runahead period, with back-invalidates of recently read
// lines from the L2 model. Each step reserves a line not read before, so that the line is
// among the recent ones. The SC after each period may fail, and must when its line was
// back-invalidated.
#include "jc_test.h"
#include "ra_chase.h"

#ifndef RA_STEPS
#define RA_STEPS 160
#endif

  .data
  RA_CHASE_REGION
  .align 6
ra_resv:
  .zero RA_STEPS * 64

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  la s4, ra_resv
  li s2, RA_STEPS
  li s3, 0

1:
  lr.d t0, (s4)
  ld s1, 0(s1)
  addi t0, t0, 1
  sc.d t1, t0, (s4)
  add s3, s3, t1
  addi s4, s4, 64
  addi s2, s2, -1
  bnez s2, 1b
  PASS

  RA_TRAP_HANDLER
