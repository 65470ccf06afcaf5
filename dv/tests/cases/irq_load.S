// Machine interrupts arriving under load
#include "jc_test.h"

#define ITERATIONS 300
#define MIE_MACHINE 0x888
#define DEV_STATUS 0x0200bff8

// Step a xorshift generator
#define XORSHIFT(r, t) \
  slli t, r, 13;       \
  xor r, r, t;         \
  srli t, r, 7;        \
  xor r, r, t;         \
  slli t, r, 17;       \
  xor r, r, t

  .data
  .align 6
irq_save:
  .dword 0, 0
irq_counts:
  .space 8 * 16
  .align 6
atomic_counter:
  .dword 0
  .align 6
lr_counter:
  .dword 0
  .align 6
buffer:
  .space 64 * 64

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, irq_handler
  csrw mtvec, t0

  // Compare work with and without interrupts
  li TESTNUM, 1
  csrsi mstatus, 8
  call work
  mv s9, a0
  csrci mstatus, 8
  li t0, MIE_MACHINE
  csrc mie, t0
  call work
  FAIL_IF_NE(a0, s9)

  // Count every atomic once
  li TESTNUM, 2
  la t0, atomic_counter
  ld t1, 0(t0)
  CHECK(t1, 2 * ITERATIONS)
  la t0, lr_counter
  ld t1, 0(t0)
  CHECK(t1, 2 * ITERATIONS)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  // Return a checksum in a0
work:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, 0x9e3779b97f4a7c15
  li s1, ITERATIONS
  li s2, 0
  la s3, buffer
  la s4, atomic_counter
  la s5, lr_counter
  li s6, DEV_STATUS
  li s7, 0

  // Clear the buffer
  li t0, 64 * 64
  add t0, t0, s3
  mv t1, s3
5:
  sd zero, 0(t1)
  addi t1, t1, 64
  bne t1, t0, 5b

1:
  XORSHIFT(s0, t0)

  // Store one line, load another
  andi t1, s1, 63
  slli t1, t1, 6
  add t1, t1, s3
  sd s0, 0(t1)
  li t2, 7
  mul t2, t2, s1
  andi t2, t2, 63
  slli t2, t2, 6
  add t2, t2, s3
  ld t3, 0(t2)
  add s2, s2, t3

  // Divide and multiply
  ori t4, s1, 1
  divu t5, s0, t4
  remu t6, s0, t4
  mul t5, t5, t4
  add t5, t5, t6
  xor s2, s2, t5
  slli t0, s2, 1
  srli t1, s2, 63
  or s2, t0, t1

  // Add atomically
  li t0, 1
  amoadd.d zero, t0, 0(s4)
2:
  lr.d t1, 0(s5)
  addi t1, t1, 1
  sc.d t2, t1, 0(s5)
  bnez t2, 2b

  // Call and branch
  mv a0, s0
  call mix
  add s2, s2, a0

  // Load a device register
  andi t0, s1, 15
  bnez t0, 3f
  ld t1, 0(s6)
  li t1, 0
3:

  // Enable the sources again
  andi t0, s1, 7
  bnez t0, 4f
  li t0, MIE_MACHINE
  csrs mie, t0
  andi t0, s1, 31
  bnez t0, 4f
  csrr t1, mstatus
  andi t1, t1, 8
  beqz t1, 4f
  // Wait with MIE clear
  // The handler may have masked every source, so WFI must follow a fresh mie write.
  csrci mstatus, 8
  li t0, MIE_MACHINE
  csrs mie, t0
  wfi
  csrsi mstatus, 8
4:
  addi s1, s1, -1
  bnez s1, 1b

  mv a0, s2
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  // Mix a0 by its low bits
mix:
  andi t0, a0, 3
  beqz t0, 1f
  srli a0, a0, 3
  ret
1:
  slli a0, a0, 5
  xori a0, a0, 0x55
  ret

  // Count and mask the interrupt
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
  slli t1, t1, 3
  add t1, t1, t0
  ld t2, 16(t1)
  addi t2, t2, 1
  sd t2, 16(t1)
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrr t0, mscratch
  mret
1:
  li TESTNUM, 99
  j jc_fail
