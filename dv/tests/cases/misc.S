// Fences and self-modifying code
#include "jc_test.h"

  .data
  .align 3
patch:
  // li a0, 77 and ret
  .word 0x04d00513, 0x00008067

  .text
  .globl main
main:
  // Fence variants, FENCE.TSO and PAUSE retire as no-ops
  li TESTNUM, 1
  li a0, 5
  fence
  fence rw, rw
  fence r, w
  .word 0x8330000f
  fence.i
  .word 0x0100000f
  CHECK(a0, 5)

  // Copy a routine, run it after FENCE.I, then patch and run it again
  li TESTNUM, 2
  la a1, code
  la a2, patch
  lw a3, 0(a2)
  sw a3, 0(a1)
  lw a3, 4(a2)
  sw a3, 4(a1)
  fence.i
  li a0, 0
  jalr ra, 0(a1)
  CHECK(a0, 77)
  li TESTNUM, 3
  // li a0, 11
  li a3, 0x00b00513
  sw a3, 0(a1)
  fence.i
  li a0, 0
  jalr ra, 0(a1)
  CHECK(a0, 11)

  PASS

  .align 3
code:
  .word 0, 0
