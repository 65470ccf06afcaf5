// A load that blocks the ROB head on a line whose read fails takes a load access fault
#include "jc_test.h"

// Lines of the L2 model's error window, two a hart. With RA_ONCE only the first read of each
// line fails, so the load after the fault reads the line again and gets its data.
#define ERR_LINES (0x80400000 + JC_HART * 0x80)
#define CAUSE_LOAD_ACCESS 5

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s0, ERR_LINES
  li a0, 0x5a5a

  // Each load waits at the head on its failing read, long enough for an entry decision
  li TESTNUM, 1
  CLEAR_TRAP
  .globl ra_block_loads
ra_block_loads:
load_1:
  ld a0, 0(s0)
  CHECK_TRAP(load_1, CAUSE_LOAD_ACCESS, ERR_LINES)
  CHECK(a0, 0x5a5a)
  li TESTNUM, 2
  CLEAR_TRAP
load_2:
  ld a1, 64(s0)
  .globl ra_block_loads_end
ra_block_loads_end:
  CHECK_TRAP(load_2, CAUSE_LOAD_ACCESS, ERR_LINES + 64)

#ifdef RA_ONCE
  // The line now reads without an error
  li TESTNUM, 3
  CLEAR_TRAP
  ld a2, 8(s0)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a2, 0)
#endif
  PASS
