// FP loads, stores and moves
#include "jc_test.h"

// Fail unless f register reg holds the 64-bit value
#define CHECK_F(reg, value) \
  fmv.x.d t2, reg;          \
  CHECK(t2, value)

// A load or store at offset traps with cause and the address in mtval
#define TEST_MISALIGNED(n, cause, offset, ...) \
  li TESTNUM, n;                               \
  CLEAR_TRAP;                                  \
9990:                                          \
  __VA_ARGS__;                                 \
  CHECK(TRAP_CAUSE, cause);                    \
  la t5, 9990b;                                \
  FAIL_IF_NE(TRAP_EPC, t5);                    \
  addi t5, s0, offset;                         \
  FAIL_IF_NE(TRAP_TVAL, t5)

  .data
  .align 6
source:
  .dword 0x8899aabbccddeeff, 0x0011223344556677, 0x7ff4000000000001, 0xffffffff7f800001
target:
  .dword 0, 0, 0, 0
  .align 9
frame:
  .space 1024

  .text
  .globl main
main:
  call jc_use_trap_handler
  la s0, source
  la s1, target
  .option push
  .option norvc

  // Word loads NaN-box, doubleword loads keep every bit
  li TESTNUM, 1
  flw f1, 0(s0)
  CHECK_F(f1, 0xffffffffccddeeff)
  flw f2, 4(s0)
  CHECK_F(f2, 0xffffffff8899aabb)
  fld f3, 8(s0)
  CHECK_F(f3, 0x0011223344556677)
  li TESTNUM, 2
  fld f0, 16(s0)
  CHECK_F(f0, 0x7ff4000000000001)
  fld f31, 24(s0)
  CHECK_F(f31, 0xffffffff7f800001)
  addi s2, s0, 32
  flw f4, -20(s2)
  CHECK_F(f4, 0xffffffff00112233)
  fld f5, -32(s2)
  CHECK_F(f5, 0x8899aabbccddeeff)

  // Word stores take the low bits whether boxed or not, and merge into the doubleword
  li TESTNUM, 3
  fsw f3, 0(s1)
  fsw f1, 4(s1)
  ld a2, 0(s1)
  CHECK(a2, 0xccddeeff44556677)
  fsd f0, 8(s1)
  ld a2, 8(s1)
  CHECK(a2, 0x7ff4000000000001)
  fsw f31, 12(s1)
  ld a2, 8(s1)
  CHECK(a2, 0x7f80000100000001)
  fsd f31, 16(s1)
  lwu a2, 20(s1)
  CHECK(a2, 0xffffffff)

  // Every misaligned offset of a word and a doubleword access traps and changes nothing
  li TESTNUM, 10
  li a1, 0x5a5a5a5a5a5a5a5a
  sd a1, 24(s1)
  fmv.d.x f10, a1
  TEST_MISALIGNED(11, 4, 1, flw f10, 1(s0))
  TEST_MISALIGNED(12, 4, 2, flw f10, 2(s0))
  TEST_MISALIGNED(13, 4, 3, flw f10, 3(s0))
  TEST_MISALIGNED(14, 4, 5, flw f10, 5(s0))
  TEST_MISALIGNED(15, 4, 6, flw f10, 6(s0))
  TEST_MISALIGNED(16, 4, 7, flw f10, 7(s0))
  TEST_MISALIGNED(17, 4, 1, fld f10, 1(s0))
  TEST_MISALIGNED(18, 4, 2, fld f10, 2(s0))
  TEST_MISALIGNED(19, 4, 3, fld f10, 3(s0))
  TEST_MISALIGNED(20, 4, 4, fld f10, 4(s0))
  TEST_MISALIGNED(21, 4, 5, fld f10, 5(s0))
  TEST_MISALIGNED(22, 4, 6, fld f10, 6(s0))
  TEST_MISALIGNED(23, 4, 7, fld f10, 7(s0))
  TEST_MISALIGNED(24, 4, 28, fld f10, 28(s0))
  li TESTNUM, 25
  CHECK_F(f10, 0x5a5a5a5a5a5a5a5a)
  mv s0, s1
  TEST_MISALIGNED(31, 6, 25, fsw f3, 25(s0))
  TEST_MISALIGNED(32, 6, 26, fsw f3, 26(s0))
  TEST_MISALIGNED(33, 6, 27, fsw f3, 27(s0))
  TEST_MISALIGNED(34, 6, 29, fsw f3, 29(s0))
  TEST_MISALIGNED(35, 6, 30, fsw f3, 30(s0))
  TEST_MISALIGNED(36, 6, 31, fsw f3, 31(s0))
  TEST_MISALIGNED(37, 6, 25, fsd f3, 25(s0))
  TEST_MISALIGNED(38, 6, 26, fsd f3, 26(s0))
  TEST_MISALIGNED(39, 6, 27, fsd f3, 27(s0))
  TEST_MISALIGNED(40, 6, 28, fsd f3, 28(s0))
  TEST_MISALIGNED(41, 6, 29, fsd f3, 29(s0))
  TEST_MISALIGNED(42, 6, 30, fsd f3, 30(s0))
  TEST_MISALIGNED(43, 6, 31, fsd f3, 31(s0))
  TEST_MISALIGNED(44, 6, 20, fsd f3, 20(s0))
  li TESTNUM, 45
  ld a2, 24(s1)
  CHECK(a2, 0x5a5a5a5a5a5a5a5a)
  ld a2, 16(s1)
  CHECK(a2, 0xffffffff7f800001)
  la s0, source

  // Aligned word accesses at both halves of each doubleword
  li TESTNUM, 46
  flw f6, 24(s0)
  fsw f6, 28(s1)
  flw f7, 28(s0)
  fsw f7, 24(s1)
  ld a2, 24(s1)
  CHECK(a2, 0x7f800001ffffffff)
  .option pop

  // Compressed loads and stores of doublewords, at their largest offsets too
  li TESTNUM, 50
  la s1, frame
  mv a4, s0
  c.fld f8, 8(a4)
  CHECK_F(f8, 0x0011223344556677)
  c.fsd f8, 248(s1)
  ld a2, 248(s1)
  CHECK(a2, 0x0011223344556677)
  li TESTNUM, 51
  mv a5, sp
  mv sp, s1
  c.fsdsp f0, 504(sp)
  c.fldsp f11, 504(sp)
  CHECK_F(f11, 0x7ff4000000000001)
  c.fsdsp f31, 0(sp)
  c.fldsp f12, 0(sp)
  mv sp, a5
  CHECK_F(f12, 0xffffffff7f800001)
  li TESTNUM, 52
  addi a4, s0, 4
  CLEAR_TRAP
  c.fld f8, 0(a4)
  CHECK(TRAP_CAUSE, 4)
  FAIL_IF_NE(TRAP_TVAL, a4)
  CLEAR_TRAP
  c.fsd f8, 8(a4)
  CHECK(TRAP_CAUSE, 6)
  addi a4, a4, 8
  FAIL_IF_NE(TRAP_TVAL, a4)
  .option push
  .option norvc

  // Moves copy bits: FMV.X.W sign-extends the low word, boxed or not, and FMV.W.X boxes
  li TESTNUM, 60
  li a1, 0x123456789abcdef0
  fmv.w.x f13, a1
  CHECK_F(f13, 0xffffffff9abcdef0)
  fmv.x.w a2, f13
  CHECK(a2, 0xffffffff9abcdef0)
  fmv.d.x f14, a1
  fmv.x.w a2, f14
  CHECK(a2, 0xffffffff9abcdef0)
  fmv.x.d a2, f14
  CHECK(a2, 0x123456789abcdef0)
  li TESTNUM, 61
  li a1, 0x7fffffff7fa00000
  fmv.d.x f15, a1
  fmv.x.w a2, f15
  CHECK(a2, 0x7fa00000)
  fmv.x.d a2, f15
  CHECK(a2, 0x7fffffff7fa00000)
  li a1, 0x7ff0000000000001
  fmv.d.x f16, a1
  fmv.x.d a2, f16
  CHECK(a2, 0x7ff0000000000001)
  fmv.w.x f17, x0
  CHECK_F(f17, 0xffffffff00000000)
  fmv.d.x f18, x0
  CHECK_F(f18, 0)
  fmv.x.d x0, f16
  fmv.x.w x0, f16

  // A signalling NaN is moved, loaded and stored without a change and without flags
  li TESTNUM, 62
  fsw f15, 0(s1)
  lw a2, 0(s1)
  CHECK(a2, 0x7fa00000)
  fsd f16, 8(s1)
  fld f19, 8(s1)
  CHECK_F(f19, 0x7ff0000000000001)
  frflags a2
  CHECK(a2, 0)
  .option pop
  PASS
