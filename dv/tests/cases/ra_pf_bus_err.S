// Runahead prefetches into a window whose reads fail, then the demand loads of the same lines
#include "jc_test.h"
#include "ra_chase.h"

#define STEPS 48
#define ERR_WINDOW 0x80400000

  .data
  RA_CHASE_REGION

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  li s3, ERR_WINDOW
  li s2, STEPS
  li s4, 3
  li s7, 12345

  // The window load waits for a divide chain, so it issues only once the hart runs ahead
1:
  ld s1, 0(s1)
  divu t1, s7, s4
  divu t1, t1, s4
  divu t1, t1, s4
  divu t1, t1, s4
  and t1, t1, zero
  add t2, s3, t1
  ld t0, 0(t2)
  addi s3, s3, 64
  addi s2, s2, -1
  bnez s2, 1b
  PASS

  RA_TRAP_HANDLER
