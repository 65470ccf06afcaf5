// Poisoned loads in S mode under Sv39 and the line that the error log names
#include "priv_test.h"
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define CAUSE_ECALL_S 9
#define VA_INDEX 5
#define VA_PAGE (0xC0000000 + VA_INDEX * 4096)
#define DATA_OFFSET 0x1c8
#define VALUE_DATA 0x0123456789abcdef
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define FLIP (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(9) | INJ_BIT1(50))

  .option norvc
  .text
  .globl main
main:
#ifdef ERRLOG_IDLE
  // The other hart computes without touching data memory, so that the flips land in hart 0's lines
  li t0, 30000
1:
  addi t0, t0, -1
  bnez t0, 1b
  PASS
#else
  la t0, errlog_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0
  CLEAR_TRAP
  li a5, 0

  // Identity gigapage for the code, and VA_PAGE through two tables to data_page, another page
  la s0, root
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 0, s3, PTE_V)
  la s4, data_page
  SET_PTE(s3, VA_INDEX, s4, PTE_LEAF)
  ld s5, VA_INDEX * 8(s3)

  // Both lines dirty in the L1D
  li TESTNUM, 1
  li t2, VALUE_DATA
  sd t2, DATA_OFFSET(s4)
  WAIT_DRAIN

#ifdef ERRLOG_PTE
  // The leaf PTE takes a double flip, and the trap handler rewrites it whole
  addi a5, s3, VA_INDEX * 8
  INJ_ARM(FLIP)
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, a5)
  sd s5, 0(a5)
  WAIT_DRAIN
#endif

  // The data word takes a double flip
  addi a6, s4, DATA_OFFSET
  INJ_ARM(FLIP)
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, a6)
  li t2, VALUE_DATA
  sd t2, 0(a6)
  WAIT_DRAIN

  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // Loads through VA_PAGE in S mode, back to M mode by ECALL
  li TESTNUM, 2
  la TRAP_RESUME, s_done
  li s1, VA_PAGE
  li a3, -1
  li a4, -1
  MRET_TO(PRV_S, s_code)
s_code:
#ifdef ERRLOG_PTE
  .globl pte_load
pte_load:
  ld a0, DATA_OFFSET(s1)
  mv a3, TRAP_CAUSE
  mv a4, TRAP_TVAL
  CLEAR_TRAP

  // Give the error watch time to take the first event
  li t0, 300
1:
  addi t0, t0, -1
  bnez t0, 1b
#endif
  li a0, 0
  .globl data_load
data_load:
  ld a0, DATA_OFFSET(s1)
  ecall

s_done:
  li TESTNUM, 3
  li t3, VA_PAGE + DATA_OFFSET
#ifdef ERRLOG_PTE
  CHECK(a3, CAUSE_POISON)
  FAIL_IF_NE(a4, t3)
#endif
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  FAIL_IF_NE(TRAP_TVAL, t3)
  la t3, data_load
  FAIL_IF_NE(TRAP_EPC, t3)
  CHECK(a0, 0)

  // A full store clears the poison, so the line goes back to memory whole
  li TESTNUM, 4
  csrw satp, zero
  sfence.vma
  li t2, VALUE_DATA
  sd t2, DATA_OFFSET(s4)
  WAIT_DRAIN
  ld a0, DATA_OFFSET(s4)
  CHECK(a0, VALUE_DATA)
  PASS

  // Records a trap and resumes after it in its own mode. An ECALL from S mode resumes at
  // TRAP_RESUME in M mode. The first trap with a5 set rewrites the PTE at a5 whole.
  .align 6
errlog_trap:
  csrr t5, mcause
  li t4, CAUSE_ECALL_S
  beq t5, t4, 2f
  mv TRAP_CAUSE, t5
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
#ifdef ERRLOG_PTE
  beqz a5, 1f
  sd s5, 0(a5)
  li a5, 0
#ifdef ERRLOG_SFENCE
  sfence.vma
#else
  // Without SFENCE.VMA the failed walk left no entry, so the next access walks again. Let the
  // repair drain so that the walk reads it.
  fence rw, rw
  li t4, 400
3:
  addi t4, t4, -1
  bnez t4, 3b
#endif
#endif
1:
  addi t5, TRAP_EPC, 4
  csrw mepc, t5
  mret
2:
  csrw mepc, TRAP_RESUME
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  mret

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
