// Machine-mode exceptions, MRET and a software interrupt
#include "jc_test.h"

// Run one instruction that must trap and check cause and tval
#define TEST_TRAP(n, cause, tval, ...) \
  li TESTNUM, n;                       \
  CLEAR_TRAP;                          \
9990:                                  \
  __VA_ARGS__;                         \
  CHECK_TRAP(9990b, cause, tval)

  .data
  .align 6
tdata:
  .dword 0x1122334455667788, 0

  .text
  .globl main
main:
  call jc_use_trap_handler
  la s0, tdata
  li s1, 1
  slli s1, s1, 45
  li s2, 1
  slli s2, s2, 40
  li s3, 0xffffffff80000000

  // Environment calls and breakpoints
  TEST_TRAP(1, 11, 0, ecall)
  la s4, 1f
1:
  ebreak
  li TESTNUM, 3
  CHECK(TRAP_CAUSE, 3)
  FAIL_IF_NE(TRAP_TVAL, s4)
  FAIL_IF_NE(TRAP_EPC, s4)
  la s4, 2f
2:
  c.ebreak
  li TESTNUM, 4
  CHECK(TRAP_CAUSE, 3)
  FAIL_IF_NE(TRAP_TVAL, s4)

  // Illegal instructions carry their bits in mtval
  TEST_TRAP(10, 2, 0x0000, .hword 0x0000)
  TEST_TRAP(11, 2, 0x0000000b, .word 0x0000000b)
  TEST_TRAP(12, 2, 0x42000033, .word 0x42000033)
  TEST_TRAP(13, 2, 0x0000701b, .word 0x0000701b)
  TEST_TRAP(14, 2, 0x0200101b, .word 0x0200101b)
  TEST_TRAP(15, 2, 0x00007003, .word 0x00007003)
  TEST_TRAP(16, 2, 0x00004023, .word 0x00004023)
  TEST_TRAP(17, 2, 0x00002063, .word 0x00002063)
  TEST_TRAP(18, 2, 0x00001067, .word 0x00001067)
  TEST_TRAP(19, 2, 0x0000200f, .word 0x0000200f)
  TEST_TRAP(20, 2, 0x7c002573, csrr a0, 0x7c0)
  TEST_TRAP(21, 2, 0xf1451073, csrw mhartid, a0)
  TEST_TRAP(22, 2, 0xc0015073, csrwi cycle, 2)
  TEST_TRAP(23, 2, 0x0000102f, .word 0x0000102f)
  TEST_TRAP(24, 2, 0x1015202f, .word 0x1015202f)
  TEST_TRAP(26, 2, 0x00200073, .word 0x00200073)

  // Reserved compressed encodings
  TEST_TRAP(30, 2, 0x6101, .hword 0x6101)
  TEST_TRAP(31, 2, 0x6081, .hword 0x6081)
  TEST_TRAP(32, 2, 0x2005, .hword 0x2005)
  TEST_TRAP(33, 2, 0x9c41, .hword 0x9c41)
  TEST_TRAP(34, 2, 0x4002, .hword 0x4002)
  TEST_TRAP(35, 2, 0x6002, .hword 0x6002)
  TEST_TRAP(36, 2, 0x8002, .hword 0x8002)
  TEST_TRAP(37, 2, 0x8000, .hword 0x8000)

  // Misaligned loads, stores and atomics
  li TESTNUM, 40 ; CLEAR_TRAP ; lh a0, 1(s0) ; CHECK(TRAP_CAUSE, 4) ; addi t5, s0, 1 ; FAIL_IF_NE(TRAP_TVAL, t5)
  li TESTNUM, 42 ; CLEAR_TRAP ; lw a0, 1(s0) ; CHECK(TRAP_CAUSE, 4) ; addi t5, s0, 1 ; FAIL_IF_NE(TRAP_TVAL, t5)
  li TESTNUM, 44 ; CLEAR_TRAP ; lwu a0, 2(s0) ; CHECK(TRAP_CAUSE, 4)
  li TESTNUM, 45 ; CLEAR_TRAP ; ld a0, 4(s0) ; CHECK(TRAP_CAUSE, 4) ; addi t5, s0, 4 ; FAIL_IF_NE(TRAP_TVAL, t5)
  li TESTNUM, 46 ; CLEAR_TRAP ; lhu a0, 7(s0) ; CHECK(TRAP_CAUSE, 4)
  li TESTNUM, 47 ; CLEAR_TRAP ; sh a0, 3(s0) ; CHECK(TRAP_CAUSE, 6) ; addi t5, s0, 3 ; FAIL_IF_NE(TRAP_TVAL, t5)
  li TESTNUM, 48 ; CLEAR_TRAP ; sw a0, 6(s0) ; CHECK(TRAP_CAUSE, 6)
  li TESTNUM, 49 ; CLEAR_TRAP ; sd a0, 12(s0) ; CHECK(TRAP_CAUSE, 6)
  addi s5, s0, 4
  li TESTNUM, 50 ; CLEAR_TRAP ; lr.d a0, (s5) ; CHECK(TRAP_CAUSE, 4) ; FAIL_IF_NE(TRAP_TVAL, s5)
  li TESTNUM, 51 ; CLEAR_TRAP ; sc.d a0, a1, (s5) ; CHECK(TRAP_CAUSE, 6)
  addi s5, s0, 2
  li TESTNUM, 52 ; CLEAR_TRAP ; amoadd.w a0, a1, (s5) ; CHECK(TRAP_CAUSE, 6) ; FAIL_IF_NE(TRAP_TVAL, s5)
  li TESTNUM, 53 ; CLEAR_TRAP ; lr.w a0, (s5) ; CHECK(TRAP_CAUSE, 4)
  // Memory is unchanged by the trapped stores
  li TESTNUM, 54
  ld a0, 0(s0)
  CHECK(a0, 0x1122334455667788)

  // Access faults above the 40-bit physical address
  li TESTNUM, 60 ; CLEAR_TRAP ; ld a0, 0(s1) ; CHECK(TRAP_CAUSE, 5) ; FAIL_IF_NE(TRAP_TVAL, s1)
  li TESTNUM, 61 ; CLEAR_TRAP ; sb a0, 0(s1) ; CHECK(TRAP_CAUSE, 7) ; FAIL_IF_NE(TRAP_TVAL, s1)
  li TESTNUM, 62 ; CLEAR_TRAP ; lw a0, 0(s2) ; CHECK(TRAP_CAUSE, 5) ; FAIL_IF_NE(TRAP_TVAL, s2)
  li TESTNUM, 63 ; CLEAR_TRAP ; sd a0, 0(s3) ; CHECK(TRAP_CAUSE, 7) ; FAIL_IF_NE(TRAP_TVAL, s3)
  li TESTNUM, 64 ; CLEAR_TRAP ; amoswap.d a0, a1, (s1) ; CHECK(TRAP_CAUSE, 7)
  li TESTNUM, 65 ; CLEAR_TRAP ; lr.d a0, (s2) ; CHECK(TRAP_CAUSE, 5)
  // Misaligned takes priority over the access fault
  addi s5, s1, 1
  li TESTNUM, 66 ; CLEAR_TRAP ; lh a0, 0(s5) ; CHECK(TRAP_CAUSE, 4)

  // Fetch fault at a jump target after the jump commits its link
  li TESTNUM, 70
  CLEAR_TRAP
  la TRAP_RESUME, 3f
  li ra, 0
  jalr ra, 0(s1)
3:
  CHECK(TRAP_CAUSE, 1)
  FAIL_IF_NE(TRAP_EPC, s1)
  FAIL_IF_NE(TRAP_TVAL, s1)
  la t5, 3b
  FAIL_IF_NE(ra, t5)

  // Trap entry and MRET update MIE, MPIE and MPP
  li TESTNUM, 80
  csrsi mstatus, 8
  ecall
  li t5, 0x1888
  and a0, TRAP_STATUS, t5
  CHECK(a0, 0x1880)
  li TESTNUM, 81
  csrr a0, mstatus
  and a0, a0, t5
  CHECK(a0, 0x0088)
  csrci mstatus, 8

  // MRET to M mode with MPIE clear
  li TESTNUM, 82
  la t0, 4f
  csrw mepc, t0
  li t0, 0x1800
  csrs mstatus, t0
  li t0, 0x88
  csrc mstatus, t0
  mret
  j jc_fail
4:
  csrr a0, mstatus
  li t5, 0x1888
  and a0, a0, t5
  CHECK(a0, 0x0080)

  // Vectored mtvec sends exceptions to the base
  li TESTNUM, 90
  la t0, vectors
  ori t0, t0, 1
  csrw mtvec, t0
  CLEAR_TRAP
  ecall
  CHECK(TRAP_CAUSE, 11)

  // A supervisor software interrupt not delegated is taken in M mode at vector 1
  li TESTNUM, 91
  li s4, 0
  csrw mideleg, x0
  csrsi mie, 2
  csrsi mip, 2
  CLEAR_TRAP
  csrsi mstatus, 8
  li TESTNUM, 92
  csrci mstatus, 8
  CHECK(s4, 1)
  li TESTNUM, 93
  CHECK(TRAP_CAUSE, 0x8000000000000001)
  li TESTNUM, 94
  CHECK(TRAP_TVAL, 0)
  csrr a0, mip
  andi a0, a0, 2
  CHECK(a0, 0)

  // WFI retires when an interrupt is pending and enabled in mie, even with MIE clear
  li TESTNUM, 95
  csrsi mip, 2
  wfi
  csrci mip, 2
  csrci mie, 2
  call jc_use_trap_handler

  PASS

  .align 6
  .option push
  .option norvc
vectors:
  j jc_trap_handler
  j ssi_vector
  j jc_fail
  j jc_fail
ssi_vector:
  li s4, 1
  j jc_trap_handler
  .option pop
