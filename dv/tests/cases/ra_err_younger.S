// Younger loads whose demand fills fail while an older load blocks the ROB head
#include "jc_test.h"

// Blocking lines in the L2 model's slow region, lines whose first read alone fails, and lines
// whose every read fails, each hart its own. With YOUNGER_PERSIST the first younger load's
// lines fail on every read too (SLVERR window).
#define SLOW_LINES (0x80580000 + JC_HART * 0x10000)
#ifdef YOUNGER_PERSIST
#define ONCE_LINES (0x80560000 + JC_HART * 0x10000)
#else
#define ONCE_LINES (0x80500000 + JC_HART * 0x10000)
#endif
#define PERSIST_LINES (0x80540000 + JC_HART * 0x10000)
#define CAUSE_LOAD_ACCESS 5
#define GROUPS 6

// One blocking load and two younger independent loads, which miss at once. The first younger
// load's line fails on its first read, the second's on every read. The handler resumes after
// each, so the first load's record is copied before the second traps.
#define GROUP(k)                          \
  li TESTNUM, 10 + (k);                   \
  CLEAR_TRAP;                             \
  ld a0, (k) * 64(s0);                    \
younger_once_##k:                         \
  ld a1, (k) * 64(s1);                    \
  mv a3, TRAP_CAUSE;                      \
  mv a4, TRAP_EPC;                        \
  mv a5, TRAP_TVAL;                       \
younger_persist_##k:                      \
  ld a2, (k) * 64(s2);                    \
  CHECK(a0, 0);                           \
  CHECK(a3, CAUSE_LOAD_ACCESS);           \
  la t3, younger_once_##k;                \
  FAIL_IF_NE(a4, t3);                     \
  addi t3, s1, (k) * 64;                  \
  FAIL_IF_NE(a5, t3);                     \
  CHECK_TRAP(younger_persist_##k, CAUSE_LOAD_ACCESS, PERSIST_LINES + (k) * 64)

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s0, SLOW_LINES
  li s1, ONCE_LINES
  li s2, PERSIST_LINES
  li a1, 0x5a5a
  li a2, 0x5a5a

  .globl ra_block_loads
ra_block_loads:
  GROUP(0)
  GROUP(1)
  GROUP(2)
  GROUP(3)
  GROUP(4)
  GROUP(5)
  .globl ra_block_loads_end
ra_block_loads_end:

  // The younger loads' registers kept their old values across the faults
  li TESTNUM, 20
  CHECK(a1, 0x5a5a)
  CHECK(a2, 0x5a5a)

#ifndef YOUNGER_PERSIST
  // The one-shot lines now read without an error
  li TESTNUM, 21
  CLEAR_TRAP
  ld a1, 0(s1)
  ld a2, 5 * 64(s1)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a1, 0)
  CHECK(a2, 0)
#endif
  PASS
