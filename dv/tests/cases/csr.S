// Machine-mode CSR semantics
#include "jc_test.h"

  .text
  .globl main
main:
  call jc_use_trap_handler

  // Read-modify-write forms return the old value
  li TESTNUM, 1
  li a0, 0x0123456789abcdef
  csrw mscratch, a0
  csrr a1, mscratch
  FAIL_IF_NE(a0, a1)
  li TESTNUM, 2
  li a2, 0xff
  csrrs a1, mscratch, a2
  CHECK(a1, 0x0123456789abcdef)
  csrr a1, mscratch
  CHECK(a1, 0x0123456789abcdff)
  li TESTNUM, 3
  csrrc a1, mscratch, a2
  CHECK(a1, 0x0123456789abcdff)
  csrr a1, mscratch
  CHECK(a1, 0x0123456789abcd00)
  li TESTNUM, 4
  csrrwi a1, mscratch, 0x15
  CHECK(a1, 0x0123456789abcd00)
  li TESTNUM, 5
  csrrsi a1, mscratch, 0x0a
  CHECK(a1, 0x15)
  li TESTNUM, 6
  csrrci a1, mscratch, 0x03
  CHECK(a1, 0x1f)
  li TESTNUM, 7
  csrrs a1, mscratch, x0
  CHECK(a1, 0x1c)
  li TESTNUM, 8
  csrrw x0, mscratch, a2
  csrrc a1, mscratch, x0
  CHECK(a1, 0xff)
  li TESTNUM, 9
  li a3, 0x8000000000000000
  csrrw a1, mscratch, a3
  csrrw a1, mscratch, a1
  CHECK(a1, 0x8000000000000000)

  // mepc keeps bit 0 clear with compressed instructions
  li TESTNUM, 10
  li a0, -1
  csrw mepc, a0
  csrr a1, mepc
  CHECK(a1, 0xfffffffffffffffe)

  // mtvec direct and vectored modes
  li TESTNUM, 11
  la a0, jc_trap_handler
  ori a0, a0, 1
  csrw mtvec, a0
  csrr a1, mtvec
  FAIL_IF_NE(a0, a1)
  call jc_use_trap_handler
  li TESTNUM, 12
  csrr a1, mtvec
  la a0, jc_trap_handler
  FAIL_IF_NE(a0, a1)

  // mcause and mtval hold what software writes
  li TESTNUM, 13
  li a0, 0x8000000000000007
  csrw mcause, a0
  csrr a1, mcause
  FAIL_IF_NE(a0, a1)
  li TESTNUM, 14
  li a0, 0x0000000080001234
  csrw mtval, a0
  csrr a1, mtval
  FAIL_IF_NE(a0, a1)

  // misa says RV64 with I, M, A, C, S and U
  li TESTNUM, 20
  csrr a0, misa
  srli a1, a0, 62
  CHECK(a1, 2)
  li TESTNUM, 21
  li a2, (1 << 0) | (1 << 2) | (1 << 8) | (1 << 12) | (1 << 18) | (1 << 20)
  and a1, a0, a2
  FAIL_IF_NE(a1, a2)

  // Identity
  li TESTNUM, 22
  csrr a0, mhartid
  CHECK(a0, JC_HART)
  // Implementation identity values differ between machines, so they are read without a destination
  csrr x0, mvendorid
  csrr x0, marchid
  csrr x0, mimpid

  // mstatus: SXL and UXL read 2, MPP holds M, S and U
  li TESTNUM, 30
  csrr a0, mstatus
  srli a0, a0, 32
  andi a0, a0, 0xf
  CHECK(a0, 0xa)
  li TESTNUM, 31
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  csrr a0, mstatus
  li t0, 0x1800
  and a0, a0, t0
  CHECK(a0, 0x0800)
  li TESTNUM, 32
  csrc mstatus, t0
  csrr a0, mstatus
  and a0, a0, t0
  CHECK(a0, 0)
  li TESTNUM, 33
  csrs mstatus, t0
  csrr a0, mstatus
  and a0, a0, t0
  CHECK(a0, 0x1800)

  // Delegation registers
  li TESTNUM, 40
  li a0, 1 << 8
  csrw medeleg, a0
  csrr a1, medeleg
  CHECK(a1, 1 << 8)
  li TESTNUM, 41
  li a0, 1 << 11
  csrw medeleg, a0
  csrr a1, medeleg
  CHECK(a1, 0)
  li TESTNUM, 42
  li a0, 0x222
  csrw mideleg, a0
  csrr a1, mideleg
  CHECK(a1, 0x222)
  csrw mideleg, x0

  // mie holds the six standard enables
  li TESTNUM, 43
  li a0, -1
  csrw mie, a0
  csrr a1, mie
  li a2, 0xaaa
  and a1, a1, a2
  CHECK(a1, 0xaaa)
  csrw mie, x0
  csrr a1, mie
  CHECK(a1, 0)

  // mip software bits for the supervisor level
  li TESTNUM, 44
  csrsi mip, 2
  csrr a1, mip
  andi a1, a1, 2
  CHECK(a1, 2)
  li TESTNUM, 45
  li a0, 0x20
  csrs mip, a0
  csrr a1, mip
  andi a1, a1, 0x22
  CHECK(a1, 0x22)
  csrw mip, x0
  csrr a1, mip
  andi a1, a1, 0x222
  CHECK(a1, 0)

  // mcounteren enables for cycle, time and instret
  li TESTNUM, 46
  li a0, 7
  csrw mcounteren, a0
  csrr a1, mcounteren
  andi a1, a1, 7
  CHECK(a1, 7)

  // Counters count up
  li TESTNUM, 50
  rdcycle a0
  nop
  nop
  rdcycle a1
  bgeu a0, a1, 8f
  li TESTNUM, 51
  rdinstret a0
  nop
  rdinstret a1
  bgeu a0, a1, 8f
  li TESTNUM, 52
  rdtime a0
  rdtime a1
  bltu a1, a0, 8f
  li TESTNUM, 53
  csrr a0, mcycle
  csrr a1, minstret
  li TESTNUM, 54
  li a0, 1000
  csrw minstret, a0
  csrr a1, minstret
  sub a1, a1, a0
  sltiu a1, a1, 2
  CHECK(a1, 1)

  // Reading a read-only CSR with a zero source register does not trap
  li TESTNUM, 60
  CLEAR_TRAP
  csrrs a0, mhartid, x0
  csrrsi a0, mvendorid, 0
  csrrc a0, cycle, x0
  CHECK(TRAP_CAUSE, -1)

  PASS
8:
  j jc_fail
