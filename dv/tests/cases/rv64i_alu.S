// RV64I arithmetic, logic and shifts
#include "jc_test.h"

  .text
  .globl main
main:
  // add, sub, wrap-around
  TEST_RR(1, add, 0x0000000000000003, 1, 2)
  TEST_RR(2, add, 0x8000000000000000, 0x7fffffffffffffff, 1)
  TEST_RR(3, add, 0x0000000000000000, -1, 1)
  TEST_RR(4, sub, 0xffffffffffffffff, 0, 1)
  TEST_RR(5, sub, 0x7fffffffffffffff, 0x8000000000000000, 1)
  TEST_RI(6, addi, 0xfffffffffffff800, 0, -2048)
  TEST_RI(7, addi, 0x00000000000007ff, 0, 2047)
  TEST_RI(8, addi, 0x0000000080000000, 0x7fffffff, 1)

  // logic with sign-extended immediates
  TEST_RR(10, and, 0x00000000f000f000, 0xff00ff00f0f0f0f0, 0x00ff00fff000f000)
  TEST_RR(11, or, 0xffffffffff00ff00, 0xff00ff00ff00ff00, 0x00ff00ff00000000)
  TEST_RR(12, xor, 0x0ff00ff00ff00ff0, 0xf0f0f0f0f0f0f0f0, 0xff00ff00ff00ff00)
  TEST_RI(13, andi, 0xff00ff00ff00ff00, 0xff00ff00ff00ff0f, -16)
  TEST_RI(14, ori, 0xfffffffffffff80f, 0x000000000000000f, -2048)
  TEST_RI(15, xori, 0xffffffffffffff0f, 0x00000000000000f0, -1)

  // set-less-than, signed and unsigned
  TEST_RR(20, slt, 1, 0x8000000000000000, 0)
  TEST_RR(21, slt, 0, 0, 0x8000000000000000)
  TEST_RR(22, sltu, 0, 0x8000000000000000, 0)
  TEST_RR(23, sltu, 1, 0, 0x8000000000000000)
  TEST_RR(24, slt, 0, 5, 5)
  TEST_RI(25, slti, 1, -1, 0)
  TEST_RI(26, sltiu, 1, 0, -1)
  TEST_RI(27, sltiu, 0, -1, -1)
  TEST_RI(28, slti, 0, 0x7fffffffffffffff, -2048)

  // 64-bit shifts by 0, 31 and 63
  TEST_RR(30, sll, 0x8000000000000001, 0x8000000000000001, 0)
  TEST_RR(31, sll, 0x0000000080000000, 1, 31)
  TEST_RR(32, sll, 0x8000000000000000, 1, 63)
  TEST_RR(33, sll, 0x8000000000000000, 1, 127)
  TEST_RR(34, srl, 0x8000000000000000, 0x8000000000000000, 0)
  TEST_RR(35, srl, 0x0000000100000000, 0x8000000000000000, 31)
  TEST_RR(36, srl, 0x0000000000000001, 0x8000000000000000, 63)
  TEST_RR(37, sra, 0xffffffff00000000, 0x8000000000000000, 31)
  TEST_RR(38, sra, 0xffffffffffffffff, 0x8000000000000000, 63)
  TEST_RR(39, sra, 0x3fffffffffffffff, 0x7fffffffffffffff, 1)
  TEST_RI(40, slli, 0x8000000000000000, 1, 63)
  TEST_RI(41, slli, 0x0000000080000000, 1, 31)
  TEST_RI(42, slli, 0x0000000000000007, 7, 0)
  TEST_RI(43, srli, 0x0000000000000001, 0x8000000000000000, 63)
  TEST_RI(44, srli, 0x00000001fffffffe, 0xffffffff00000000, 31)
  TEST_RI(45, srai, 0xffffffffffffffff, 0x8000000000000000, 63)
  TEST_RI(46, srai, 0xffffffff00000000, 0x8000000000000000, 31)
  TEST_RI(47, srai, 0x8000000000000000, 0x8000000000000000, 0)

  // Word forms sign-extend bit 31
  TEST_RR(50, addw, 0xffffffff80000000, 0x7fffffff, 1)
  TEST_RR(51, addw, 0x0000000000000000, 0xffffffff, 1)
  TEST_RR(52, subw, 0x000000007fffffff, 0x80000000, 1)
  TEST_RR(53, subw, 0xffffffffffffffff, 0x1234567800000000, 1)
  TEST_RI(54, addiw, 0xffffffff80000000, 0x7fffffff, 1)
  TEST_RI(55, addiw, 0x0000000000000001, 0xffffffff00000001, 0)
  TEST_RR(56, sllw, 0xffffffff80000000, 1, 31)
  TEST_RR(57, sllw, 0x0000000000000001, 1, 32)
  TEST_RR(58, sllw, 0xffffffff80000000, 0xffffffffffffffff, 63)
  TEST_RR(59, srlw, 0x0000000000000001, 0x80000000, 31)
  TEST_RR(60, srlw, 0xffffffff80000000, 0x80000000, 0)
  TEST_RR(61, srlw, 0x0000000000000001, 0xffffffff80000000, 63)
  TEST_RR(62, sraw, 0xffffffffffffffff, 0x80000000, 31)
  TEST_RR(63, sraw, 0xffffffffc0000000, 0x80000000, 1)
  TEST_RR(64, sraw, 0x0000000000000000, 0xffffffff7fffffff, 31)
  TEST_RR(65, sraw, 0xffffffff80000000, 0x0000000080000000, 32)
  TEST_RI(66, slliw, 0xffffffff80000000, 1, 31)
  TEST_RI(67, slliw, 0x0000000012345678, 0xabcdef0012345678, 0)
  TEST_RI(68, srliw, 0x0000000000000001, 0x80000000, 31)
  TEST_RI(69, srliw, 0xffffffff80000000, 0x80000000, 0)
  TEST_RI(70, sraiw, 0xffffffffffffffff, 0x80000000, 31)
  TEST_RI(71, sraiw, 0x0000000000000000, 0xffffffff7fffffff, 31)
  TEST_RI(72, sraiw, 0xfffffffff8000000, 0x80000000, 4)

  // lui and auipc
  li TESTNUM, 80
  lui a2, 0x80000
  CHECK(a2, 0xffffffff80000000)
  li TESTNUM, 81
  lui a2, 0x7ffff
  CHECK(a2, 0x000000007ffff000)
  li TESTNUM, 82
1:
  auipc a2, 0
  la a3, 1b
  FAIL_IF_NE(a2, a3)
  li TESTNUM, 83
2:
  auipc a2, 0xfffff
  la a3, 2b
  sub a2, a2, a3
  CHECK(a2, 0xfffffffffffff000)

  // x0 ignores writes
  li TESTNUM, 90
  li a0, 5
  add x0, a0, a0
  addi x0, x0, 7
  lui x0, 0x12345
  CHECK(x0, 0)

  PASS
