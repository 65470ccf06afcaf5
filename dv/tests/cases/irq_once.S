// Interrupts around I/O loads and atomics
#include "jc_test.h"

#define ITERATIONS 160
#define MIE_MACHINE 0x888
#define DEV_STATUS 0x0200bff8

  .data
  .align 3
irq_save:
  .dword 0, 0
irq_count:
  .dword 0
  .align 6
amo_word:
  .dword 0
  .align 6
lr_word:
  .dword 0

  .text
  .globl main
main:
  la t0, irq_handler
  csrw mtvec, t0
  li s0, DEV_STATUS
  la s1, amo_word
  la s2, lr_word
  li s3, ITERATIONS
  csrsi mstatus, 8

  // Open every source, then an I/O load, an AMO and an LR/SC increment
  li TESTNUM, 1
1:
  li t0, MIE_MACHINE
  csrs mie, t0
  ld a0, 0(s0)
  li a0, 0
  li t1, 1
  amoadd.d zero, t1, (s1)
2:
  lr.d t2, (s2)
  addi t2, t2, 1
  sc.d t3, t2, (s2)
  bnez t3, 2b
  lwu a1, 0(s0)
  li a1, 0
  addi s3, s3, -1
  bnez s3, 1b

  // Check that every atomic happened exactly once
  li TESTNUM, 2
  csrci mstatus, 8
  ld t0, 0(s1)
  CHECK(t0, ITERATIONS)
  ld t0, 0(s2)
  CHECK(t0, ITERATIONS)
  PASS

  // Count and mask the interrupt; any exception fails
  .align 2
irq_handler:
  csrw mscratch, t0
  la t0, irq_save
  sd t1, 0(t0)
  sd t2, 8(t0)
  csrr t1, mcause
  csrr t2, mip
  bgez t1, 1f
  andi t1, t1, 63
  li t2, 1
  sll t2, t2, t1
  csrc mie, t2
  ld t2, 16(t0)
  addi t2, t2, 1
  sd t2, 16(t0)
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrr t0, mscratch
  mret
1:
  li TESTNUM, 99
  j jc_fail
