// FENCE.I over code that is still dirty in the data cache
#include "jc_test.h"

// Instruction encodings
#define LI_A0(imm) ((((imm) & 0xfff) << 20) | 0x513)
#define ADD_A0(imm) ((((imm) & 0xfff) << 20) | 0x50513)
#define RET 0x00008067
#define C_LI_A0(imm) (0x4501 | (((imm) & 0x1f) << 2) | ((((imm) >> 5) & 1) << 12))
#define C_RET 0x8082
#define C_NOP 0x0001

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s0, code

  // Rewrite code held in the L1I
  li TESTNUM, 1
  jalr ra, 0(s0)
  CHECK(a0, 1)
  li t0, LI_A0(77)
  sw t0, 0(s0)
  fence.i
  jalr ra, 0(s0)
  CHECK(a0, 77)

  // Patch an immediate each pass
  li TESTNUM, 2
  li s1, 0
  li s2, 0
1:
  slli t0, s1, 20
  li t1, 0x513
  or t0, t0, t1
  sw t0, 0(s0)
  fence.i
  jalr ra, 0(s0)
  add s2, s2, a0
  addi s1, s1, 1
  li t2, 32
  bne s1, t2, 1b
  CHECK(s2, 496)

  // Rewrite two lines
  li TESTNUM, 3
  addi s3, s0, 64
  li t0, ADD_A0(5)
  sw t0, 4(s0)
  li t0, RET
  sw t0, 8(s0)
  li t0, LI_A0(-9)
  sw t0, 0(s3)
  li t0, RET
  sw t0, 4(s3)
  fence.i
  li t0, LI_A0(3)
  sw t0, 0(s0)
  fence.i
  jalr ra, 0(s0)
  CHECK(a0, 8)
  jalr ra, 0(s3)
  CHECK(a0, -9)

  // Rewrite half a straddling instruction
  li TESTNUM, 4
  addi s4, s0, 184
  jalr ra, 0(s4)
  CHECK(a0, 300)
  li t0, (LI_A0(-1000) >> 16)
  sh t0, 8(s4)
  fence.i
  jalr ra, 0(s4)
  CHECK(a0, -1000)

  // Write compressed code by bytes
  li TESTNUM, 5
  addi s5, s0, 256
  li t0, C_LI_A0(21)
  sb t0, 0(s5)
  srli t0, t0, 8
  sb t0, 1(s5)
  li t0, C_RET
  sb t0, 2(s5)
  srli t0, t0, 8
  sb t0, 3(s5)
  fence.i
  jalr ra, 0(s5)
  CHECK(a0, 21)
  li t0, C_LI_A0(-7)
  sh t0, 0(s5)
  fence.i
  jalr ra, 0(s5)
  CHECK(a0, -7)

  // Store, fence and jump
  li TESTNUM, 6
  li t0, LI_A0(123)
  sw t0, 0(s0)
  fence.i
  jalr ra, 0(s0)
  CHECK(a0, 128)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  // Rewritable code
  .option push
  .option norvc
  .balign 64
code:
  li a0, 1
  ret
  ret
  .balign 64
  li a0, 2
  ret
  .balign 64
  .skip 56
  // Straddle the boundary at code + 192
  .option rvc
  c.nop
  c.nop
  c.nop
  .option norvc
  li a0, 300
  ret
  .balign 64
  .skip 64
  .option pop
