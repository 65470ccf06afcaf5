// POISON_TRAP names the physical line of a poisoned word or of a poisoned PTE
#include "priv_test.h"
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define VA_PAGE 0xC0000000
#define VALUE_DATA 0x0123456789abcdef
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define FLIP(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))

// Wait until the testbench has taken the last event out of ERR_LOG
#define WAIT_LOG       \
  li t0, 2000;         \
9981:                  \
  addi t0, t0, -1;     \
  bnez t0, 9981b

// Access memory as S mode from M mode, through satp
#define MPRV_S_ON             \
  li t0, MSTATUS_MPP;         \
  csrc mstatus, t0;           \
  li t0, (PRV_S << 11) | MSTATUS_MPRV; \
  csrs mstatus, t0

// The last trap was cause 24 with tval in reg
#define CHECK_POISON(reg)          \
  CHECK(TRAP_CAUSE, CAUSE_POISON); \
  FAIL_IF_NE(TRAP_TVAL, reg)

  .option norvc
  .text
  .globl main
main:
  la t0, line_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0
  CLEAR_TRAP
  la s0, root
  la s2, l1_table
  la s3, l0_table
  la s4, data_page

#ifdef LINE_WALK
  // data_page is mapped at its own address through two tables, so the walk of the page and
  // a load of it in M mode give one tval. s5 holds the address of its leaf PTE, a3 the PTE.
  mv s1, s4
  SET_PTE(s0, 2, s2, PTE_V)
  srli t2, s1, 21
  andi t2, t2, 0x1ff
  slli t2, t2, 3
  add t2, t2, s2
  srli t0, s3, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(t2)
  srli t2, s1, 12
  andi t2, t2, 0x1ff
  slli t2, t2, 3
  add s5, t2, s3
  srli a3, s4, 12
  slli a3, a3, 10
  ori a3, a3, PTE_LEAF
  sd a3, 0(s5)
#else
  // VA_PAGE is mapped through two tables to data_page, so tval and the line differ
  li s1, VA_PAGE
  SET_PTE(s0, 3, s2, PTE_V)
  SET_PTE(s2, 0, s3, PTE_V)
  SET_PTE(s3, 0, s4, PTE_LEAF)
#endif

  // Poison word 0 of data_page in its dirty line
  li TESTNUM, 1
  li t2, VALUE_DATA
  sd t2, 0(s4)
  WAIT_DRAIN
  INJ_ARM(FLIP(9, 50))
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s4)
  li t2, VALUE_DATA
  sd t2, 0(s4)
  WAIT_DRAIN

#ifdef LINE_WALK
  // Poison the leaf PTE in its dirty line
  li TESTNUM, 2
  INJ_ARM(FLIP(9, 50))
  INJ_EXPECT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s5)
  sd a3, 0(s5)
  WAIT_DRAIN
#endif

  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

#ifdef LINE_WALK
  // The walk of the page reads the poisoned PTE
  li TESTNUM, 3
  la TRAP_RESUME, walk_back
  MPRV_S_ON
  ld a0, 0(s1)
walk_back:
  CHECK_POISON(s1)
  WAIT_LOG

  // With no fence and no clean walk since, a load of the poisoned word in that page from M
  // mode, untranslated, logs the word's line and not the PTE's
  li TESTNUM, 4
  CLEAR_TRAP
  la TRAP_RESUME, data_back
  ld a0, 0(s1)
data_back:
  CHECK_POISON(s1)
  WAIT_LOG
#else
  // A load, an LR and an AMO of the word through VA_PAGE log data_page's line
  li TESTNUM, 3
  la TRAP_RESUME, load_back
  MPRV_S_ON
  ld a0, 0(s1)
load_back:
  CHECK_POISON(s1)
  WAIT_LOG

  li TESTNUM, 4
  CLEAR_TRAP
  la TRAP_RESUME, lr_back
  MPRV_S_ON
  lr.d a0, (s1)
lr_back:
  CHECK_POISON(s1)
  WAIT_LOG

  li TESTNUM, 5
  CLEAR_TRAP
  la TRAP_RESUME, amo_back
  MPRV_S_ON
  li a1, 1
  amoadd.d a0, a1, (s1)
amo_back:
  CHECK_POISON(s1)
  WAIT_LOG
#endif

  // Full stores clear the poison, so the lines go back to memory whole
  li TESTNUM, 6
  csrw satp, zero
  sfence.vma
  li t2, VALUE_DATA
  sd t2, 0(s4)
#ifdef LINE_WALK
  sd a3, 0(s5)
#endif
  WAIT_DRAIN
  PASS

  // Records the trap and resumes at TRAP_RESUME in M mode with MPRV clear
  .align 6
line_trap:
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  csrw mepc, TRAP_RESUME
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  li t5, MSTATUS_MPRV
  csrc mstatus, t5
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
