// Loads and stores below 0x8000_0000
#include "jc_test.h"

  .text
  .globl main
main:
  // Load values come from the device, so they are only moved, never checked
  li s0, 0x0200bff8
  ld a0, 0(s0)
  lw a1, 0(s0)
  lhu a2, 4(s0)
  li a0, 0
  li a1, 0
  li a2, 0

  // Stores leave the hart with their address and data
  li s1, 0x02004000
  li a3, -1
  sd a3, 0(s1)
  li a3, 0x12345678
  sw a3, 4(s1)
  li a3, -1
  sd a3, 0(s1)

  // I/O is not executable
  li TESTNUM, 1
  call jc_use_trap_handler
  CLEAR_TRAP
  la TRAP_RESUME, 1f
  li t0, 0x00010000
  jalr ra, 0(t0)
1:
  CHECK(TRAP_CAUSE, 1)
  CHECK(TRAP_TVAL, 0x00010000)

  PASS
