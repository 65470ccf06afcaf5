// I/O loads and stores and their order
#include "jc_test.h"

// Device data, status and control registers
#define DEV_DATA 0x02004000
#define DEV_STATUS 0x0200bff8
#define DEV_CTRL 0x02000000

// Drop a device value
// I/O load values differ between platforms, so no later result may depend on them.
#define DROP(r) li r, 0

  .data
  .align 6
mem_word:
  .dword 0x0123456789abcdef, 0, 0, 0

  .text
  .globl main
main:
  li s0, DEV_DATA
  li s1, DEV_STATUS
  li s2, DEV_CTRL
  la s3, mem_word

  // Store and load one register
  li TESTNUM, 1
  li t0, -1
  sd t0, 0(s0)
  ld a0, 0(s0)
  DROP(a0)
  li t0, 0x7654321
  sw t0, 4(s0)
  lw a0, 4(s0)
  lwu a1, 0(s0)
  DROP(a0)
  DROP(a1)
  sh t0, 2(s0)
  lh a0, 2(s0)
  lhu a1, 6(s0)
  DROP(a0)
  DROP(a1)
  sb t0, 7(s0)
  lb a0, 7(s0)
  lbu a1, 1(s0)
  DROP(a0)
  DROP(a1)

  // Store data, load status
  li TESTNUM, 2
  li s4, 24
1:
  li t0, -2
  sd t0, 0(s0)
  ld a0, 0(s1)
  DROP(a0)
  sw zero, 0(s2)
  lw a0, 0(s1)
  DROP(a0)
  addi s4, s4, -1
  bnez s4, 1b

  // Queue eight stores
  li TESTNUM, 3
  li t0, -1
  sd t0, 0(s0)
  sw t0, 0(s0)
  sw t0, 4(s0)
  sh t0, 0(s0)
  sh t0, 6(s0)
  sb t0, 1(s0)
  sb t0, 5(s0)
  sw zero, 0(s2)
  ld a0, 0(s0)
  DROP(a0)

  // Mix cacheable and I/O accesses
  li TESTNUM, 4
  li t1, 0x1111
  sd t1, 0(s3)
  ld a0, 0(s1)
  DROP(a0)
  ld a1, 0(s3)
  CHECK(a1, 0x1111)
  li t1, 0x2222
  sd t1, 8(s3)
  sd t0, 0(s0)
  ld a1, 8(s3)
  CHECK(a1, 0x2222)
  ld a0, 0(s0)
  DROP(a0)
  sd zero, 16(s3)
  ld a1, 16(s3)
  CHECK(a1, 0)

  // Hide loads on a wrong path
  li TESTNUM, 5
  li s4, 40
  li s5, 1
  li s6, 0
2:
  divu t2, s4, s5
  divu t2, t2, s5
  andi t2, t2, 3
  bnez t2, 3f
  ld a0, 0(s0)
  DROP(a0)
  addi s6, s6, 1
3:
  addi s4, s4, -1
  bnez s4, 2b
  CHECK(s6, 10)

  // Fence and miss around I/O
  li TESTNUM, 6
  li t0, -3
  sd t0, 0(s0)
  fence o, i
  ld a0, 0(s0)
  DROP(a0)
  fence io, io
  ld a2, 24(s3)
  sd t0, 0(s0)
  ld a0, 0(s1)
  DROP(a0)
  CHECK(a2, 0)

  // Park the timer compare high
  li t0, -1
  sd t0, 0(s0)
  sw zero, 0(s2)
  fence
  PASS
