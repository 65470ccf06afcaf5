// Branches that resolve late: one on an operand that is INV in runahead, one at the end of a
// long divide chain on valid values, which is still running when the period ends
#include "jc_test.h"
#include "ra_chase.h"

#ifndef RA_STEPS
#define RA_STEPS 200
#endif

  .data
  RA_CHASE_REGION

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  li s2, RA_STEPS
  li s4, 3
  li s5, 0
  li s6, 0x7fffffffffffffff
  li s7, 0
  li s8, 0x10000

1:
  ld s1, 0(s1)
  ld t0, 8(s1)
  divu t1, t0, s4
  divu t1, t1, s4
  andi t1, t1, 1
  beqz t1, 2f
  addi s5, s5, 1
2:
  mv t2, s6
  divu t2, t2, s4
  divu t2, t2, s4
  divu t2, t2, s4
  divu t2, t2, s4
  bltu t2, s8, 3f
  addi s7, s7, 1
3:
  addi s6, s6, -77
  addi s2, s2, -1
  bnez s2, 1b

  // Every divide chain ended above the bound
  li TESTNUM, 2
  li t0, RA_STEPS
  bne s7, t0, jc_fail
  PASS

  RA_TRAP_HANDLER
