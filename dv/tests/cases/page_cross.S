// Fetch and data accesses across line and page boundaries
#include "jc_test.h"

  // Keep every call full size
  // Code addresses are counted from aligned labels, so relaxation must not move them.
  .option norelax

  .bss
  .align 12
pages:
  .space 3 * 4096

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  // Cross a page mid-instruction
  li TESTNUM, 1
  li a0, 0
  la t0, straddle_entry
  jalr ra, 0(t0)
  CHECK(a0, 1103)

  // Loop across the boundary
  li TESTNUM, 2
  li a0, 0
  li a1, 50
  la t0, loop_entry
  jalr ra, 0(t0)
  CHECK(a0, 350)

  // Branch from the last halfword
  li TESTNUM, 3
  li a0, 0
  li a1, 9
  la t0, edge_entry
  jalr ra, 0(t0)
  CHECK(a0, 45)

  // Leave the base register's page
  li TESTNUM, 4
  la s0, pages
  li t0, 4096
  add s1, s0, t0
  add s2, s1, t0
  li t1, 0x1122334455667788
  addi a0, s1, -8
  sd t1, 8(a0)
  ld t2, 0(s1)
  FAIL_IF_NE(t1, t2)
  not t1, t1
  sd t1, -8(s1)
  ld t3, -8(s1)
  FAIL_IF_NE(t1, t3)
  addi a0, s1, -4
  sw t1, 4(a0)
  lwu t2, 0(s1)
  lw t3, 4(a0)
  li t4, 0xffffffff
  and t5, t1, t4
  FAIL_IF_NE(t2, t5)
  sext.w t5, t1
  FAIL_IF_NE(t3, t5)
  addi a0, s1, -1
  li t1, 0x5a
  sb t1, 1(a0)
  lbu t2, 0(s1)
  CHECK(t2, 0x5a)
  addi a0, s1, -2
  li t1, 0x7e5
  sh t1, 2(a0)
  lh t2, 2(a0)
  CHECK(t2, 0x7e5)

  // Cross with the largest offsets
  li TESTNUM, 5
  li t0, -2040
  add a0, s2, t0
  li t1, 0x0f0e0d0c0b0a0908
  sd t1, 2040(a0)
  ld t2, 0(s2)
  FAIL_IF_NE(t1, t2)
  addi a1, s1, 2040
  sd t1, -2048(a1)
  ld t2, -2048(a1)
  FAIL_IF_NE(t1, t2)
  addi a2, s1, 2040
  addi a2, a2, -2040
  ld t3, -8(a2)
  FAIL_IF_NE(t1, t3)

  // Walk a pointer across
  li TESTNUM, 6
  li t0, 4096 - 128
  add a0, s0, t0
  li a1, 32
  li a2, 0
1:
  sd a1, 8(a0)
  ld t1, 8(a0)
  add a2, a2, t1
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 1b
  CHECK(a2, 528)
  li t0, 4096 - 128
  add a0, s0, t0
  li a1, 32
  li a2, 0
2:
  ld t1, 8(a0)
  add a2, a2, t1
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 2b
  CHECK(a2, 528)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  // Place entries below page ends
  .section .text.pages, "ax"
  .balign 4096
code_page0:
  .skip 4096 - 10
straddle_entry:
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  // Split addi a0, a0, 1000
  .word 0x3e850513
  addi a0, a0, 99
  ret

  .balign 4096
code_page1:
  .skip 4096 - 8
loop_entry:
  // Split addi a0, a0, 3
  c.addi a0, 1
  c.addi a0, 2
  c.addi a0, 1
  .word 0x00350513
  addi a1, a1, -1
  bnez a1, loop_entry
  ret

  .balign 4096
code_page2:
  .skip 4096 - 16
edge_body:
  add a0, a0, a1
  addi a1, a1, -1
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  // Branch to the next page
  c.bnez a1, edge_next
  ret
edge_next:
  j edge_body
edge_entry:
  j edge_body
