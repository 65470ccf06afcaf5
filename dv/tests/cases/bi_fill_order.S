// Two loads of one word in program order never see a newer version and then an older one,
// while the L2 takes the line back after each of its fills and writes a new version into it
#include "jc_test.h"

#ifndef ITERATIONS
#define ITERATIONS 1500
#endif

// Failure codes: the kind in the low four bits and the iteration above them
#define BACK_WORD0_ACROSS 1
#define BACK_WORD0 2
#define BACK_WORD1_ACROSS 3
#define BACK_WORD1 4

  .text
  .globl main
main:
  la tp, taken_line
  li s7, 0
  li s8, 1
  li s2, 0
  li s5, ITERATIONS
  li s3, 0
  li s4, 0

  // The older load of each word waits for two divides, so the younger one reads the line first
loop:
  div t1, s7, s8
  div t1, t1, s8
  add t2, tp, t1
  ld a0, 0(t2)
  ld a1, 0(tp)
  ld a2, 8(t2)
  ld a3, 8(tp)

  // No load returns an older version than the last load of its word
  li t3, BACK_WORD0_ACROSS
  bltu a0, s3, back
  li t3, BACK_WORD0
  bltu a1, a0, back
  li t3, BACK_WORD1_ACROSS
  bltu a2, s4, back
  li t3, BACK_WORD1
  bltu a3, a2, back
  mv s3, a1
  mv s4, a3
  addi s2, s2, 1
  bltu s2, s5, loop
  PASS

back:
  slli TESTNUM, s2, 4
  or TESTNUM, TESTNUM, t3
  j jc_fail

  // Version 0 of the line, as the L2 model writes each version: the version in the upper
  // word, and four bytes of version plus 16 times the word index plus the byte index
  .section .taken, "aw", @progbits
  .align 6
  .globl jc_shared
jc_shared:
taken_line:
  .dword 0x0000000003020100, 0x0000000013121110, 0x0000000023222120, 0x0000000033323130
  .dword 0x0000000043424140, 0x0000000053525150, 0x0000000063626160, 0x0000000073727170
  .globl jc_shared_end
jc_shared_end:
