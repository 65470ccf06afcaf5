// A second write-back of a line while the L2 holds the B response of the first
#include "jc_test.h"

// The line lies alone in the L2 model's hold region; the conflicting lines follow it
#define WAY_STRIDE 4096
#define CONFLICTS 16
#define ROUNDS 4
#define VALUE_OLD 0x1111111111111111
#define VALUE_NEW 0x2222222222222222

  .text
  .globl main
main:
  la s0, held_line

  // FENCE.I cleans the dirty line, whose write-back then waits for its B response
  li TESTNUM, 1
  li s1, VALUE_OLD
  sd s1, 0(s0)
  fence.i

  // A store dirties the line again, and a second FENCE.I writes it back while the first
  // write-back still waits for its B response. Stores to the set then go on, so that an
  // eviction could also take the line.
  li TESTNUM, 2
  li s2, VALUE_NEW
  sd s2, 8(s0)
  sd s2, 0(s0)
  fence.i
  li t5, ROUNDS
3:
  li t1, WAY_STRIDE
  mv t2, s0
  li t3, CONFLICTS
1:
  add t2, t2, t1
  sd t5, 0(t2)
  addi t3, t3, -1
  bnez t3, 1b
  addi t5, t5, -1
  bnez t5, 3b

  // Wait past the held B response, then read the newest data back
  li TESTNUM, 3
  li t0, 3000
2:
  addi t0, t0, -1
  bnez t0, 2b
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s2)
  ld a0, 8(s0)
  FAIL_IF_NE(a0, s2)
  PASS

  .section .held, "aw", @progbits
  .align 12
held_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .space WAY_STRIDE * (CONFLICTS + 1)
