// Machine interrupts arriving under FP work
#include "jc_test.h"

#define ITERATIONS 160
#define MIE_MACHINE 0x888

  .data
  .align 6
irq_save:
  .dword 0, 0
constants:
  .dword 0x4008000000000000, 0x3ff0000000000000, 0x3fb999999999999a, 0x40c3880000000000

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, irq_handler
  csrw mtvec, t0
  fmv.d.x f31, zero
  la t0, constants
  fld f30, 8(t0)

  // The same FP work with interrupts and without gives the same results and flags
  li TESTNUM, 1
  csrsi mstatus, 8
  call work
  mv s9, a0
  mv s10, a1
  csrci mstatus, 8
  li t0, MIE_MACHINE
  csrc mie, t0
  call work
  FAIL_IF_NE(a0, s9)
  FAIL_IF_NE(a1, s10)

  // The handler's own FP count survived, and was exact
  li TESTNUM, 2
  fsflags zero
  fcvt.l.d t0, f31, rtz
  frflags t1
  CHECK(t1, 0)
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  // Divides, square roots and FMAs under every rounding mode, reading the flags as they go
work:
  fsflags zero
  fsrmi 0
  la t0, constants
  fld f3, 0(t0)
  fld f6, 16(t0)
  fld f7, 24(t0)
  fmv.d.x f10, zero
  fmv.w.x f11, zero
  li s1, ITERATIONS
  li s2, 0
1:
  li t0, MIE_MACHINE
  andi t1, s1, 7
  bnez t1, 2f
  csrs mie, t0
2:
  li t1, 5
  remu t1, s1, t1
  fsrm t1
  fcvt.d.w f1, s1
  fdiv.d f2, f1, f3
  fsqrt.d f4, f1
  fmadd.d f10, f2, f4, f10
  fdiv.s f5, f6, f1
  fcvt.s.d f8, f2
  fnmsub.s f11, f8, f5, f11
  fdiv.d f9, f7, f1
  fsqrt.d f9, f9
  fsub.d f10, f10, f9
  frflags t2
  add s2, s2, t2
  fsflags zero
  fcvt.w.d t2, f10
  add s2, s2, t2
  addi s1, s1, -1
  bnez s1, 1b
  fsrmi 0
  fmv.x.d a0, f10
  fmv.x.w t0, f11
  xor a0, a0, t0
  mv a1, s2
  ret

  // Count the interrupt in an FP register, exactly, and disable it until the work enables it again
  .align 2
irq_handler:
  csrw mscratch, t0
  la t0, irq_save
  sd t1, 0(t0)
  sd t2, 8(t0)
  csrr t1, mcause
  bgez t1, 1f
  andi t1, t1, 63
  li t2, 1
  sll t2, t2, t1
  csrc mie, t2
  fadd.d f31, f31, f30, rne
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrr t0, mscratch
  mret
1:
  li TESTNUM, 99
  j jc_fail
