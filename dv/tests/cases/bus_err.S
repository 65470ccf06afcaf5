// Bus errors on fetches and loads
#include "jc_test.h"

// Error windows of the L2 model
#define SLVERR_BASE 0x80400000
#define DECERR_BASE 0x80401000

// Error mode flag
// The run on the core starts mtime with bit 62 set to say that the windows answer with errors. Built
// with JC_WINDOWS_UNMAPPED, the program expects the errors always and leaves the windows empty, so that
// Spike can run it with no memory there.
#define ERROR_MODE s3

// Check a load's fault
#define EXPECT_LOAD_FAULT(label, addr_reg) \
  beqz ERROR_MODE, 9996f;                  \
  CHECK(TRAP_CAUSE, 5);                    \
  la t5, label;                            \
  FAIL_IF_NE(TRAP_EPC, t5);                \
  FAIL_IF_NE(TRAP_TVAL, addr_reg);         \
  j 9995f;                                 \
9996:                                      \
  CHECK(TRAP_CAUSE, -1);                   \
9995:

// Check a fetch's fault
#define EXPECT_FETCH_FAULT(epc_reg, tval_reg, before, result) \
  beqz ERROR_MODE, 9996f;                             \
  CHECK(TRAP_CAUSE, 1);                               \
  FAIL_IF_NE(TRAP_EPC, epc_reg);                      \
  FAIL_IF_NE(TRAP_TVAL, tval_reg);                    \
  CHECK(a0, before);                                  \
  j 9995f;                                            \
9996:                                                 \
  CHECK(TRAP_CAUSE, -1);                              \
  CHECK(a0, result);                                  \
9995:

  .data
  .align 6
good:
  .dword 0x0102030405060708, 0x1112131415161718

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  call jc_use_trap_handler
#ifdef JC_WINDOWS_UNMAPPED
  li ERROR_MODE, 1
#else
  rdtime t0
  srli t0, t0, 62
  andi ERROR_MODE, t0, 1
#endif
  li s0, SLVERR_BASE
  li s1, DECERR_BASE
  la s2, good

  // Load from both windows
  li TESTNUM, 1
  CLEAR_TRAP
  addi a1, s0, 0x100
10:
  ld a0, 0(a1)
  EXPECT_LOAD_FAULT(10b, a1)
  li TESTNUM, 2
  CLEAR_TRAP
  addi a1, s1, 0x208
11:
  lw a0, 0(a1)
  EXPECT_LOAD_FAULT(11b, a1)
  li TESTNUM, 3
  CLEAR_TRAP
  addi a1, s0, 0x7c3
12:
  lbu a0, 0(a1)
  EXPECT_LOAD_FAULT(12b, a1)

  // Fault behind a miss
  li TESTNUM, 4
  CLEAR_TRAP
  ld t0, 8(s2)
  li t1, 3
  divu t2, t0, t1
  addi a1, s1, 0x400
13:
  lhu a0, 0(a1)
  EXPECT_LOAD_FAULT(13b, a1)
  li t3, 0x1112131415161718 / 3
  FAIL_IF_NE(t2, t3)

  // Hide a load on a wrong path
  li TESTNUM, 5
  li s4, 24
  li s5, 1
  addi a1, s0, 0x700
1:
  CLEAR_TRAP
  divu t0, s4, s5
  divu t0, t0, s5
  bnez t0, 2f
  ld a0, 0(a1)
2:
  CHECK(TRAP_CAUSE, -1)
  addi s4, s4, -1
  bnez s4, 1b
  li TESTNUM, 6
  CLEAR_TRAP
14:
  ld a0, 8(a1)
  addi a2, a1, 8
  EXPECT_LOAD_FAULT(14b, a2)

  // Load good memory
  li TESTNUM, 7
  ld a0, 0(s2)
  CHECK(a0, 0x0102030405060708)

  // Fetch from both windows
  li TESTNUM, 8
  CLEAR_TRAP
  la TRAP_RESUME, 3f
  li a0, 0
  la t0, func_slverr
  jalr ra, 0(t0)
3:
  EXPECT_FETCH_FAULT(t0, t0, 0, 5)
  li TESTNUM, 9
  CLEAR_TRAP
  la TRAP_RESUME, 4f
  li a0, 0
  la t0, func_decerr
  jalr ra, 0(t0)
4:
  EXPECT_FETCH_FAULT(t0, t0, 0, 6)

  // Fetch a straddling instruction
  li TESTNUM, 10
  CLEAR_TRAP
  la TRAP_RESUME, 5f
  li a0, 0
  la t0, func_straddle
  jalr ra, 0(t0)
5:
  la t1, straddle_insn
  li t2, SLVERR_BASE
  EXPECT_FETCH_FAULT(t1, t2, 7, 7)

  // Run good code again
  li TESTNUM, 11
  li a0, 0
  call good_func
  CHECK(a0, 9)
  ld a0, 8(s2)
  CHECK(a0, 0x1112131415161718)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

good_func:
  li a0, 9
  ret

  // Code at SLVERR_BASE - 64
  .section .errwin, "ax"
  .option push
  .option norvc
  .option norelax
  .skip 32
func_straddle:
  li a0, 7
  j straddle_insn
  .skip 22
  // Split jal zero, 4
straddle_insn:
  .hword 0x006f
#ifdef JC_WINDOWS_UNMAPPED
  .option pop
  .set func_slverr, SLVERR_BASE + 64
  .set func_decerr, DECERR_BASE + 64
#else
  .hword 0x0040
  ret
  .skip 64 - 6
  // SLVERR_BASE + 64
func_slverr:
  li a0, 5
  ret
  .skip 4096 - 8
  // DECERR_BASE + 64
func_decerr:
  li a0, 6
  ret
  .option pop
#endif
