// An I/O load reached by a hart in runahead
#include "jc_test.h"

#define DEV_BASE 0x02006100

  .option norvc
  .text
  .globl main
main:
  la s1, slow_line
  li s0, DEV_BASE
  li t0, 0x0a0b0c0d0e0f1011
  sd t0, 0(s0)
  fence iorw, iorw

  // The load of the slow line blocks at the ROB head and the hart runs ahead. The I/O load
  // waits for a divide chain, so it is reached in the period, where it must complete INV
  // without a read on AXI. After the exit it is read once and returns the device's value.
  li TESTNUM, 1
  li t2, 1000003
  li t3, 7
  .globl ra_block_load
ra_block_load:
  ld a0, 0(s1)
  div t4, t2, t3
  div t4, t4, t3
  div t4, t4, t3
  div t4, t4, t3
  andi t4, t4, 0
  add t5, s0, t4
  .globl ra_io_load
ra_io_load:
  ld a1, 0(t5)
  addi a2, a1, 1
  addi a3, a2, 1
  addi a4, a3, 1
  li t0, 0x0a0b0c0d0e0f1011
  FAIL_IF_NE(a1, t0)
  CHECK(a0, 0x0102030405060708)

  // Again with a word load and a second block
  li TESTNUM, 2
  ld a0, 64(s1)
  div t4, t2, t3
  div t4, t4, t3
  div t4, t4, t3
  div t4, t4, t3
  andi t4, t4, 0
  add t5, s0, t4
  lw a1, 4(t5)
  addi a2, a1, 1
  CHECK(a1, 0x0a0b0c0d)
  PASS

  .section .held, "aw", @progbits
  .align 6
slow_line:
  .dword 0x0102030405060708, 0, 0, 0, 0, 0, 0, 0
  .dword 0x1112131415161718, 0, 0, 0, 0, 0, 0, 0
