// L1D tag errors on a dirty and a clean line
#include "jc_mailbox.h"

// TAG_SINGLE, TAG_DOUBLE_DIRTY or TAG_DOUBLE_CLEAN picks the case
#define VALUE_OLD 0x5555aaaa5555aaaa
#define VALUE_NEW 0x1234567887654321

  .text
  .globl main
main:
  la s0, lines
  li s1, VALUE_OLD

#ifdef TAG_SINGLE
  // A store miss installs the line dirty with one tag bit flipped, and the load corrects it. No
  // access before this installs the line.
  li TESTNUM, 1
  INJ_ARM(INJ_ARM_BIT | INJ_TARGET(ARRAY_L1D_TAG) | INJ_BIT0(13))
  INJ_EXPECT(EVT_CORRECTED, ARRAY_L1D_TAG, s0)
  li s2, VALUE_NEW
  sd s2, 8(s0)
  WAIT_DRAIN
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s1)
  ld a0, 8(s0)
  FAIL_IF_NE(a0, s2)
#endif

#ifdef TAG_DOUBLE_DIRTY
  // The store writes word 0 with the value memory holds and word 1 with a new one, so only
  // word 1 is lost when the dirty line goes with its tag. The load of word 2 reads the array.
  li TESTNUM, 2
  INJ_ARM(INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_TAG) | INJ_BIT0(3) | INJ_BIT1(20))
  INJ_EXPECT(EVT_TAG_LOSS, ARRAY_L1D_TAG, s0)
  sd s1, 0(s0)
  li s2, VALUE_NEW
  sd s2, 8(s0)
  WAIT_DRAIN
  ld a0, 16(s0)
  CHECK(a0, 0x7777cccc7777cccc)
#endif

#ifdef TAG_DOUBLE_CLEAN
  // A load installs the line clean with two tag bits flipped, and the next load refetches it
  li TESTNUM, 3
  addi s0, s0, 64
  INJ_ARM(INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_TAG) | INJ_BIT0(0) | INJ_BIT1(30))
  INJ_EXPECT(EVT_REFETCHED, ARRAY_L1D_TAG, s0)
  ld s1, 0(s0)
  WAIT_DRAIN
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s1)
  ld a0, 8(s0)
  CHECK(a0, 0x0badc0de0badc0de)
#endif

  PASS

  .data
  .align 6
lines:
  .dword VALUE_OLD, 0x6666bbbb6666bbbb, 0x7777cccc7777cccc, 0, 0, 0, 0, 0
  .dword 0x3333dddd3333dddd, 0x0badc0de0badc0de, 0, 0, 0, 0, 0, 0
