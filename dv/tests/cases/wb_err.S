// Write-back errors
#include "jc_test.h"

// Write error window
#define WINDOW 0x80400000
#define WAY_STRIDE 4096
#define WAYS_AND_MORE 16

  .data
  .align 6
good:
  .dword 0, 0, 0, 0, 0, 0, 0, 0

  .text
  .globl main
main:
  li s0, WINDOW
  la s1, good

  // Evict a dirty line
  li TESTNUM, 1
  li t0, 0x5a5a5a5a5a5a5a5a
  sd t0, 0(s0)
  sd t0, 8(s0)
  li t1, WAY_STRIDE
  mv t2, s0
  li t3, WAYS_AND_MORE
1:
  add t2, t2, t1
  ld t4, 0(t2)
  addi t3, t3, -1
  bnez t3, 1b

  // Clean a line by FENCE.I
  li TESTNUM, 2
  sd t0, 64(s0)
  fence.i

  // Write back good memory
  li TESTNUM, 3
  li t0, 0x0123456789abcdef
  sd t0, 0(s1)
  li t1, WAY_STRIDE
  add t2, s1, t1
  li t3, WAYS_AND_MORE
2:
  ld t4, 0(t2)
  add t2, t2, t1
  addi t3, t3, -1
  bnez t3, 2b
  ld t5, 0(s1)
  FAIL_IF_NE(t5, t0)

  // Wait for the write-backs
  li TESTNUM, 4
  li t0, 3000
  li t1, 0
3:
  add t1, t1, t0
  addi t0, t0, -1
  bnez t0, 3b
  CHECK(t1, 4501500)

  PASS
