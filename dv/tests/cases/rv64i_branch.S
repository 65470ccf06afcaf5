// RV64I branches and jumps
#include "jc_test.h"

// Fail when the branch goes the wrong way
#define TEST_BR(n, op, taken, a, b) \
  li TESTNUM, n;                     \
  li a0, a;                          \
  li a1, b;                          \
  li a2, 0;                          \
  op a0, a1, 9997f;                  \
  li a2, 1;                          \
9997:                                \
  CHECK(a2, 1 - taken)

  .text
  .globl main
main:
  TEST_BR(1, beq, 1, 5, 5)
  TEST_BR(2, beq, 0, 5, 6)
  TEST_BR(3, bne, 1, 0, 0x8000000000000000)
  TEST_BR(4, bne, 0, -1, -1)
  TEST_BR(5, blt, 1, 0x8000000000000000, 0x7fffffffffffffff)
  TEST_BR(6, blt, 0, 0x7fffffffffffffff, 0x8000000000000000)
  TEST_BR(7, blt, 0, 3, 3)
  TEST_BR(8, bge, 1, 3, 3)
  TEST_BR(9, bge, 1, 0, -1)
  TEST_BR(10, bge, 0, -1, 0)
  TEST_BR(11, bltu, 0, 0x8000000000000000, 0x7fffffffffffffff)
  TEST_BR(12, bltu, 1, 0x7fffffffffffffff, 0x8000000000000000)
  TEST_BR(13, bltu, 0, -1, -1)
  TEST_BR(14, bgeu, 1, -1, 0)
  TEST_BR(15, bgeu, 0, 0, -1)
  TEST_BR(16, bgeu, 1, 7, 7)

  // Backward branch loop
  li TESTNUM, 20
  li a0, 10
  li a1, 0
1:
  addi a1, a1, 3
  addi a0, a0, -1
  bnez a0, 1b
  CHECK(a1, 30)

  // jal link value and target
  li TESTNUM, 21
  jal a3, 2f
3:
  j jc_fail
2:
  la a4, 3b
  FAIL_IF_NE(a3, a4)

  // jalr clears bit 0 of the target and links pc + 4
  li TESTNUM, 22
  la a0, 4f
  addi a0, a0, 1
  jalr a5, 0(a0)
5:
  j jc_fail
  .align 2
4:
  la a4, 5b
  FAIL_IF_NE(a5, a4)

  // jalr with an offset and rd equal to rs1
  li TESTNUM, 23
  la a0, 6f
  addi a0, a0, -8
  jalr a0, 8(a0)
7:
  j jc_fail
6:
  la a4, 7b
  FAIL_IF_NE(a0, a4)

  // Call and return through x1
  li TESTNUM, 24
  li a0, 0
  call 8f
  CHECK(a0, 42)
  PASS
8:
  li a0, 42
  ret
