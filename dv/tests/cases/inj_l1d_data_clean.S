// Uncorrectable word in a clean L1D line
#include "jc_mailbox.h"

  .text
  .globl main
main:
  la s0, lines

  // A load miss installs the line clean with word 0 of the fill flipped in two bits. The load of
  // word 0 finds the error, the line is fetched again and the load returns memory's value.
  li TESTNUM, 1
  INJ_ARM(INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(7) | INJ_BIT1(33))
  INJ_EXPECT(EVT_REFETCHED, ARRAY_L1D_DATA, s0)
  ld a0, 8(s0)
  CHECK(a0, 0x2222333344445555)
  li t0, 400
1:
  addi t0, t0, -1
  bnez t0, 1b
  ld a1, 0(s0)
  CHECK(a1, 0x0123456789abcdef)
  ld a2, 0(s0)
  CHECK(a2, 0x0123456789abcdef)
  PASS

  .data
  .align 6
lines:
  .dword 0x0123456789abcdef, 0x2222333344445555, 0, 0, 0, 0, 0, 0
