// A load that blocks the ROB head on a line whose read fails takes a load access fault
#include "jc_test.h"

// Lines of the L2 model's error window, two a hart. With RA_ONCE only the first read of each
// line fails, so the load after the fault reads the line again and gets its data. With RA_FENCE
// a FENCE RW,RW comes before each load. The load may issue before the fence commits, and the
// fence's commit flush then kills it. If its failed read ends before the load fetched again
// looks the line up, no instruction takes the error and the load reads the line again, which
// with RA_ONCE returns the data (interface, Bus errors).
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
#ifdef RA_FENCE
  fence rw, rw
#endif
load_1:
  ld a0, 0(s0)
#ifdef RA_FENCE
  li t6, -1
  bne TRAP_CAUSE, t6, 1f
  CHECK(a0, 0)
  j 2f
1:
#endif
  CHECK_TRAP(load_1, CAUSE_LOAD_ACCESS, ERR_LINES)
  CHECK(a0, 0x5a5a)
2:
  li TESTNUM, 2
  CLEAR_TRAP
#ifdef RA_FENCE
  fence rw, rw
#endif
load_2:
  ld a1, 64(s0)
  .globl ra_block_loads_end
ra_block_loads_end:
#ifdef RA_FENCE
  li t6, -1
  bne TRAP_CAUSE, t6, 3f
  CHECK(a1, 0)
  j 4f
3:
#endif
  CHECK_TRAP(load_2, CAUSE_LOAD_ACCESS, ERR_LINES + 64)
4:

#ifdef RA_ONCE
  // The line now reads without an error
  li TESTNUM, 3
  CLEAR_TRAP
  ld a2, 8(s0)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a2, 0)
#endif
  PASS
