// POISON_TRAP names the PTE line of the first of two poisoned walks
#include "priv_test.h"
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define FLIP(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))

// Tables: root, one level-1 table, and one level-0 table for each page
#define ROOT 0x8f000000
#define L1_TABLE 0x8f001000
#define L0_A 0x8f002000
#define L0_B 0x8f003000
#define VA_A 0x89000000
#define VA_B 0x89200000
#define LOAD_OFFSET 0x18

// The fetch variant's code page, just below VA_B, with the load in its last word
#define CODE_VA (VA_B - 0x1000)
#define ENTRY_VA (VA_B - 4)

// Trap count and the record of the first trap
#define TRAPS t3
#define FIRST_CAUSE a4
#define FIRST_TVAL a5
#define FIRST_EPC a6

// Poison the leaf PTE in word 0 of a level-0 table with a double flip, its value kept in pte
#define POISON_PTE(table, pte, b0)  \
  ld pte, 0(table);                 \
  sd pte, 0(table);                 \
  WAIT_DRAIN;                       \
  INJ_ARM(FLIP(b0, 50));            \
  sd pte, 0(table);                 \
  WAIT_DRAIN

  .option norvc
  .text
  .globl main
main:
  la t0, two_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0
  CLEAR_TRAP
  li TRAPS, 0

  // Map VA_A and VA_B to two data pages, with their leaf PTEs in two lines
  li s0, ROOT
  li s1, L1_TABLE
  li s4, L0_A
  li s5, L0_B
  SET_PTE(s0, 2, s1, PTE_V)
  SET_PTE(s1, (VA_A >> 21) & 0x1ff, s4, PTE_V)
  SET_PTE(s1, (VA_B >> 21) & 0x1ff, s5, PTE_V)
  la t2, data_a
  SET_PTE(s4, 0, t2, PTE_LEAF)
  la t2, data_b
  SET_PTE(s5, 0, t2, PTE_LEAF)
#ifdef WALK_FETCH_LOAD
  la t2, fetch_code
  SET_PTE(s4, (CODE_VA >> 12) & 0x1ff, t2, PTE_LEAF)
#endif

  // Poison both leaf PTEs in their dirty lines
  li TESTNUM, 1
  POISON_PTE(s4, a2, 9)
  POISON_PTE(s5, a3, 10)

  // The first load's PTE line is logged first, then the second's
#ifdef WALK_SWAP
  li s2, VA_B
  li s3, VA_A
  INJ_EXPECT_NEXT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s5)
  INJ_EXPECT_NEXT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s4)
#else
  li s2, VA_A
  li s3, VA_B
  INJ_EXPECT_NEXT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s4)
  INJ_EXPECT_NEXT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s5)
#endif

  li t0, SATP_SV39 | (ROOT >> 12)
  csrw satp, t0
  sfence.vma

#ifdef WALK_FETCH_LOAD
  // In S mode, a load of VA_A in the last word of the code page, whose fetch runs on into VA_B
  li TESTNUM, 2
  la TRAP_RESUME, fetch_back
  li t0, MSTATUS_MPP | MSTATUS_MPIE
  csrc mstatus, t0
  li t0, PRV_S << 11
  csrs mstatus, t0
  li t0, ENTRY_VA
  csrw mepc, t0
  mret
fetch_back:

  // The load took cause 24 first, then the fetch of VA_B
  li TESTNUM, 3
  CHECK(TRAPS, 2)
  CHECK(FIRST_CAUSE, CAUSE_POISON)
  addi t2, s2, LOAD_OFFSET
  FAIL_IF_NE(FIRST_TVAL, t2)
  li t2, ENTRY_VA
  FAIL_IF_NE(FIRST_EPC, t2)
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  FAIL_IF_NE(TRAP_TVAL, s3)
  FAIL_IF_NE(TRAP_EPC, s3)
#else
  // Two back-to-back loads, or a load and a store, from M mode with MPRV and MPP of S, each
  // walking to a poisoned PTE
  li TESTNUM, 2
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
load_first:
  ld a0, LOAD_OFFSET(s2)
load_second:
#ifdef WALK_STORE_SECOND
  sd a2, LOAD_OFFSET(s3)
#else
  ld a1, LOAD_OFFSET(s3)
#endif
  li t0, MSTATUS_MPRV
  csrc mstatus, t0

  // Both took cause 24 in order, each with its own virtual address in mtval
  li TESTNUM, 3
  CHECK(TRAPS, 2)
  CHECK(FIRST_CAUSE, CAUSE_POISON)
  addi t2, s2, LOAD_OFFSET
  FAIL_IF_NE(FIRST_TVAL, t2)
  la t2, load_first
  FAIL_IF_NE(FIRST_EPC, t2)
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  addi t2, s3, LOAD_OFFSET
  FAIL_IF_NE(TRAP_TVAL, t2)
  la t2, load_second
  FAIL_IF_NE(TRAP_EPC, t2)
#endif

  // Full stores clear the poison, so the lines go back to memory whole
  li TESTNUM, 4
  csrw satp, zero
  sfence.vma
  sd a2, 0(s4)
  sd a3, 0(s5)
  WAIT_DRAIN
  PASS

  // Records the trap, waits until the testbench has taken the event out of ERR_LOG, and
  // steps over the load in M mode with MPRV and MPP of S kept, without MRET. The fetch
  // variant steps over the load in S mode and returns to M mode after the fetch.
  .align 6
two_trap:
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  bnez TRAPS, 1f
  mv FIRST_CAUSE, TRAP_CAUSE
  mv FIRST_TVAL, TRAP_TVAL
  mv FIRST_EPC, TRAP_EPC
1:
  addi TRAPS, TRAPS, 1
  li t5, 2000
2:
  addi t5, t5, -1
  bnez t5, 2b
#ifdef WALK_FETCH_LOAD
  li t5, 2
  beq TRAPS, t5, 3f
  addi t5, TRAP_EPC, 4
  csrw mepc, t5
  mret
3:
  csrw mepc, TRAP_RESUME
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  mret
#else
  li t5, MSTATUS_MPP
  csrc mstatus, t5
  li t5, PRV_S << 11
  csrs mstatus, t5
  addi t5, TRAP_EPC, 4
  jr t5
#endif

#ifdef WALK_FETCH_LOAD
  // The code page that the fetch variant maps at CODE_VA, the load at ENTRY_VA
  .align 12
fetch_code:
  .skip 0x1000 - 4
  ld a0, LOAD_OFFSET(s2)
#endif

  .data
  .align 12
data_a:
  .space 4096
data_b:
  .space 4096
