// Traffic for back-invalidates to lines in every state
#include "jc_test.h"

#define LINES 768
#define PASSES 3
#define SCALE 0x10001

  .data
  .align 6
counters:
  .space 8 * 64
  .align 6
code_words:
  .word 0x00000513, 0x00008067

  .bss
  .align 12
array:
  .space LINES * 64

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  // Clear the counters
  // A reset of the core restarts the program, so it writes before it reads.
  la s2, counters
  li t0, 8
  mv t1, s2
1:
  sd zero, 0(t1)
  addi t1, t1, 64
  addi t0, t0, -1
  bnez t0, 1b

  addi s3, s2, 64
  addi s4, s2, 128
  addi s5, s2, 192
  la s0, array
  li s1, 0
pass:
  // Dirty more lines than fit
  li TESTNUM, 1
  li t0, 0
  mv t1, s0
  li t2, SCALE
2:
  mul t3, t0, t2
  add t3, t3, s1
  sd t3, 0(t1)
  sd t0, 8(t1)
  addi t1, t1, 64
  addi t0, t0, 1
  li t4, LINES
  bne t0, t4, 2b

  // Mix atomics and loads
  li TESTNUM, 2
  li t0, 0
3:
  slli t1, t0, 6
  add t1, t1, s0
  ld t3, 8(t1)
  FAIL_IF_NE(t3, t0)
  li t4, 1
  amoadd.d zero, t4, 0(s2)
  amoor.d zero, t4, (s3)
4:
  lr.d t5, (s4)
  addi t5, t5, 1
  sc.d t6, t5, (s4)
  bnez t6, 4b
5:
  lr.w t5, (s5)
  addi t5, t5, 2
  sc.w t6, t5, (s5)
  bnez t6, 5b
  addi t0, t0, 3
  li t4, LINES
  blt t0, t4, 3b

  // Sum the array
  li TESTNUM, 3
  li t0, 0
  mv t1, s0
  li a0, 0
6:
  ld t3, 0(t1)
  add a0, a0, t3
  addi t1, t1, 64
  addi t0, t0, 1
  li t4, LINES
  bne t0, t4, 6b
  li t5, SCALE * (LINES * (LINES - 1) / 2)
  li t6, LINES
  mul t6, t6, s1
  add t5, t5, t6
  FAIL_IF_NE(a0, t5)

  // Rewrite a routine
  li TESTNUM, 4
  la t0, code_words
  slli t1, s1, 20
  li t2, 0x513
  or t1, t1, t2
  sw t1, 0(t0)
  fence.i
  jalr ra, 0(t0)
  FAIL_IF_NE(a0, s1)

  addi s1, s1, 1
  li t0, PASSES
  blt s1, t0, pass

  // Count every atomic once
  li TESTNUM, 5
  li t0, PASSES * (LINES / 3)
  ld t1, 0(s2)
  FAIL_IF_NE(t1, t0)
  ld t1, 64(s2)
  CHECK(t1, 1)
  ld t1, 128(s2)
  FAIL_IF_NE(t1, t0)
  lw t1, 192(s2)
  slli t0, t0, 1
  FAIL_IF_NE(t1, t0)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS
