// Trap delegation, supervisor CSR views and supervisor interrupts
#include "priv_test.h"

#define MIP_SSIP 0x2
#define MIP_STIP 0x20
#define MIP_MTIP 0x80
#define MIP_SEIP 0x200

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Writable bits of medeleg and mideleg
  li TESTNUM, 1
  li t0, 0xffff
  csrw medeleg, t0
  csrr a0, medeleg
  CHECK(a0, 0xb3fe)
  li t0, -1
  csrw mideleg, t0
  csrr a0, mideleg
  CHECK(a0, 0x222)
  csrw medeleg, zero
  csrw mideleg, zero

  // sstatus shows the supervisor fields of mstatus only
  li TESTNUM, 2
  li t0, -1
  csrw sstatus, t0
  csrr a0, sstatus
  CHECK(a0, 0x80000002000c6122)
  csrr a0, mstatus
  li t0, MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPRV | MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR
  and a0, a0, t0
  CHECK(a0, 0)
  csrw sstatus, zero
  csrr a0, sstatus
  CHECK(a0, 0x200000000)

  // sie and sip show and write the delegated bits of mie and mip
  li TESTNUM, 3
  li t0, 0x222
  csrw mideleg, t0
  li t0, -1
  csrw mie, t0
  csrr a0, sie
  CHECK(a0, 0x222)
  csrw sie, zero
  csrr a0, mie
  CHECK(a0, 0x888)
  li t0, MIP_STIP
  csrw mideleg, t0
  li t0, -1
  csrw sie, t0
  csrr a0, mie
  CHECK(a0, 0x8a8)
  csrw mie, zero
  li t0, MIP_SSIP | MIP_STIP
  csrw mip, t0
  li t0, MIP_SSIP
  csrw mideleg, t0
  csrr a0, sip
  CHECK(a0, MIP_SSIP)
  csrw sip, zero
  csrr a0, mip
  andi a0, a0, MIP_SSIP | MIP_STIP
  CHECK(a0, MIP_STIP)
  csrw mideleg, zero
  li t0, MIP_SSIP
  csrw sip, t0
  csrr a0, mip
  andi a0, a0, MIP_SSIP | MIP_STIP
  CHECK(a0, MIP_STIP)
  csrw mip, zero

  // Delegated exceptions from U mode go to S mode
  li TESTNUM, 4
  li t0, (1 << 2) | (1 << 3) | (1 << 4) | (1 << 8)
  csrw medeleg, t0
  li t0, MSTATUS_SIE
  csrs mstatus, t0
  MRET_TO(PRV_U, del_u)
del_u:
del_u_illegal:
  csrr a0, sscratch
  CHECK(TRAP_CAUSE, 2)
  la t0, del_u_illegal
  FAIL_IF_NE(TRAP_EPC, t0)
  andi t0, TRAP_STATUS, MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE
  CHECK(t0, MSTATUS_SPIE)
  CLEAR_TRAP
del_u_ebreak:
  ebreak
  CHECK(TRAP_CAUSE, 3)
  la t0, del_u_ebreak
  FAIL_IF_NE(TRAP_EPC, t0)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP
  la a1, del_data
  addi a1, a1, 2
del_u_misaligned:
  lw a0, 0(a1)
  CHECK(TRAP_CAUSE, 4)
  FAIL_IF_NE(TRAP_TVAL, a1)
  CLEAR_TRAP
del_u_ecall:
  ecall
  CHECK_TRAP_AT(del_u_ecall, 0, 8, 0)
  CLEAR_TRAP

  // An exception that medeleg does not name goes to M mode
  li TESTNUM, 5
  li a1, 1
  slli a1, a1, 41
del_u_access:
  ld a0, 0(a1)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a1)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, 0)
  CLEAR_TRAP

  // U mode reaches S mode through a delegated ECALL, and S mode keeps its own exceptions
  li TESTNUM, 6
  TO_S
  CLEAR_TRAP
del_s_illegal:
  csrr a0, mscratch
  CHECK(TRAP_CAUSE, 2)
  andi t0, TRAP_STATUS, MSTATUS_SPP
  CHECK(t0, MSTATUS_SPP)
  CLEAR_TRAP
del_s_ecall:
  ecall
  CHECK_TRAP_AT(del_s_ecall, 0, 9, 0)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, PRV_S << 11)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP

  // ECALL from S mode delegated to S mode, and exceptions in M mode stay in M mode
  li TESTNUM, 7
  li t0, 1 << 9
  csrw medeleg, t0
m_illegal:
  csrr a0, 0x7c0
  CHECK_ILLEGAL(m_illegal)
  MRET_TO(PRV_S, del_s9)
del_s9:
del_s9_ecall:
  ecall
  CHECK_TRAP_AT(del_s9_ecall, 0, 9, 0)
  andi t0, TRAP_STATUS, MSTATUS_SPP
  CHECK(t0, MSTATUS_SPP)
  CLEAR_TRAP
  TO_M_ILLEGAL
  CLEAR_TRAP
  csrw medeleg, zero

  // A delegated interrupt is never taken in M mode and always in U mode
  li TESTNUM, 8
  li t0, MIP_SSIP
  csrw mideleg, t0
  csrw mie, t0
  csrs mip, t0
  nop
  CHECK_NO_TRAP
  li t0, MSTATUS_SIE
  csrc mstatus, t0
  MRET_TO(PRV_U, irq_u)
irq_u:
  nop
  li t0, 0x8000000000000001
  FAIL_IF_NE(TRAP_CAUSE, t0)
  la t0, irq_u
  FAIL_IF_NE(TRAP_EPC, t0)
  CHECK(TRAP_TVAL, 0)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP

  // In S mode a delegated interrupt waits for SIE
  li TESTNUM, 9
  li t0, MIP_SSIP
  csrw mie, t0
  MRET_TO(PRV_S, irq_s)
irq_s:
  nop
  nop
  CHECK_NO_TRAP
  csrsi sstatus, MSTATUS_SIE
irq_s_taken:
  nop
  li t0, 0x8000000000000001
  FAIL_IF_NE(TRAP_CAUSE, t0)
  la t0, irq_s_taken
  FAIL_IF_NE(TRAP_EPC, t0)
  andi t0, TRAP_STATUS, MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE
  CHECK(t0, MSTATUS_SPP | MSTATUS_SPIE)
  CLEAR_TRAP
  csrci sstatus, MSTATUS_SIE
  TO_M
  CLEAR_TRAP
  csrw mip, zero

  // An interrupt that mideleg does not name is taken to M mode from S mode whatever MIE says
  li TESTNUM, 10
  li t0, MIP_STIP
  csrw mie, t0
  csrs mip, t0
  MRET_TO(PRV_S, irq_m)
irq_m:
  nop
  li t0, 0x8000000000000005
  FAIL_IF_NE(TRAP_CAUSE, t0)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, PRV_S << 11)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  csrw mip, zero

  // Interrupts taken to M mode come first, then the delegated ones through a vectored stvec
  li TESTNUM, 11
  la t0, s_vector
  ori t0, t0, 1
  csrw stvec, t0
  li t0, MIP_SSIP | MIP_SEIP
  csrw mideleg, t0
  csrs mip, t0
  li t0, MIP_SSIP | MIP_SEIP | MIP_MTIP
  csrw mie, t0
  MRET_TO(PRV_U, irq_prio)
irq_prio:
  nop
  nop
  nop
  li t0, 0x8000000000000001
  FAIL_IF_NE(TRAP_CAUSE, t0)
  csrr a0, mip
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  csrr a0, mie
  andi a0, a0, MIP_SSIP | MIP_SEIP
  CHECK(a0, 0)
  csrw mie, zero
  csrw mip, zero
  csrw mideleg, zero
  la t0, priv_s_trap
  csrw stvec, t0

  PASS

  // S-mode vector table, each entry goes to the common handler
  .align 6
s_vector:
  .rept 16
  j priv_s_trap
  .endr

  PRIV_HANDLERS

  .data
  .align 3
del_data:
  .dword 0x0123456789abcdef
