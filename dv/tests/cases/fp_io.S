// FP loads and stores to I/O space
#include "jc_test.h"

// A device register block that keeps what is written to it
#define DEV_BASE 0x02006000
#define ONE_D 0x3ff0000000000000
#define TWO_S 0x40000000
#define NAN_BOX 0xffffffff00000000

  .text
  .globl main
main:
  li s0, DEV_BASE

  // FSD, then an integer load and an FLD of the same word
  li TESTNUM, 1
  li t0, ONE_D
  fmv.d.x fa0, t0
  fsd fa0, 0(s0)
  ld a0, 0(s0)
  FAIL_IF_NE(a0, t0)
  fld fa1, 0(s0)
  fmv.x.d a1, fa1
  FAIL_IF_NE(a1, t0)

  // FSW writes four bytes, and FLW NaN-boxes them
  li TESTNUM, 2
  li t0, TWO_S
  fmv.w.x fa2, t0
  li t1, -1
  sd t1, 8(s0)
  fsw fa2, 12(s0)
  ld a0, 8(s0)
  li t2, (TWO_S << 32) | 0xffffffff
  FAIL_IF_NE(a0, t2)
  flw fa3, 12(s0)
  fmv.x.d a1, fa3
  li t2, NAN_BOX | TWO_S
  FAIL_IF_NE(a1, t2)

  // An FP result goes out and comes back through I/O
  li TESTNUM, 3
  fadd.d fa4, fa0, fa0
  fsd fa4, 16(s0)
  fld fa5, 16(s0)
  fadd.d fa6, fa5, fa0
  fmv.x.d a0, fa6
  li t0, 0x4008000000000000
  FAIL_IF_NE(a0, t0)

  // The compressed forms, with a base register and FP registers of the compressed set
  li TESTNUM, 4
  mv s1, s0
  li t0, 0x4010000000000000
  fmv.d.x fs0, t0
  c.fsd fs0, 24(s1)
  c.fld fs1, 24(s1)
  fmv.x.d a0, fs1
  FAIL_IF_NE(a0, t0)

  // I/O stores keep program order with I/O loads of another register
  li TESTNUM, 5
  li t0, 0x4014000000000000
  fmv.d.x ft0, t0
  fsd ft0, 32(s0)
  fsd fa0, 40(s0)
  fld ft1, 32(s0)
  fld ft2, 40(s0)
  fmv.x.d a0, ft1
  FAIL_IF_NE(a0, t0)
  fmv.x.d a1, ft2
  li t0, ONE_D
  FAIL_IF_NE(a1, t0)

  PASS
