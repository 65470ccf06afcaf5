// RV64A atomics
#include "jc_test.h"

// Run an AMO on a fresh word or double word and check rd and memory
#define TEST_AMO(n, op, load, init, source, expect_rd, expect_mem) \
  li TESTNUM, n;                                                   \
  li a1, init;                                                     \
  sd a1, 0(s0);                                                    \
  li a2, source;                                                   \
  op a0, a2, (s0);                                                 \
  CHECK(a0, expect_rd);                                            \
  load a3, 0(s0);                                                  \
  CHECK(a3, expect_mem)

  .data
  .align 6
amo_data:
  .dword 0, 0, 0, 0, 0, 0, 0, 0

  .text
  .globl main
main:
  la s0, amo_data

  // Double-word AMOs
  TEST_AMO(1, amoswap.d, ld, 0x1122334455667788, -1, 0x1122334455667788, -1)
  TEST_AMO(2, amoadd.d, ld, 0x7fffffffffffffff, 1, 0x7fffffffffffffff, 0x8000000000000000)
  TEST_AMO(3, amoxor.d, ld, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0xff00ff00ff00ff00, 0xf0f0f0f0f0f0f0f0)
  TEST_AMO(4, amoand.d, ld, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0xff00ff00ff00ff00, 0x0f000f000f000f00)
  TEST_AMO(5, amoor.d, ld, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0xff00ff00ff00ff00, 0xfff0fff0fff0fff0)
  TEST_AMO(6, amomin.d, ld, 0x8000000000000000, 1, 0x8000000000000000, 0x8000000000000000)
  TEST_AMO(7, amomax.d, ld, 0x8000000000000000, 1, 0x8000000000000000, 1)
  TEST_AMO(8, amominu.d, ld, 0x8000000000000000, 1, 0x8000000000000000, 1)
  TEST_AMO(9, amomaxu.d, ld, 0x8000000000000000, 1, 0x8000000000000000, 0x8000000000000000)
  TEST_AMO(10, amomin.d, ld, -5, -3, -5, -5)
  TEST_AMO(11, amomaxu.d, ld, -5, -3, -5, -3)

  // Word AMOs sign-extend rd, compare 32-bit values and keep the upper word
  TEST_AMO(20, amoswap.w, ld, 0xaaaaaaaa12345678, 0x55555555ffffffff, 0x0000000012345678, 0xaaaaaaaaffffffff)
  TEST_AMO(21, amoadd.w, ld, 0xaaaaaaaa7fffffff, 1, 0x000000007fffffff, 0xaaaaaaaa80000000)
  TEST_AMO(22, amoadd.w, lw, 0xaaaaaaaaffffffff, 1, 0xffffffffffffffff, 0)
  TEST_AMO(23, amoxor.w, lw, 0x00000000f0f0f0f0, 0xffffffff0f0f0f0f, 0xfffffffff0f0f0f0, 0xffffffffffffffff)
  TEST_AMO(24, amoand.w, lwu, 0x00000000f0f0f0f0, 0x00000000ff00ff00, 0xfffffffff0f0f0f0, 0x00000000f000f000)
  TEST_AMO(25, amoor.w, lwu, 0x0000000000f0f0f0, 0x000000000f000000, 0x0000000000f0f0f0, 0x000000000ff0f0f0)
  TEST_AMO(26, amomin.w, lw, 0x00000000ffffffff, 1, 0xffffffffffffffff, 0xffffffffffffffff)
  TEST_AMO(27, amominu.w, lw, 0x00000000ffffffff, 1, 0xffffffffffffffff, 1)
  TEST_AMO(28, amomax.w, lw, 0x0000000080000000, 0x7fffffff, 0xffffffff80000000, 0x7fffffff)
  TEST_AMO(29, amomaxu.w, lw, 0x0000000080000000, 0x7fffffff, 0xffffffff80000000, 0xffffffff80000000)
  TEST_AMO(30, amomin.w, lw, 5, 0x00000001fffffffe, 5, 0xfffffffffffffffe)
  TEST_AMO(31, amomaxu.w, lw, 5, 0xffffffff00000001, 5, 5)

  // Ordering bits do not change results
  TEST_AMO(32, amoadd.w.aqrl, lw, 40, 2, 40, 42)
  TEST_AMO(33, amoor.d.aq, ld, 1, 2, 1, 3)
  TEST_AMO(34, amoswap.d.rl, ld, 1, 2, 1, 2)

  // An AMO with rd x0 still writes memory
  li TESTNUM, 35
  li a1, 100
  sd a1, 0(s0)
  li a2, 23
  amoadd.d x0, a2, (s0)
  ld a3, 0(s0)
  CHECK(a3, 123)

  // LR then SC succeeds and writes 0 to rd
  li TESTNUM, 40
  li a1, 0x0123456789abcdef
  sd a1, 8(s0)
  addi s1, s0, 8
  lr.d a0, (s1)
  CHECK(a0, 0x0123456789abcdef)
  li a2, 77
  sc.d a3, a2, (s1)
  CHECK(a3, 0)
  ld a4, 8(s0)
  CHECK(a4, 77)

  // A second SC has no reservation, fails and leaves memory alone
  li TESTNUM, 41
  li a2, 88
  sc.d a3, a2, (s1)
  FAIL_IF_EQ(a3, zero)
  ld a4, 8(s0)
  CHECK(a4, 77)

  // LR.W sign-extends and SC.W writes one word
  li TESTNUM, 42
  li a1, 0x1111111180000000
  sd a1, 16(s0)
  addi s1, s0, 16
  lr.w a0, (s1)
  CHECK(a0, 0xffffffff80000000)
  li a2, 0x22222222
  sc.w a3, a2, (s1)
  CHECK(a3, 0)
  ld a4, 16(s0)
  CHECK(a4, 0x1111111122222222)

  // SC.W without a reservation fails
  li TESTNUM, 43
  sc.w a3, a2, (s1)
  FAIL_IF_EQ(a3, zero)

  // Atomic increment loop
  li TESTNUM, 44
  sd x0, 24(s0)
  addi s1, s0, 24
  li a5, 10
1:
  lr.d a0, (s1)
  addi a0, a0, 3
  sc.d a3, a0, (s1)
  bnez a3, 1b
  addi a5, a5, -1
  bnez a5, 1b
  ld a4, 24(s0)
  CHECK(a4, 30)

  PASS
