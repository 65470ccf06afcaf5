// RV64I loads and stores
#include "jc_test.h"

  .data
  .align 4
buffer:
  .dword 0x8081828384858687
  .dword 0x7f6f5f4f3f2f1f0f
  .dword 0
  .dword 0

  .text
  .globl main
main:
  la s0, buffer

  // Sign and zero extension
  li TESTNUM, 1
  lb a0, 0(s0)
  CHECK(a0, 0xffffffffffffff87)
  li TESTNUM, 2
  lbu a0, 7(s0)
  CHECK(a0, 0x80)
  li TESTNUM, 3
  lh a0, 6(s0)
  CHECK(a0, 0xffffffffffff8081)
  li TESTNUM, 4
  lhu a0, 2(s0)
  CHECK(a0, 0x8485)
  li TESTNUM, 5
  lw a0, 4(s0)
  CHECK(a0, 0xffffffff80818283)
  li TESTNUM, 6
  lwu a0, 4(s0)
  CHECK(a0, 0x80818283)
  li TESTNUM, 7
  lw a0, 8(s0)
  CHECK(a0, 0x3f2f1f0f)
  li TESTNUM, 8
  ld a0, 8(s0)
  CHECK(a0, 0x7f6f5f4f3f2f1f0f)
  li TESTNUM, 9
  lb a0, 15(s0)
  CHECK(a0, 0x7f)

  // Negative offsets
  li TESTNUM, 10
  addi s1, s0, 16
  ld a0, -16(s1)
  CHECK(a0, 0x8081828384858687)
  li TESTNUM, 11
  lbu a0, -1(s1)
  CHECK(a0, 0x7f)

  // Partial stores merge into the word
  li TESTNUM, 20
  li a1, -1
  sd a1, 16(s0)
  li a1, 0x12
  sb a1, 16(s0)
  li a1, 0x3456
  sh a1, 18(s0)
  li a1, 0x789abcde
  sw a1, 20(s0)
  ld a0, 16(s0)
  CHECK(a0, 0x789abcde3456ff12)
  li TESTNUM, 21
  li a1, 0xaa
  sb a1, 23(s0)
  ld a0, 16(s0)
  CHECK(a0, 0xaa9abcde3456ff12)
  li TESTNUM, 22
  li a1, 0x1122334455667788
  sd a1, 24(s0)
  lhu a0, 30(s0)
  CHECK(a0, 0x1122)
  li TESTNUM, 23
  sh a1, -2(s1)
  lhu a0, 14(s0)
  CHECK(a0, 0x7788)

  // Store then load the same byte in a loop
  li TESTNUM, 30
  li a2, 0
  li a3, 64
1:
  sb a2, 24(s0)
  lbu a4, 24(s0)
  add a2, a2, a4
  addi a2, a2, 1
  addi a3, a3, -1
  bnez a3, 1b
  // a2 doubles plus one until its low byte saturates at 0xff, then grows by 0x100
  CHECK(a2, 0x38ff)

  PASS
