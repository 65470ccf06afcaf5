// Uncorrectable words in dirty L1D lines: cause 24 at the consumer, err_irq on write-back
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define WAY_STRIDE 4096
#define WAYS_AND_MORE 12
// The last trap was cause 24 at label, with the address in reg
#define CHECK_POISON(label, reg) \
  CHECK(TRAP_CAUSE, CAUSE_POISON); \
  la t5, label;                  \
  FAIL_IF_NE(TRAP_EPC, t5);      \
  FAIL_IF_NE(TRAP_TVAL, reg)

#define POISON(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))

  .text
  .globl main
main:
  call jc_use_trap_handler
  la s0, lines

  // A store miss to word 1 installs the line dirty, with word 0 of the fill poisoned, and a
  // load of word 0, which no store can forward to, consumes it
  li TESTNUM, 1
  INJ_ARM(POISON(5, 40))
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s0)
  li s1, 0x1111222233334444
  sd s1, 8(s0)
  WAIT_DRAIN
  CLEAR_TRAP
load_1:
  ld a0, 0(s0)
  CHECK_POISON(load_1, s0)

  // A partial store keeps the poison, so an AMO of the word takes cause 24 and writes nothing
  li TESTNUM, 2
  sw s1, 0(s0)
  WAIT_DRAIN
  CLEAR_TRAP
amo_2:
  amoadd.d a0, s1, (s0)
  CHECK_POISON(amo_2, s0)

  // A full store clears it
  li TESTNUM, 3
  li s1, 0x5555666677778888
  sd s1, 0(s0)
  WAIT_DRAIN
  CLEAR_TRAP
  ld a0, 0(s0)
  CHECK(TRAP_CAUSE, -1)
  FAIL_IF_NE(a0, s1)

  // A poisoned line of another set leaves by eviction and raises err_irq, and its word 0 goes
  // to memory as read, with data bits 62 and 9 flipped. Nothing reads it again.
  li TESTNUM, 4
  addi s2, s0, 64
  INJ_ARM(POISON(62, 9))
  INJ_EXPECT(EVT_WB_POISON, ARRAY_L1D_DATA, s2)
  li s1, 0x0f0f0f0f0f0f0f0f
  sd s1, 0(s2)
  WAIT_DRAIN
  li t1, WAY_STRIDE
  mv t2, s2
  li t3, WAYS_AND_MORE
1:
  add t2, t2, t1
  ld t4, 0(t2)
  addi t3, t3, -1
  bnez t3, 1b

  // Wait for the write-back
  li t0, 2000
2:
  addi t0, t0, -1
  bnez t0, 2b
  PASS

  .data
  .align 12
lines:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .space WAY_STRIDE * (WAYS_AND_MORE + 1)
