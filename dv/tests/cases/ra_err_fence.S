// Loads behind FENCE RW,RW whose line fails on its first read
#include "jc_test.h"

// Lines whose first read alone fails, and cold lines that the stores ahead of each fence write,
// each hart its own
#define ONCE_LINES (0x80500000 + JC_HART * 0x10000)
#define STORE_LINES (0x80600000 + JC_HART * 0x10000)
#define CAUSE_LOAD_ACCESS 5

// A store to a cold line waits in an MSHR when the fence reaches the head, so the fence waits
// for its fill. The load behind the fence may send its read early. If the fence's flush kills
// it before the failed read ends, the load fetched again reads the line again and returns its
// data, otherwise it takes cause 5 (jc_core interface, Bus errors).
#define STEP(k)                           \
  li TESTNUM, 10 + (k);                   \
  CLEAR_TRAP;                             \
  li a0, 0x5a5a;                          \
  addi t3, s3, 0x100 + (k);               \
  sd t3, (k) * 64(s3);                    \
  fence rw, rw;                           \
after_fence_##k:                          \
  ld a0, (k) * 64(s1);                    \
  li t4, -1;                              \
  bne TRAP_CAUSE, t4, trapped_##k;        \
  CHECK(a0, 0);                           \
  j checked_##k;                          \
trapped_##k:                              \
  CHECK_TRAP(after_fence_##k, CAUSE_LOAD_ACCESS, ONCE_LINES + (k) * 64); \
  CHECK(a0, 0x5a5a);                      \
checked_##k:                              \
  ld a1, (k) * 64(s3);                    \
  addi t3, s3, 0x100 + (k);               \
  FAIL_IF_NE(a1, t3)

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s1, ONCE_LINES
  li s3, STORE_LINES

  .globl ra_block_loads
ra_block_loads:
  STEP(0)
  STEP(1)
  STEP(2)
  STEP(3)
  .globl ra_block_loads_end
ra_block_loads_end:

  // The lines now read without an error
  li TESTNUM, 20
  CLEAR_TRAP
  ld a1, 0(s1)
  ld a2, 3 * 64(s1)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a1, 0)
  CHECK(a2, 0)
  PASS
