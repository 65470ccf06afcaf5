// Pointer chase: every step blocks at the ROB head on an L1D miss
#include "jc_test.h"
#include "ra_chase.h"

#ifndef RA_STEPS
#define RA_STEPS 400
#endif

  .data
  RA_CHASE_REGION

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  li s10, 0
  la s1, ra_chase
  li s2, RA_STEPS
#ifdef RA_IRQ
  // Timer and external interrupts, each enabled again once its input has fallen
  li t0, 0x880
  csrs mie, t0
  csrsi mstatus, 8
#endif

1:
  ld s1, 0(s1)
  addi s2, s2, -1
#ifdef RA_IRQ
  csrr t0, mip
  li t1, 0x880
  and t0, t0, t1
  xor t1, t1, t0
  csrs mie, t1
#endif
  bnez s2, 1b

#ifdef RA_IRQ
  // Some interrupts must have been taken
  li TESTNUM, 2
  beqz s10, jc_fail
#endif
  PASS

  RA_TRAP_HANDLER
