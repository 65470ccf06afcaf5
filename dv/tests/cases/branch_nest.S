// Nested mispredicts and return-stack patterns
#include "jc_test.h"

#define ITERATIONS 400

// Step a xorshift generator
#define XORSHIFT(r, t) \
  slli t, r, 13;       \
  xor r, r, t;         \
  srli t, r, 7;        \
  xor r, r, t;         \
  slli t, r, 17;       \
  xor r, r, t

  .data
  .align 3
counts_branchy:
  .dword 0, 0, 0, 0
counts_plain:
  .dword 0, 0, 0, 0
order:
  .space 64
table:
  .dword 0, 0, 0, 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)

  // Resolve B2 on the wrong path of a late B1
  li TESTNUM, 1
  li s0, 0x2545f4914f6cdd1d
  li s1, ITERATIONS
  li s4, 1
  li s5, 0
  la s2, counts_branchy
1:
  XORSHIFT(s0, t0)
  divu t1, s0, s4
  divu t1, t1, s4
  andi t2, t1, 1
  andi t3, s0, 2
  beqz t2, 3f
  bnez t3, 2f
  // Take path 1 with a call
  call leaf_add
  ld t4, 8(s2)
  addi t4, t4, 1
  sd t4, 8(s2)
  j 4f
2:
  // Take path 3
  ld t4, 24(s2)
  addi t4, t4, 1
  sd t4, 24(s2)
  j 4f
3:
  bnez t3, 5f
  // Take path 0
  ld t4, 0(s2)
  addi t4, t4, 1
  sd t4, 0(s2)
  j 4f
5:
  // Take path 2
  ld t4, 16(s2)
  addi t4, t4, 1
  sd t4, 16(s2)
4:
  addi s1, s1, -1
  bnez s1, 1b

  // Count the paths without branches
  li TESTNUM, 2
  li s0, 0x2545f4914f6cdd1d
  li s1, ITERATIONS
  la s2, counts_plain
  li s6, 0
6:
  XORSHIFT(s0, t0)
  andi t2, s0, 1
  srli t3, s0, 1
  andi t3, t3, 1
  // Index by bit 1 and bit 0
  slli t5, t3, 1
  add t5, t5, t2
  slli t5, t5, 3
  add t5, t5, s2
  ld t4, 0(t5)
  addi t4, t4, 1
  sd t4, 0(t5)
  // Count the calls of path 1
  xori t6, t3, 1
  and t6, t6, t2
  add s6, s6, t6
  addi s1, s1, -1
  bnez s1, 6b

  // Compare both counts
  li TESTNUM, 3
  la a0, counts_branchy
  la a1, counts_plain
  li a2, 4
7:
  ld a3, 0(a0)
  ld a4, 0(a1)
  FAIL_IF_NE(a3, a4)
  addi a0, a0, 8
  addi a1, a1, 8
  addi a2, a2, -1
  bnez a2, 7b
  FAIL_IF_NE(s5, s6)

  // Recurse deeper than the return stack
  li TESTNUM, 4
  li a0, 40
  call sum_down
  CHECK(a0, 820)
  li TESTNUM, 5
  li a0, 17
  call sum_down
  CHECK(a0, 153)

  // Recurse through compressed jumps
  li TESTNUM, 6
  li a0, 25
  call sum_c
  CHECK(a0, 325)

  // Return past the pushed address
  li TESTNUM, 7
  li a0, 0
  call skip_return
  .option push
  .option norvc
  addi a0, a0, 100
  addi a0, a0, 1
  .option pop
  CHECK(a0, 1)

  // Call through a changing table
  li TESTNUM, 8
  la s2, table
  la t0, leaf_one
  sd t0, 0(s2)
  la t0, leaf_two
  sd t0, 8(s2)
  la t0, leaf_three
  sd t0, 16(s2)
  la t0, leaf_two
  sd t0, 24(s2)
  li s0, 0x0123456789abcdef
  li s1, 200
  li s3, 0
  li s4, 0
8:
  XORSHIFT(s0, t0)
  andi t1, s0, 3
  slli t2, t1, 3
  add t2, t2, s2
  ld t3, 0(t2)
  li a0, 0
  jalr ra, 0(t3)
  add s3, s3, a0
  // Add what the target adds
  andi t4, t1, 1
  srli t5, t1, 1
  xori t6, t4, 1
  and t6, t6, t5
  slli t6, t6, 1
  add t6, t6, t4
  addi t6, t6, 1
  add s4, s4, t6
  addi s1, s1, -1
  bnez s1, 8b
  FAIL_IF_NE(s3, s4)

  // Swap coroutines through x1 and x5
  li TESTNUM, 9
  la s2, order
  li s3, 0
  la t0, coroutine
  jalr ra, 0(t0)
  li t1, 10
  sb t1, 0(s2)
  addi s2, s2, 1
  jalr ra, 0(t0)
  li t1, 11
  sb t1, 0(s2)
  addi s2, s2, 1
  jalr ra, 0(t0)
  la s2, order
  ld a0, 0(s2)
  CHECK(a0, 0x000000030b020a01)

  // Abandon a deep call chain
  li TESTNUM, 10
  la s7, 9f
  mv s8, sp
  li a0, 12
  call dive
9:
  mv sp, s8
  li a0, 5
  call sum_down
  CHECK(a0, 15)
  li a0, 3
  call sum_c
  CHECK(a0, 6)

  // Vary the trip count
  li TESTNUM, 11
  li s1, 1
  li s3, 0
  li s4, 0
10:
  mv t1, s1
11:
  add s3, s3, t1
  addi t1, t1, -1
  bnez t1, 11b
  addi s1, s1, 1
  andi t2, s1, 7
  bnez t2, 12f
  addi s1, s1, -5
12:
  li t3, 60
  addi s4, s4, 1
  blt s4, t3, 10b
  CHECK(s3, 915)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  // Count committed calls in s5
leaf_add:
  addi s5, s5, 1
  ret

leaf_one:
  addi a0, a0, 1
  ret

leaf_two:
  addi a0, a0, 2
  ret

leaf_three:
  addi a0, a0, 3
  ret

  // Sum a0 down to 1
sum_down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 0(sp)
  sd a0, 8(sp)
  addi a0, a0, -1
  call sum_down
  ld t0, 8(sp)
  add a0, a0, t0
  ld ra, 0(sp)
  addi sp, sp, 16
1:
  ret

  // Sum with compressed jumps
sum_c:
  beqz a0, 1f
  c.addi sp, -16
  c.sdsp ra, 0(sp)
  c.sdsp a0, 8(sp)
  c.addi a0, -1
  la t1, sum_c
  c.jalr t1
  c.ldsp t0, 8(sp)
  c.add a0, t0
  c.ldsp ra, 0(sp)
  c.addi16sp sp, 16
1:
  c.jr ra

  // Skip one instruction on return
skip_return:
  addi ra, ra, 4
  ret

  // Record 1, 2 and 3 in turn
coroutine:
  li t1, 1
  sb t1, 0(s2)
  addi s2, s2, 1
  jalr t0, 0(ra)
  li t1, 2
  sb t1, 0(s2)
  addi s2, s2, 1
  jalr t0, 0(ra)
  li t1, 3
  sb t1, 0(s2)
  addi s2, s2, 1
  jalr x0, 0(ra)

  // Dive a0 calls deep, leave by s7
dive:
  addi sp, sp, -16
  sd ra, 0(sp)
  beqz a0, 1f
  addi a0, a0, -1
  call dive
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
1:
  jr s7
