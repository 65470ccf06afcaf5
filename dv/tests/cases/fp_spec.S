// FP operations on wrong paths and divides killed in flight
#include "jc_test.h"

// Fail unless f register reg holds the 64-bit value
#define CHECK_F(reg, value) \
  fmv.x.d t2, reg;          \
  CHECK(t2, value)

#define SENTINEL 0x5a5a5a5a5a5a5a5a
#define STRIDE 256

// Operations that would raise every flag and write f10 to f13; they only ever run on wrong paths
#define WRONG_PATH       \
  fdiv.d f10, f1, f0;    \
  fsqrt.d f11, f2;       \
  fmul.d f12, f3, f3;    \
  fmul.d f13, f7, f7;    \
  fdiv.s f10, f9, f9;    \
  fcvt.w.d a3, f3;       \
  fmadd.d f11, f1, f9, f1; \
  fsqrt.s f12, f9;       \
  fdiv.d f13, f1, f5

  .data
  .align 6
constants:
  .dword 0x3ff0000000000000, 0xbff0000000000000, 0x7fefffffffffffff, 0x4018000000000000
  .dword 0x4008000000000000, 0x4010000000000000, 0x0010000000000000, 0x4000000000000000
  .dword 0xffffffff7fa00000
  .align 8
ones:
  .rept 96
  .dword 1
  .space STRIDE - 8
  .endr

  .text
  .globl main
main:
  call jc_use_trap_handler
  la s0, constants
  fcvt.d.w f0, x0
  fld f1, 0(s0)
  fld f2, 8(s0)
  fld f3, 16(s0)
  fld f4, 24(s0)
  fld f5, 32(s0)
  fld f6, 40(s0)
  fld f7, 48(s0)
  fld f8, 56(s0)
  fld f9, 64(s0)
  li a1, SENTINEL
  fmv.d.x f10, a1
  fmv.d.x f11, a1
  fmv.d.x f12, a1
  fmv.d.x f13, a1
  fsflags x0
  la s4, ones

  // Returns that the return stack predicts wrongly, resolved late by a missing load and a divide
  li TESTNUM, 1
  li s2, 0
  li s3, 32
1:
  la s5, 2f
  call late_return
  WRONG_PATH
2:
  fdiv.d f14, f4, f5
  fsqrt.d f15, f6
  fdiv.d f16, f4, f5
  addi s2, s2, 1
  blt s2, s3, 1b
  CHECK_F(f14, 0x4000000000000000)
  CHECK_F(f15, 0x4000000000000000)
  CHECK_F(f16, 0x4000000000000000)

  // Forward branches seen once each, taken after a missing load
  li TESTNUM, 2
  .rept 32
  ld t0, 0(s4)
  addi s4, s4, STRIDE
  bnez t0, 3f
  WRONG_PATH
3:
  fsqrt.d f14, f6
  fdiv.d f15, f4, f5
  .endr
  CHECK_F(f14, 0x4000000000000000)
  CHECK_F(f15, 0x4000000000000000)

  // A loop whose exit mispredicts into another copy of its body
  li TESTNUM, 3
  li s2, 0
4:
  addi s2, s2, 1
  li t0, 5
  divu t0, s2, t0
  bnez t0, 5f
  fdiv.d f14, f4, f5
  fsqrt.d f15, f6
  j 4b
5:
  fdiv.d f16, f4, f5

  // Nothing on the wrong paths reached the registers or the flags
  li TESTNUM, 4
  CHECK_F(f10, SENTINEL)
  CHECK_F(f11, SENTINEL)
  CHECK_F(f12, SENTINEL)
  CHECK_F(f13, SENTINEL)
  CHECK(a3, 0)
  frflags a2
  CHECK(a2, 0)

  // Divides younger than an frm write are flushed with the hart and issued again under the new mode
  li TESTNUM, 5
  li t0, 1000
  li t1, 7
  divu t0, t0, t1
  fsrmi 3
  fdiv.d f16, f1, f5, dyn
  fsqrt.d f17, f8, dyn
  fdiv.d f18, f4, f5, rdn
  fsqrt.d f19, f6, rdn
  li t0, 1000
  divu t0, t0, t1
  fsrmi 2
  fdiv.d f20, f1, f5, dyn
  fsqrt.d f21, f8, dyn
  fsrmi 0
  CHECK_F(f16, 0x3fd5555555555556)
  CHECK_F(f17, 0x3ff6a09e667f3bcd)
  CHECK_F(f18, 0x4000000000000000)
  CHECK_F(f19, 0x4000000000000000)
  CHECK_F(f20, 0x3fd5555555555555)
  CHECK_F(f21, 0x3ff6a09e667f3bcc)
  li TESTNUM, 6
  li t0, 1000
  divu t0, t0, t1
  fsrmi 1
  fdiv.s f22, f9, f9
  fsqrt.d f23, f8
  fsrmi 0
  CHECK_F(f22, 0xffffffff7fc00000)
  CHECK_F(f23, 0x3ff6a09e667f3bcc)
  frflags a2
  CHECK(a2, 0x11)
  fsflags x0

  // Divides behind a trapping load are flushed by the trap and issued again after the handler
  li TESTNUM, 7
  li s2, 0
6:
  CLEAR_TRAP
  li t0, 1000
  li t1, 7
  divu t0, t0, t1
  add t0, t0, s0
  ld a2, -141(t0)
  fdiv.d f24, f4, f5
  fsqrt.d f25, f6
  fdiv.d f26, f6, f8
  CHECK(TRAP_CAUSE, 4)
  addi s2, s2, 1
  li t0, 8
  blt s2, t0, 6b
  CHECK_F(f24, 0x4000000000000000)
  CHECK_F(f25, 0x4000000000000000)
  CHECK_F(f26, 0x4000000000000000)
  frflags a2
  CHECK(a2, 0)
  PASS

  // Return to s5 once a missing load and a divide have resolved, not to the instruction after the call
late_return:
  ld t0, 0(s4)
  addi s4, s4, STRIDE
  li t1, 9
  divu t1, t1, t1
  sub t0, t0, t1
  add ra, s5, t0
  ret
