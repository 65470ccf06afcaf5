// Machine-mode exceptions under load
#include "jc_test.h"

// Handler registers
#define TRAP_COUNT s4
#define WATCH s5
#define WATCH_SEEN TRAP_STATUS

// Check cause and epc
#define EXPECT_TRAP(label, cause) \
  CHECK(TRAP_CAUSE, cause);       \
  la t5, label;                   \
  FAIL_IF_NE(TRAP_EPC, t5)

  .data
  .align 6
words:
  .dword 0x1111111111111111, 0x2222222222222222, 0x3333333333333333, 0x4444444444444444
  .align 6
cold:
  .dword 1, 2, 3, 4, 5, 6, 7, 8
  .align 6
cold2:
  .dword 9, 10, 11, 12, 13, 14, 15, 16
  .align 6
cold3:
  .space 64 * 16

  .text
  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  li TRAP_COUNT, 0
  la WATCH, words
  la s0, cold
  la s1, cold3

  // Trap behind a miss and a divide
  li TESTNUM, 1
  ld a0, 0(s0)
  li a1, 1000
  divu a2, a1, a0
  CLEAR_TRAP
10:
  ecall
  EXPECT_TRAP(10b, 11)
  CHECK(TRAP_TVAL, 0)
  CHECK(a0, 1)
  CHECK(a2, 1000)
  CHECK(TRAP_COUNT, 1)

  // Order stores around a trap
  li TESTNUM, 2
  li a1, 0xaaaa
  li a2, 0xbbbb
  sd a1, 0(WATCH)
11:
  .word 0x0000000b
  sd a2, 0(WATCH)
  EXPECT_TRAP(11b, 2)
  CHECK(TRAP_TVAL, 0x0000000b)
  FAIL_IF_NE(WATCH_SEEN, a1)
  ld a3, 0(WATCH)
  FAIL_IF_NE(a3, a2)
  sd a1, 8(WATCH)
12:
  ebreak
  sd a2, 8(WATCH)
  EXPECT_TRAP(12b, 3)
  FAIL_IF_NE(TRAP_TVAL, t5)

  // Misalign through a missing load
  li TESTNUM, 3
  ld t0, 8(s1)
  addi t1, t0, 1
  add t1, t1, s1
13:
  ld a0, 0(t1)
  addi t2, s1, 1
  EXPECT_TRAP(13b, 4)
  FAIL_IF_NE(TRAP_TVAL, t2)
  ld t0, 72(s1)
  addi t1, t0, 2
  add t1, t1, s1
14:
  sw a0, 0(t1)
  addi t2, s1, 2
  CHECK(TRAP_CAUSE, 6)
  FAIL_IF_NE(TRAP_TVAL, t2)
  addi t1, s1, 3
15:
  lh a0, 0(t1)
  CHECK(TRAP_CAUSE, 4)
16:
  sh a0, 5(s1)
  CHECK(TRAP_CAUSE, 6)
  addi t1, s1, 4
17:
  ld a0, 0(t1)
  CHECK(TRAP_CAUSE, 4)
  CHECK(TRAP_COUNT, 8)

  // Hide traps on a wrong path
  li TESTNUM, 4
  li s2, 48
  li s3, 1
  li a5, 0
20:
  divu t0, s2, s3
  divu t0, t0, s3
  andi t0, t0, 3
  bnez t0, 21f
  addi a5, a5, 1
  j 22f
21:
  ecall
  .hword 0x0000
  ld a0, 1(s1)
  ebreak
22:
  addi s2, s2, -1
  bnez s2, 20b
  CHECK(a5, 12)
  // Count four traps per taken pass
  li t0, 8 + 36 * 4
  FAIL_IF_NE(TRAP_COUNT, t0)

  // Trap back to back
  li TESTNUM, 5
  ecall
  ebreak
  .word 0x0000700b
  c.ebreak
  csrw mhartid, zero
  csrr a0, 0x7c0
  li t0, 8 + 36 * 4 + 6
  FAIL_IF_NE(TRAP_COUNT, t0)

  // Trap under many misses
  li TESTNUM, 6
  li a6, 0
  ld t0, 0(s1)
  ld t1, 64(s1)
  ld t2, 128(s1)
  ld t3, 192(s1)
  la a7, cold2
  ld a4, 0(a7)
30:
  .word 0x0000707b
  add a6, t0, t1
  add a6, a6, t2
  add a6, a6, t3
  add a6, a6, a4
  CHECK(a6, 9)
  EXPECT_TRAP(30b, 2)
  CHECK(TRAP_TVAL, 0x0000707b)

  // Misalign every width
  li TESTNUM, 7
  li a7, 0
  .irp off, 1, 2, 3, 4, 5, 6, 7
  ld a0, \off(s1)
  sd a0, \off(s1)
  add a7, a7, TRAP_CAUSE
  .endr
  .irp off, 1, 2, 3, 5, 6, 7
  lw a0, \off(s1)
  lwu a0, \off(s1)
  sw a0, \off(s1)
  add a7, a7, TRAP_CAUSE
  .endr
  .irp off, 1, 3, 5, 7
  lh a0, \off(s1)
  lhu a0, \off(s1)
  sh a0, \off(s1)
  add a7, a7, TRAP_CAUSE
  .endr
  // Sum 17 store causes
  CHECK(a7, 102)

  PASS

  // Record, count and step over
  .align 2
handler:
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  ld WATCH_SEEN, 0(WATCH)
  addi TRAP_COUNT, TRAP_COUNT, 1
  lhu t5, 0(TRAP_EPC)
  andi t5, t5, 3
  li t4, 3
  addi t6, TRAP_EPC, 2
  bne t5, t4, 1f
  addi t6, TRAP_EPC, 4
1:
  csrw mepc, t6
  mret
