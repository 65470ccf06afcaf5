// A load younger than the blocking load waits on its own failing read at runahead entry
#include "jc_test.h"

// The blocking line is in the L2 model's fixed-latency window and reads without an error. The
// younger load's line is in the one-shot error window, and its first read fails while the
// hart runs ahead. The blocking load is the only one that commits before the younger load,
// so the younger load is the one that takes the fault, with runahead on or off.
#define SLOW_LINE (0x80410000 + JC_HART * 0x80)
#define ERR_LINE (0x80420000 + JC_HART * 0x80)
#define CAUSE_LOAD_ACCESS 5

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s0, SLOW_LINE
  li s1, ERR_LINE
  li a1, 0x5a5a

  li TESTNUM, 1
  CLEAR_TRAP
  .globl ra_block_loads
ra_block_loads:
  ld a0, 0(s0)
young_load:
  ld a1, 0(s1)
  .globl ra_block_loads_end
ra_block_loads_end:
  CHECK_TRAP(young_load, CAUSE_LOAD_ACCESS, ERR_LINE)
  CHECK(a0, 0)
  CHECK(a1, 0x5a5a)

  // The line now reads without an error
  li TESTNUM, 2
  CLEAR_TRAP
  ld a2, 8(s1)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a2, 0)
  PASS
