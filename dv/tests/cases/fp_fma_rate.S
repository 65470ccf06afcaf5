// Dependent FMA chain and independent FMA stream, timed with mcycle
#include "jc_test.h"

#define CHAIN 256
#define STREAM_ROUNDS 32

  .data
  .align 6
constants:
  .dword 0x3ff0000000000000, 0x0000000000000000
  // Cycles of the chain and of the stream on the second pass, and the operation counts
  .globl fp_rate_cycles
fp_rate_cycles:
  .dword 0, 0, CHAIN, 8 * STREAM_ROUNDS

  .text
  .globl main
main:
  la s0, constants
  fld f2, 0(s0)
  fld f3, 8(s0)
  li s1, 2

  // The first pass brings the code into the instruction cache, the second is timed
1:
  fmv.d f1, f2
  fmv.d f4, f2
  fmv.d f5, f2
  fmv.d f6, f2
  fmv.d f7, f2
  fmv.d f8, f2
  fmv.d f9, f2
  fmv.d f10, f2
  fmv.d f11, f2
  fence
  csrr s2, mcycle

  // Each FMA waits for the one before. The first takes a zero made from the mcycle value, so
  // that no FMA starts before the count does.
  and t0, s2, zero
  fmv.d.x f12, t0
  fmadd.d f1, f1, f2, f12
  .rept CHAIN - 1
  fmadd.d f1, f1, f2, f3
  .endr
  csrr s3, mcycle

  // Eight accumulators, so that no FMA waits for another, started from the second count
  and t0, s3, zero
  fmv.d.x f12, t0
  fmadd.d f4, f4, f2, f12
  fmadd.d f5, f5, f2, f12
  fmadd.d f6, f6, f2, f12
  fmadd.d f7, f7, f2, f12
  fmadd.d f8, f8, f2, f12
  fmadd.d f9, f9, f2, f12
  fmadd.d f10, f10, f2, f12
  fmadd.d f11, f11, f2, f12
  .rept STREAM_ROUNDS - 1
  fmadd.d f4, f4, f2, f3
  fmadd.d f5, f5, f2, f3
  fmadd.d f6, f6, f2, f3
  fmadd.d f7, f7, f2, f3
  fmadd.d f8, f8, f2, f3
  fmadd.d f9, f9, f2, f3
  fmadd.d f10, f10, f2, f3
  fmadd.d f11, f11, f2, f3
  .endr
  csrr s4, mcycle
  addi s1, s1, -1
  bnez s1, 1b

  // Record both counts; the chain's result must still be 1.0
  sub a1, s3, s2
  sub a2, s4, s3
  la t0, fp_rate_cycles
  sd a1, 0(t0)
  sd a2, 8(t0)
  li TESTNUM, 1
  fmv.x.d a3, f1
  CHECK(a3, 0x3ff0000000000000)
  fadd.d f12, f4, f11
  fmv.x.d a3, f12
  CHECK(a3, 0x4000000000000000)
  frflags a3
  CHECK(a3, 0)
  PASS
