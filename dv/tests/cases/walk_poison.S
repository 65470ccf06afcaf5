// A walk that reads a poisoned PTE takes cause 24 for a load, a store and a fetch
#include "priv_test.h"
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define VA_PAGE 0xC0000000
#define VALUE_DATA 0x0123456789abcdef
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define FLIP(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))
#define FLIP_ONE(b0) (INJ_ARM_BIT | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0))

  .option norvc
  .text
  .globl main
main:
#ifdef WALK_IDLE
  // The other hart computes without touching data memory, so that the flip lands in the PTE
  li t0, 6000
1:
  addi t0, t0, -1
  bnez t0, 1b
  PASS
#else
  la t0, walk_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0
  CLEAR_TRAP

  // Identity gigapage for the code, and VA_PAGE through two tables to one page. Its leaf PTE
  // is word 0 of its line.
  la s0, root
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 0, s3, PTE_V)
#ifdef WALK_FETCH
  la s4, fetch_page
#else
  la s4, data_page
  li t2, VALUE_DATA
  sd t2, 0(s4)
#endif
  SET_PTE(s3, 0, s4, PTE_LEAF)

  // A load and a store of the PTE keep its line dirty in the L1D
  li TESTNUM, 1
  ld s5, 0(s3)
  sd s5, 0(s3)
  WAIT_DRAIN

  // The next store of the PTE drains with the flip
#ifdef WALK_SINGLE
  INJ_ARM(FLIP_ONE(9))
  INJ_EXPECT(EVT_CORRECTED, ARRAY_L1D_DATA, s3)
#else
  INJ_ARM(FLIP(9, 50))
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s3)
#endif
  sd s5, 0(s3)
  WAIT_DRAIN
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // The access through VA_PAGE, from M mode with MPRV and MPP of S, or a fetch in S mode
  li TESTNUM, 2
  la TRAP_RESUME, walk_back
  li s1, VA_PAGE
#ifdef WALK_FETCH
  li t0, MSTATUS_MPP | MSTATUS_MPIE
  csrc mstatus, t0
  li t0, PRV_S << 11
  csrs mstatus, t0
  csrw mepc, s1
  mret
#else
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
#ifdef WALK_STORE
  li a0, VALUE_DATA
  sd a0, 0(s1)
#else
  li a0, 0
  ld a0, 0(s1)
#endif
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
#endif
walk_back:
  li TESTNUM, 3
#ifdef WALK_SINGLE
  CHECK(TRAP_CAUSE, -1)
  CHECK(a0, VALUE_DATA)
#else
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  FAIL_IF_NE(TRAP_TVAL, s1)
#ifdef WALK_FETCH
  FAIL_IF_NE(TRAP_EPC, s1)
#endif
#endif

  // A full store clears the poison, so the line goes back to memory whole
  li TESTNUM, 4
  csrw satp, zero
  sfence.vma
  sd s5, 0(s3)
  WAIT_DRAIN
  PASS

  // Records the trap and resumes at TRAP_RESUME in M mode with MPRV clear
  .align 6
walk_trap:
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  csrw mepc, TRAP_RESUME
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  li t5, MSTATUS_MPRV
  csrc mstatus, t5
  mret

  // The page that the fetch variant maps at VA_PAGE: a jump back to M mode through ECALL
  .align 12
fetch_page:
  ecall
  j fetch_page
  .align 12

  .data
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
l0_table:
  .space 4096
data_page:
  .space 4096
#endif
