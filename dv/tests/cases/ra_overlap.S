// Overlap: a head load waits on a line that the last period prefetched early
#include "jc_test.h"
#include "ra_chase.h"

#ifndef RA_STEPS
#define RA_STEPS 40
#endif
// Independent adds between the chase load and the probe load, more than the ROB holds, so
// that the probe issues in the period and not before it
#ifndef OVL_FILL
#define OVL_FILL 160
#endif
#define OVL_STRIDE 320

  .data
  RA_CHASE_REGION
  .align 6
ra_ovl_lines:
  .zero RA_STEPS * OVL_STRIDE

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  la s3, ra_ovl_lines
  li s2, RA_STEPS
  li s4, 3
  li s5, 0
  li s6, 0x7fffffffffffffff
  li s7, 0
  li t4, 0
  li s10, 0
  // Touch the first chase and probe lines, so that the first pass misses only in the L1I
  // and later passes find the loop's code in it
  ld t0, 0(s1)
  ld t0, 0(s3)
#ifdef RA_IRQ
  // External interrupts, enabled again once the input has fallen
  li t0, 0x800
  csrs mie, t0
  csrsi mstatus, 8
#endif

1:
  // The chase load and three 64-bit divides wait for the last probe's value (zero). The
  // divides then keep the chase load from the head for about 105 cycles after its miss,
  // so that the next probe is prefetched early in the period, and its line is still
  // missing when the probe reaches the head after the exit.
  add t2, s6, t4
  divu t2, t2, s4
  divu t2, t2, s4
  divu t2, t2, s4
  add s7, s7, t2
  add s1, s1, t4
  ld s1, 0(s1)
  .rept OVL_FILL / 4
  addi a3, zero, 1
  addi a4, zero, 2
  addi a5, zero, 3
  addi a6, zero, 4
  .endr
  // The probe line: a prefetch in the period, then a head load that joins it after the exit
  // The next probe address adds the value (zero), so that a period reaches one probe only
  ld t4, 0(s3)
  add s5, s5, t4
  add s3, s3, t4
  addi s3, s3, OVL_STRIDE
  addi s2, s2, -1
#ifdef RA_IRQ
  csrr t0, mip
  li t1, 0x800
  and t0, t0, t1
  xor t1, t1, t0
  csrs mie, t1
#endif
  bnez s2, 1b

#ifdef RA_IRQ
  // Some interrupts must have been taken
  li TESTNUM, 3
  beqz s10, jc_fail
#endif

  // The probe lines hold zeros, so the sum stays zero
  li TESTNUM, 2
  bnez s5, jc_fail
  PASS

  RA_TRAP_HANDLER
