// RV64M multiply and divide
#include "jc_test.h"

  .text
  .globl main
main:
  // mul and the high halves with every sign combination
  TEST_RR(1, mul, 0x0000000000000006, 2, 3)
  TEST_RR(2, mul, 0xfffffffffffffffa, -2, 3)
  TEST_RR(3, mul, 0x0000000000000001, -1, -1)
  TEST_RR(4, mul, 0x8000000000000000, 0x8000000000000000, 0xffffffffffffffff)
  TEST_RR(5, mulh, 0xffffffffffffffff, -2, 3)
  TEST_RR(6, mulh, 0x0000000000000000, -1, -1)
  TEST_RR(7, mulh, 0x4000000000000000, 0x8000000000000000, 0x8000000000000000)
  TEST_RR(8, mulh, 0xc000000000000000, 0x8000000000000000, 0x7fffffffffffffff)
  TEST_RR(9, mulhu, 0xfffffffffffffffe, -1, -1)
  TEST_RR(10, mulhu, 0x4000000000000000, 0x8000000000000000, 0x8000000000000000)
  TEST_RR(11, mulhu, 0x0000000000000000, 5, 7)
  TEST_RR(12, mulhsu, 0xffffffffffffffff, -1, -1)
  TEST_RR(13, mulhsu, 0xffffffffffffffff, -2, 3)
  TEST_RR(14, mulhsu, 0x0000000000000002, 3, 0xffffffffffffffff)
  TEST_RR(15, mulhsu, 0xc000000000000000, 0x8000000000000000, 0x8000000000000000)
  TEST_RR(16, mulhsu, 0x0000000000000000, 0, -1)

  // mulw sign-extends the low 32 bits
  TEST_RR(20, mulw, 0xffffffff80000000, 0x10000, 0x8000)
  TEST_RR(21, mulw, 0x0000000000000001, 0xffffffffffffffff, 0xffffffffffffffff)
  TEST_RR(22, mulw, 0x0000000000000000, 0x100000000, 5)

  // Division rounds toward zero
  TEST_RR(30, div, 0xfffffffffffffffe, -7, 3)
  TEST_RR(31, rem, 0xffffffffffffffff, -7, 3)
  TEST_RR(32, div, 0xfffffffffffffffe, 7, -3)
  TEST_RR(33, rem, 0x0000000000000001, 7, -3)
  TEST_RR(34, divu, 0x5555555555555553, -7, 3)
  TEST_RR(35, remu, 0x0000000000000000, -7, 3)
  TEST_RR(36, remu, 0x0000000000000002, -6, 4)

  // Division by zero and overflow
  TEST_RR(40, div, 0xffffffffffffffff, 123, 0)
  TEST_RR(41, divu, 0xffffffffffffffff, 123, 0)
  TEST_RR(42, rem, 0x000000000000007b, 123, 0)
  TEST_RR(43, remu, 0xfffffffffffffff9, -7, 0)
  TEST_RR(44, div, 0x8000000000000000, 0x8000000000000000, -1)
  TEST_RR(45, rem, 0x0000000000000000, 0x8000000000000000, -1)

  // Word forms
  TEST_RR(50, divw, 0xfffffffffffffffe, 0xfffffffffffffff9, 3)
  TEST_RR(51, divw, 0xfffffffffffffffe, 0x00000000fffffff9, 3)
  TEST_RR(52, divuw, 0x0000000055555553, 0x00000000fffffff9, 3)
  TEST_RR(53, remw, 0xffffffffffffffff, 0x12345678fffffff9, 3)
  TEST_RR(54, remuw, 0x0000000000000002, 0xfffffffa, 4)
  TEST_RR(55, divw, 0xffffffffffffffff, 5, 0x100000000)
  TEST_RR(56, divuw, 0xffffffffffffffff, 5, 0)
  TEST_RR(57, remw, 0x0000000000000005, 5, 0)
  TEST_RR(58, remuw, 0xffffffff80000000, 0x80000000, 0)
  TEST_RR(59, divw, 0xffffffff80000000, 0x80000000, -1)
  TEST_RR(60, remw, 0x0000000000000000, 0x80000000, -1)
  TEST_RR(61, divuw, 0x0000000000000000, 0x80000000, -1)
  TEST_RR(62, remuw, 0xffffffff80000000, 0x80000000, -1)

  // Dependent chain through the multiplier
  li TESTNUM, 70
  li a0, 1
  li a1, 3
  li a2, 40
1:
  mul a0, a0, a1
  addi a2, a2, -1
  bnez a2, 1b
  // 3 to the 40th fits in 64 bits
  CHECK(a0, 0xa8b8b452291fe821)

  PASS
