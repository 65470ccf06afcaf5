// Blocking loads refetched after an exit on RA_CTRL.EN cleared just before their failing fill
#include "jc_test.h"

// Each pass loads from a new line whose first read alone fails. The testbench clears
// RA_CTRL.EN of hart 0 a little earlier before each fill, so the refetched load looks the line
// up at a different distance from the failed last beat on every pass.
#define NEAR_LINES (0x80430000 + JC_HART * 0x1000)
#define NEAR_PASSES 32
#define CAUSE_LOAD_ACCESS 5

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s0, NEAR_LINES
  li s1, NEAR_PASSES
  li TESTNUM, 1

near_pass:
  CLEAR_TRAP
  li a0, 0x5a5a
  .globl ra_block_loads
ra_block_loads:
near_load:
  ld a0, 0(s0)
  .globl ra_block_loads_end
ra_block_loads_end:
  CHECK(TRAP_CAUSE, CAUSE_LOAD_ACCESS)
  la t5, near_load
  FAIL_IF_NE(TRAP_EPC, t5)
  FAIL_IF_NE(TRAP_TVAL, s0)
  CHECK(a0, 0x5a5a)
  addi s0, s0, 64
  addi s1, s1, -1
  addi TESTNUM, TESTNUM, 1
  bnez s1, near_pass
  PASS
