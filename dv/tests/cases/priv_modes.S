// Privilege modes, xRET, ECALL and CSR access rules
#include "priv_test.h"

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // ECALL in M mode
  li TESTNUM, 1
m_ecall:
  ecall
  CHECK_TRAP_AT(m_ecall, 0, 11, 0)
  CLEAR_TRAP

  // MRET to S mode, then ECALL and a machine CSR from S
  li TESTNUM, 2
  MRET_TO(PRV_S, s_entry)
s_entry:
  csrr a0, sstatus
  andi a0, a0, MSTATUS_SPP
  CHECK(a0, 0)
s_ecall:
  ecall
  CHECK_TRAP_AT(s_ecall, 0, 9, 0)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, PRV_S << 11)
  CLEAR_TRAP
s_mcsr:
  csrr a0, mscratch
  CHECK_ILLEGAL(s_mcsr)
s_mret:
  mret
  CHECK_ILLEGAL(s_mret)
  TO_M

  // Back in M mode, where MRET left MPP at U
  li TESTNUM, 3
  CLEAR_TRAP
  csrr a0, mstatus
  li t0, MSTATUS_MPP
  and a0, a0, t0
  CHECK(a0, 0)

  // MRET to U mode, then ECALL and what U mode may not do
  li TESTNUM, 4
  MRET_TO(PRV_U, u_entry)
u_entry:
u_ecall:
  ecall
  CHECK_TRAP_AT(u_ecall, 0, 8, 0)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, 0)
  CLEAR_TRAP
u_scsr:
  csrr a0, sscratch
  CHECK_ILLEGAL(u_scsr)
u_stvec:
  csrw stvec, zero
  CHECK_ILLEGAL(u_stvec)
u_sret:
  sret
  CHECK_ILLEGAL(u_sret)
u_mret:
  mret
  CHECK_ILLEGAL(u_mret)
u_wfi:
  wfi
  CHECK_ILLEGAL(u_wfi)
u_sfence:
  sfence.vma
  CHECK_ILLEGAL(u_sfence)
  TO_M
  CLEAR_TRAP

  // MRET below M clears MPRV, MRET to M keeps it
  li TESTNUM, 5
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  MRET_TO(PRV_S, mprv_s)
mprv_s:
  TO_M
  CLEAR_TRAP
  csrr a0, mstatus
  li t0, MSTATUS_MPRV
  and a0, a0, t0
  CHECK(a0, 0)
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  MRET_TO(PRV_M, mprv_m)
mprv_m:
  csrr a0, mstatus
  li t0, MSTATUS_MPRV
  and a0, a0, t0
  CHECK(a0, MSTATUS_MPRV)
  csrc mstatus, t0

  // MPP written with the reserved value 2 keeps a legal value (U here, which Spike also gives)
  li TESTNUM, 6
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, 2 << 11
  csrs mstatus, t0
  csrr a0, mstatus
  li t0, MSTATUS_MPP
  and a0, a0, t0
  CHECK(a0, 0)
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  csrr a0, mstatus
  and a0, a0, t0
  CHECK(a0, MSTATUS_MPP)

  // SRET to S mode moves SPIE to SIE and clears SPP
  li TESTNUM, 7
  MRET_TO(PRV_S, sret_s)
sret_s:
  li t0, MSTATUS_SIE
  csrc sstatus, t0
  li t0, MSTATUS_SPIE | MSTATUS_SPP
  csrs sstatus, t0
  la t0, sret_s2
  csrw sepc, t0
  sret
sret_s2:
  csrr a0, sstatus
  andi a0, a0, MSTATUS_SIE | MSTATUS_SPIE | MSTATUS_SPP
  CHECK(a0, MSTATUS_SIE | MSTATUS_SPIE)
  li t0, MSTATUS_SIE
  csrc sstatus, t0

  // SRET from S to U, then ECALL from U
  li TESTNUM, 8
  la t0, sret_u
  csrw sepc, t0
  sret
sret_u:
sret_u_ecall:
  ecall
  CHECK_TRAP_AT(sret_u_ecall, 0, 8, 0)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP

  // TSR makes SRET in S mode illegal, TW does the same for WFI
  li TESTNUM, 9
  li t0, MSTATUS_TSR | MSTATUS_TW
  csrs mstatus, t0
  MRET_TO(PRV_S, tsr_s)
tsr_s:
tsr_sret:
  sret
  CHECK_ILLEGAL(tsr_sret)
tw_wfi:
  wfi
  CHECK_ILLEGAL(tw_wfi)
  TO_M
  CLEAR_TRAP
  li t0, MSTATUS_TSR | MSTATUS_TW
  csrc mstatus, t0

  // WFI in S mode without TW retires, woken by a delegated STIP that SIE keeps off
  li TESTNUM, 10
  li t0, MSTATUS_SIE
  csrc mstatus, t0
  li t0, 0x20
  csrw mideleg, t0
  csrs mip, t0
  csrw mie, t0
  MRET_TO(PRV_S, wfi_s)
wfi_s:
  wfi
  CHECK_NO_TRAP
  TO_M
  CLEAR_TRAP
  csrw mie, zero
  csrw mip, zero
  csrw mideleg, zero

  // TVM makes satp and SFENCE.VMA illegal in S mode
  li TESTNUM, 11
  li t0, MSTATUS_TVM
  csrs mstatus, t0
  MRET_TO(PRV_S, tvm_s)
tvm_s:
tvm_satp:
  csrr a0, satp
  CHECK_ILLEGAL(tvm_satp)
tvm_sfence:
  sfence.vma
  CHECK_ILLEGAL(tvm_sfence)
  TO_M
  CLEAR_TRAP
  li t0, MSTATUS_TVM
  csrc mstatus, t0
  MRET_TO(PRV_S, notvm_s)
notvm_s:
  csrr a0, satp
  sfence.vma
  CHECK_NO_TRAP
  CHECK(a0, 0)
  TO_M
  CLEAR_TRAP

  // Read-only CSRs and CSRs that do not exist
  li TESTNUM, 12
ro_mhartid:
  csrw mhartid, zero
  CHECK_ILLEGAL(ro_mhartid)
ro_cycle:
  csrrs a0, cycle, a1
  CHECK_ILLEGAL(ro_cycle)
ro_mvendorid:
  csrrwi a0, mvendorid, 1
  CHECK_ILLEGAL(ro_mvendorid)
  csrrs a0, mimpid, zero
  csrrc a0, mimpid, zero
  CHECK_NO_TRAP
no_pmpcfg1:
  csrr a0, pmpcfg1
  CHECK_ILLEGAL(no_pmpcfg1)
no_hpm:
  csrr a0, hpmcounter3
  CHECK_ILLEGAL(no_hpm)
no_custom:
  csrr a0, 0x7c0
  CHECK_ILLEGAL(no_custom)
  csrr a0, menvcfg
  CHECK(a0, 0)
  li t0, -1
  csrw menvcfg, t0
  csrr a0, menvcfg
  CHECK(a0, 0)
  csrw mcountinhibit, zero
  csrr a0, mcountinhibit
  CHECK(a0, 0)

  // Counters below M mode need mcounteren, and in U mode scounteren as well
  li TESTNUM, 13
  csrw mcounteren, zero
  csrw scounteren, zero
  MRET_TO(PRV_S, cnt_s0)
cnt_s0:
cnt_s0_cycle:
  rdcycle a0
  CHECK_ILLEGAL(cnt_s0_cycle)
cnt_s0_time:
  rdtime a0
  CHECK_ILLEGAL(cnt_s0_time)
cnt_s0_instret:
  rdinstret a0
  CHECK_ILLEGAL(cnt_s0_instret)
  TO_M
  CLEAR_TRAP
  li t0, 7
  csrw mcounteren, t0
  csrr a0, mcounteren
  CHECK(a0, 7)
  li t0, 1
  csrw scounteren, t0
  MRET_TO(PRV_S, cnt_s1)
cnt_s1:
  rdcycle a0
  rdtime a0
  rdinstret a0
  CHECK_NO_TRAP
  csrr a0, scounteren
  CHECK(a0, 1)
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, cnt_u
  csrw sepc, t0
  sret
cnt_u:
  rdcycle a0
  CHECK_NO_TRAP
cnt_u_time:
  rdtime a0
  CHECK_ILLEGAL(cnt_u_time)
  TO_M
  CLEAR_TRAP
  li t0, 2
  csrw mcounteren, t0
  li t0, 7
  csrw scounteren, t0
  MRET_TO(PRV_U, cnt_u2)
cnt_u2:
  rdtime a0
  CHECK_NO_TRAP
cnt_u2_cycle:
  rdcycle a0
  CHECK_ILLEGAL(cnt_u2_cycle)
  TO_M
  CLEAR_TRAP
  csrw mcounteren, zero
  csrw scounteren, zero

  PASS

  PRIV_HANDLERS
