// Blocking loads whose line fails once, at several points of the runahead period
#include "jc_test.h"

// Lines in the L2 model's slow region whose first read alone fails, each hart its own. A chain
// of divides ahead of each load delays its arrival at the ROB head, so the error response meets
// it before the entry decision, at it, and at several points of the period.
#define SWEEP_LINES (0x80580000 + JC_HART * 0x10000)
#define CAUSE_LOAD_ACCESS 5

#define DIVIDES(n)     \
  .rept n;             \
  divu t1, t1, t2;     \
  .endr

#define STEP(k, n)                        \
  li TESTNUM, 10 + (k);                   \
  CLEAR_TRAP;                             \
  li a0, 0x5a5a;                          \
  li t1, -1;                              \
  li t2, 1;                               \
  DIVIDES(n);                             \
blocking_##k:                             \
  ld a0, (k) * 64(s0);                    \
  CHECK_TRAP(blocking_##k, CAUSE_LOAD_ACCESS, SWEEP_LINES + (k) * 64); \
  CHECK(a0, 0x5a5a)

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s0, SWEEP_LINES

  .globl ra_block_loads
ra_block_loads:
  STEP(0, 0)
  STEP(1, 1)
  STEP(2, 2)
  STEP(3, 3)
  STEP(4, 4)
  STEP(5, 6)
  STEP(6, 8)
  STEP(7, 12)
  STEP(8, 16)
  STEP(9, 24)
  .globl ra_block_loads_end
ra_block_loads_end:

  // Each line now reads without an error
  li TESTNUM, 30
  CLEAR_TRAP
  ld a1, 0(s0)
  ld a2, 9 * 64(s0)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a1, 0)
  CHECK(a2, 0)
  PASS
