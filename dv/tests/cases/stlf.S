// Store-to-load forwarding, partial overlaps and ordering replays
#include "jc_test.h"

#define PATTERN 0x8899aabbccddeeff
#define STORED 0xf1e2d3c4b5a69788

// Mask of n bytes
// The shift is split in two, so that n = 8 stays inside 64 bits.
#define BYTES_MASK(n) ((((1 << (4 * (n))) << (4 * (n)))) - 1)

// Word after the store
#define WORD(ssize, soff) \
  ((PATTERN & ~(BYTES_MASK(ssize) << (8 * (soff)))) | ((STORED & BYTES_MASK(ssize)) << (8 * (soff))))

// Loaded field, zero-extended
#define FIELD(ssize, soff, lsize, loff) ((WORD(ssize, soff) >> (8 * (loff))) & BYTES_MASK(lsize))

// Loaded field, sign-extended
#define SFIELD(ssize, soff, lsize, loff) \
  ((FIELD(ssize, soff, lsize, loff) ^ (1 << (8 * (lsize) - 1))) - (1 << (8 * (lsize) - 1)))

  // Store, load and compare
  .macro CASE st, ssize, soff, ld, lsize, loff, sign, hot
  .pushsection .data
  .align 3
9997:
  .dword PATTERN
  .popsection
  la a0, 9997b
  .if \hot
  li t0, PATTERN
  sd t0, 0(a0)
  .endif
  li t1, STORED
  \st t1, \soff(a0)
  \ld t2, \loff(a0)
  .if \sign
  li t3, SFIELD(\ssize, \soff, \lsize, \loff)
  .else
  li t3, FIELD(\ssize, \soff, \lsize, \loff)
  .endif
  FAIL_IF_NE(t2, t3)
  .endm

  // Load every aligned field
  .macro LOADS st, ssize, soff, hot
  addi TESTNUM, TESTNUM, 1
  .irp loff, 0, 1, 2, 3, 4, 5, 6, 7
  CASE \st, \ssize, \soff, lb, 1, \loff, 1, \hot
  CASE \st, \ssize, \soff, lbu, 1, \loff, 0, \hot
  .endr
  .irp loff, 0, 2, 4, 6
  CASE \st, \ssize, \soff, lh, 2, \loff, 1, \hot
  CASE \st, \ssize, \soff, lhu, 2, \loff, 0, \hot
  .endr
  .irp loff, 0, 4
  CASE \st, \ssize, \soff, lw, 4, \loff, 1, \hot
  CASE \st, \ssize, \soff, lwu, 4, \loff, 0, \hot
  .endr
  CASE \st, \ssize, \soff, ld, 8, 0, 0, \hot
  .endm

  // Store every aligned field
  .macro STORES hot
  .irp soff, 0, 1, 2, 3, 4, 5, 6, 7
  LOADS sb, 1, \soff, \hot
  .endr
  .irp soff, 0, 2, 4, 6
  LOADS sh, 2, \soff, \hot
  .endr
  .irp soff, 0, 4
  LOADS sw, 4, \soff, \hot
  .endr
  LOADS sd, 8, 0, \hot
  .endm

  .data
  .align 6
late_buf:
  .space 64
  .align 6
pointers:
  .dword 0, 0, 0, 0, 0, 0, 0, 0

  .text
  .globl main
main:
  // Forward into missing lines
  li TESTNUM, 0
  STORES 0

  // Forward from two stores
  li TESTNUM, 100
  STORES 1

  // Replay a load that passed a late store
  li TESTNUM, 200
  la s0, late_buf
  li s1, 96
  li s2, 1
  li s3, 0
  sd zero, 0(s0)
  sd zero, 8(s0)
1:
  // Pick offset 0 or 8
  li t0, 3
  remu t1, s1, t0
  seqz t1, t1
  slli t1, t1, 3
  divu t1, t1, s2
  divu t1, t1, s2
  add t2, s0, t1
  slli t3, s1, 32
  or t3, t3, s1
  sd t3, 0(t2)
  ld t4, 0(s0)
  // Track the word at offset 0
  snez t5, t1
  addi t5, t5, -1
  and t6, t3, t5
  not t5, t5
  and s4, s3, t5
  or s3, s4, t6
  FAIL_IF_NE(t4, s3)
  addi s1, s1, -1
  bnez s1, 1b

  // Replay on a late byte store
  li TESTNUM, 201
  li s1, 64
  li t0, -1
  sd t0, 16(s0)
  li s3, -1
2:
  andi t1, s1, 7
  divu t1, t1, s2
  divu t1, t1, s2
  add t2, s0, t1
  sb s1, 16(t2)
  ld t4, 16(s0)
  // Merge the byte into s3
  slli t5, t1, 3
  li t6, 0xff
  sll t6, t6, t5
  not t6, t6
  and s3, s3, t6
  andi a1, s1, 0xff
  sll a1, a1, t5
  or s3, s3, a1
  FAIL_IF_NE(t4, s3)
  addi s1, s1, -1
  bnez s1, 2b

  // Store through a loaded pointer
  li TESTNUM, 202
  la s5, pointers
  addi t0, s0, 32
  sd t0, 0(s5)
  addi t0, s0, 40
  sd t0, 8(s5)
  fence rw, rw
  li s1, 32
  li t0, 0x5555
  sd t0, 32(s0)
  li t0, 0x6666
  sd t0, 40(s0)
3:
  andi t1, s1, 1
  slli t1, t1, 3
  add t1, t1, s5
  ld t2, 0(t1)
  sw s1, 0(t2)
  lw t4, 32(s0)
  lw t5, 40(s0)
  // Check the written offset
  andi t1, s1, 1
  bnez t1, 4f
  FAIL_IF_NE(t4, s1)
  j 5f
4:
  FAIL_IF_NE(t5, s1)
5:
  addi s1, s1, -1
  bnez s1, 3b

  // Cover a load with two stores
  li TESTNUM, 203
  li t0, 0x11112222
  li t1, 0x33334444
  sw t0, 48(s0)
  sw t1, 52(s0)
  ld t2, 48(s0)
  CHECK(t2, 0x3333444411112222)
  sh t0, 50(s0)
  lw t3, 48(s0)
  CHECK(t3, 0x22222222)
  sb t1, 55(s0)
  ld t2, 48(s0)
  CHECK(t2, 0x4433444422222222)

  PASS
