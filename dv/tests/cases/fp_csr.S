// FP CSRs, accrued flags, mstatus.FS and reserved rounding modes
#include "jc_test.h"

#define FS_MASK 0x6000
#define FS_INITIAL 0x2000
#define FS_CLEAN 0x4000
#define FS_DIRTY 0x6000

// Set mstatus.FS to value
#define SET_FS(value) \
  li t0, FS_MASK;     \
  csrc mstatus, t0;   \
  li t0, value;       \
  csrs mstatus, t0

// Fail unless mstatus.FS holds value and SD holds sd
#define CHECK_FS_SD(value, sd) \
  csrr t0, mstatus;            \
  li t1, FS_MASK;              \
  and t1, t0, t1;              \
  CHECK(t1, value);            \
  srli t1, t0, 63;             \
  CHECK(t1, sd)

// The instruction traps as illegal with its own bits in mtval
#define TEST_ILLEGAL(n, ...)   \
  li TESTNUM, n;               \
  CLEAR_TRAP;                  \
9990:                          \
  __VA_ARGS__;                 \
  la a0, 9990b;                \
  call insn_bits;              \
  CHECK(TRAP_CAUSE, 2);        \
  la t5, 9990b;                \
  FAIL_IF_NE(TRAP_EPC, t5);    \
  FAIL_IF_NE(TRAP_TVAL, a0)

// Fail unless f register reg holds the 64-bit value
#define CHECK_F(reg, value) \
  fmv.x.d t2, reg;          \
  CHECK(t2, value)

  .data
  .align 6
fdata:
  .dword 0x3ff0000000000000, 0x4000000000000000, 0xbff0000000000000, 0x7fefffffffffffff
  .dword 0x0010000000000000, 0x3fe0000000000000, 0, 0

  .text
  .globl main
main:
  call jc_use_trap_handler
  la s0, fdata
  .option push
  .option norvc

  // Start-up leaves FS Initial
  li TESTNUM, 1
  CHECK_FS_SD(FS_INITIAL, 0)

  // fflags, frm and fcsr fields
  li TESTNUM, 2
  li a1, 0xff
  csrw fflags, a1
  csrr a2, fflags
  CHECK(a2, 0x1f)
  CHECK_FS_SD(FS_DIRTY, 1)
  csrr a2, fcsr
  CHECK(a2, 0x1f)
  li TESTNUM, 3
  li a1, 0xd
  csrw frm, a1
  csrr a2, frm
  CHECK(a2, 5)
  csrr a2, fcsr
  CHECK(a2, 0xbf)
  li TESTNUM, 4
  li a1, 0xfffffffffffff86a
  csrrw a2, fcsr, a1
  CHECK(a2, 0xbf)
  csrr a2, fcsr
  CHECK(a2, 0x6a)
  csrr a2, frm
  CHECK(a2, 3)
  csrr a2, fflags
  CHECK(a2, 0xa)
  li TESTNUM, 5
  csrrsi a2, fflags, 0x15
  CHECK(a2, 0xa)
  csrrci a2, fflags, 0x3
  CHECK(a2, 0x1f)
  csrr a2, fflags
  CHECK(a2, 0x1c)
  li TESTNUM, 6
  csrrwi a2, frm, 1
  CHECK(a2, 3)
  li a1, 6
  csrrs a2, frm, a1
  CHECK(a2, 1)
  li a1, 3
  csrrc a2, frm, a1
  CHECK(a2, 7)
  frrm a2
  CHECK(a2, 4)
  li TESTNUM, 7
  fsrmi a2, 2
  CHECK(a2, 4)
  fsflagsi a2, 0x11
  CHECK(a2, 0x1c)
  frcsr a2
  CHECK(a2, 0x51)
  li a1, 0
  fscsr a2, a1
  CHECK(a2, 0x51)
  frflags a2
  CHECK(a2, 0)

  // Flags accrue from each operation and never clear
  li TESTNUM, 10
  fld f1, 0(s0)
  fld f2, 8(s0)
  fld f3, 16(s0)
  fld f4, 24(s0)
  fld f5, 32(s0)
  fld f6, 40(s0)
  fcvt.d.w f0, x0
  fadd.d f10, f1, f2
  frflags a2
  CHECK(a2, 0)
  fdiv.d f10, f1, f0
  frflags a2
  CHECK(a2, 0x08)
  li TESTNUM, 11
  fdiv.d f10, f1, f10
  fsqrt.d f10, f3
  frflags a2
  CHECK(a2, 0x18)
  li TESTNUM, 12
  fmul.d f10, f4, f2
  frflags a2
  CHECK(a2, 0x1d)
  li TESTNUM, 13
  fmul.d f10, f5, f6
  frflags a2
  CHECK(a2, 0x1d)
  fmul.d f10, f5, f5
  frflags a2
  CHECK(a2, 0x1f)
  li TESTNUM, 14
  fadd.d f10, f1, f1
  feq.d a2, f1, f2
  frflags a2
  CHECK(a2, 0x1f)
  li TESTNUM, 15
  fsflags x0
  fcvt.w.d a2, f6, rtz
  fcvt.s.d f11, f1
  frflags a2
  CHECK(a2, 0x01)
  fsflags x0
  fdiv.s f12, f11, f11
  fcvt.w.d a2, f4
  frflags a2
  CHECK(a2, 0x10)
  fsflags x0

  // Writes of FP registers, raised flags and FP CSR writes make FS Dirty, nothing else does
  li TESTNUM, 20
  SET_FS(FS_CLEAN)
  CHECK_FS_SD(FS_CLEAN, 0)
  feq.d a2, f1, f2
  flt.d a2, f1, f2
  fclass.d a2, f3
  fmv.x.d a2, f4
  fsd f1, 48(s0)
  fsw f1, 56(s0)
  frflags a2
  frcsr a2
  fcvt.w.d a2, f2
  CHECK_FS_SD(FS_CLEAN, 0)
  li TESTNUM, 21
  fadd.d f10, f1, f2
  CHECK_FS_SD(FS_DIRTY, 1)
  li TESTNUM, 22
  SET_FS(FS_INITIAL)
  fld f10, 0(s0)
  CHECK_FS_SD(FS_DIRTY, 1)
  li TESTNUM, 23
  SET_FS(FS_CLEAN)
  fmv.d.x f10, x0
  CHECK_FS_SD(FS_DIRTY, 1)
  li TESTNUM, 24
  SET_FS(FS_CLEAN)
  fdiv.d f10, f1, f0
  fsflags x0
  SET_FS(FS_CLEAN)
  fcvt.d.w f11, x0
  CHECK_FS_SD(FS_DIRTY, 1)
  li TESTNUM, 25
  SET_FS(FS_CLEAN)
  fcvt.w.d a2, f6
  CHECK_FS_SD(FS_DIRTY, 1)
  li TESTNUM, 26
  fsflags x0
  SET_FS(FS_CLEAN)
  li a1, 0x7ff4000000000000
  fmv.d.x f12, a1
  SET_FS(FS_CLEAN)
  feq.d a2, f12, f1
  CHECK_FS_SD(FS_DIRTY, 1)
  frflags a2
  CHECK(a2, 0x10)
  li TESTNUM, 27
  SET_FS(FS_CLEAN)
  fsrmi 0
  CHECK_FS_SD(FS_DIRTY, 1)
  SET_FS(FS_INITIAL)
  fsflags x0
  CHECK_FS_SD(FS_DIRTY, 1)
  SET_FS(FS_CLEAN)
  csrr a2, fflags
  CHECK_FS_SD(FS_CLEAN, 0)
  li TESTNUM, 28
  csrr a2, sstatus
  li t1, FS_MASK
  and a2, a2, t1
  CHECK(a2, FS_CLEAN)
  li t1, FS_MASK
  csrs sstatus, t1
  CHECK_FS_SD(FS_DIRTY, 1)
  csrr a2, sstatus
  srli a2, a2, 63
  CHECK(a2, 1)

  // Reserved static rounding modes, and the dynamic mode while frm holds a reserved one
  li TESTNUM, 30
  fsflags x0
  fmv.d.x f10, x0
  TEST_ILLEGAL(31, .insn r 0x53, 5, 0x01, f10, f1, f2)
  TEST_ILLEGAL(32, .insn r 0x53, 6, 0x01, f10, f1, f2)
  TEST_ILLEGAL(33, .insn r4 0x43, 5, 1, f10, f1, f2, f3)
  TEST_ILLEGAL(34, .insn r 0x53, 6, 0x61, a2, f4, x0)
  fsrmi 5
  TEST_ILLEGAL(35, fadd.d f10, f1, f2, dyn)
  TEST_ILLEGAL(36, fsqrt.d f10, f1, dyn)
  fsrmi 6
  TEST_ILLEGAL(37, fmadd.s f10, f1, f2, f3, dyn)
  TEST_ILLEGAL(38, fcvt.l.d a2, f4, dyn)
  fsrmi 7
  TEST_ILLEGAL(39, fcvt.s.d f10, f4, dyn)
  TEST_ILLEGAL(40, .insn r 0x53, 7, 0x21, f10, f11, x0)
  TEST_ILLEGAL(41, fdiv.d f10, f1, f0, dyn)
  TEST_ILLEGAL(42, fcvt.d.l f10, a1, dyn)
  li TESTNUM, 43
  CHECK_F(f10, 0)
  frflags a2
  CHECK(a2, 0)

  // Operations without a rounding mode ignore frm
  li TESTNUM, 44
  fsgnjn.d f10, f1, f1
  CHECK_F(f10, 0xbff0000000000000)
  fmax.d f10, f1, f2
  CHECK_F(f10, 0x4000000000000000)
  fmv.x.d a2, f2
  feq.d a2, f1, f1
  CHECK(a2, 1)
  fclass.d a2, f0
  CHECK(a2, 0x10)
  fsrmi 0

  // Every FP instruction and FP CSR access is illegal while FS is Off and leaves FS Off
  li TESTNUM, 50
  fmv.d.x f10, x0
  SET_FS(0)
  CHECK_FS_SD(0, 0)
  TEST_ILLEGAL(51, flw f10, 0(s0))
  TEST_ILLEGAL(52, fld f10, 0(s0))
  TEST_ILLEGAL(53, fsw f1, 48(s0))
  TEST_ILLEGAL(54, fsd f1, 48(s0))
  TEST_ILLEGAL(55, fadd.s f10, f1, f2)
  TEST_ILLEGAL(56, fmadd.d f10, f1, f2, f3)
  TEST_ILLEGAL(57, fnmsub.s f10, f1, f2, f3)
  TEST_ILLEGAL(58, fsqrt.d f10, f1)
  TEST_ILLEGAL(59, fdiv.d f10, f1, f2)
  TEST_ILLEGAL(60, fcvt.w.s a2, f1)
  TEST_ILLEGAL(61, fcvt.d.l f10, a1)
  TEST_ILLEGAL(62, fcvt.s.d f10, f1)
  TEST_ILLEGAL(63, fmv.x.w a2, f1)
  TEST_ILLEGAL(64, fmv.d.x f10, a1)
  TEST_ILLEGAL(65, feq.d a2, f1, f2)
  TEST_ILLEGAL(66, fclass.s a2, f1)
  TEST_ILLEGAL(67, fsgnjx.d f10, f1, f2)
  TEST_ILLEGAL(68, fmin.s f10, f1, f2)
  TEST_ILLEGAL(69, csrr a2, fflags)
  TEST_ILLEGAL(70, csrw frm, a1)
  TEST_ILLEGAL(71, csrr a2, fcsr)
  TEST_ILLEGAL(72, fsrmi a2, 1)
  TEST_ILLEGAL(73, csrrs a2, fflags, x0)
  .option pop
  mv s1, s0
  TEST_ILLEGAL(74, c.fld f10, 8(s1))
  TEST_ILLEGAL(75, c.fsd f9, 8(s1))
  TEST_ILLEGAL(76, c.fldsp f10, 0(sp))
  TEST_ILLEGAL(77, c.fsdsp f1, 0(sp))
  .option push
  .option norvc
  li TESTNUM, 78
  CHECK_FS_SD(0, 0)

  // Nothing the trapping instructions named has changed
  SET_FS(FS_CLEAN)
  li TESTNUM, 79
  CHECK_F(f10, 0)
  ld a2, 48(s0)
  CHECK(a2, 0x3ff0000000000000)
  frcsr a2
  CHECK(a2, 0)
  CHECK_FS_SD(FS_CLEAN, 0)
  .option pop
  PASS

  // Bits of the instruction at a0, 16 or 32 of them
insn_bits:
  lhu t0, 0(a0)
  andi t1, t0, 3
  li t2, 3
  bne t1, t2, 1f
  lhu t1, 2(a0)
  slli t1, t1, 16
  or t0, t0, t1
1:
  mv a0, t0
  ret
