// A poisoned word loaded by a hart in runahead
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define POISON(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  call jc_use_trap_handler
  la s0, lines
  la s1, slow_line

  // A store miss to word 1 installs the line dirty, with word 0 of the fill poisoned
  li TESTNUM, 1
  INJ_ARM(POISON(11, 50))
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s0)
  li t1, 0x1111222233334444
  sd t1, 8(s0)
  WAIT_DRAIN

  // The load of the slow line blocks at the ROB head and the hart runs ahead. The load of the
  // poisoned word waits for a divide chain, so it executes in the period, where it must return
  // INV and raise nothing. After the exit the same load takes cause 24.
  li TESTNUM, 2
  li t2, 1000003
  li t3, 7
  CLEAR_TRAP
  .globl ra_block_load
ra_block_load:
  ld a0, 0(s1)
  div t4, t2, t3
  div t4, t4, t3
  div t4, t4, t3
  div t4, t4, t3
  andi t4, t4, 0
  add t5, s0, t4
  .globl ra_poison_load
ra_poison_load:
  ld a1, 0(t5)
  addi a2, a1, 1
  addi a3, a2, 1
  addi a4, a3, 1
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  la t6, ra_poison_load
  FAIL_IF_NE(TRAP_EPC, t6)
  FAIL_IF_NE(TRAP_TVAL, s0)
  CHECK(a0, 0x0102030405060708)

  // A full store clears the poison for the final memory check
  li TESTNUM, 3
  li t1, 0x5555666677778888
  sd t1, 0(s0)
  WAIT_DRAIN
  ld a0, 0(s0)
  FAIL_IF_NE(a0, t1)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  .data
  .align 6
lines:
  .dword 0xaaaabbbbccccdddd, 0, 0, 0, 0, 0, 0, 0

  .section .held, "aw", @progbits
  .align 6
slow_line:
  .dword 0x0102030405060708, 0, 0, 0, 0, 0, 0, 0
