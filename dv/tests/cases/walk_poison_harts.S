// POISON_TRAP of each hart names its own PTE line when both harts' walks read poison
#include "priv_test.h"
#include "jc_mailbox.h"

#define CAUSE_POISON 24
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define FLIP(b0, b1) (INJ_ARM_BIT | INJ_DOUBLE | INJ_TARGET(ARRAY_L1D_DATA) | INJ_BIT0(b0) | INJ_BIT1(b1))

// The slow hart's load waits behind a load of slow_word, whose line the run makes slow; the
// other hart's walk comes while it waits
#ifndef SLOW_HART
#define SLOW_HART 0
#endif
#define FAST_DELAY 200

// Gigapage 3 maps 0xc000_0000 to 0x8000_0000, so that the slow load runs under MPRV as well
#define ALIAS_OFFSET 0x40000000
#define ALIAS_PA 0x80000000

// Tables of this hart: root, level 1 and the level-0 table whose word 0 is the leaf PTE
#define TABLES (0x8f000000 + JC_HART * 0x100000)
#define ROOT TABLES
#define L1_TABLE (TABLES + 0x1000)
#define L0_TABLE (TABLES + 0x2000)
#define VA_PAGE (0x89000000 + JC_HART * 0x200000)
#define LOAD_OFFSET 0x18

// I/O flags: hart 1 ready, hart 0 poisoned, hart 1 poisoned, slow hart's chain started
#define FLAGS 0x0200f800
#define FLAG_READY1 0x00
#define FLAG_POISONED0 0x08
#define FLAG_POISONED1 0x10
#define FLAG_GO 0x18

// Poison the leaf PTE in word 0 of a level-0 table with a double flip, its value kept in pte
#define POISON_PTE(table, pte, b0)  \
  ld pte, 0(table);                 \
  sd pte, 0(table);                 \
  WAIT_DRAIN;                       \
  INJ_ARM(FLIP(b0, 50));            \
  sd pte, 0(table);                 \
  WAIT_DRAIN

// Set an I/O flag once every earlier access of the hart is done
#define SET_FLAG(ofs)     \
  fence iorw, iorw;       \
  li t0, FLAGS;           \
  li t1, 1;               \
  sd t1, ofs(t0);         \
  fence iorw, iorw

// Wait for an I/O flag with I/O loads alone, so that an armed flip lands in the other hart's PTE
#define WAIT_FLAG(ofs)    \
  li t0, FLAGS;           \
9970:                     \
  ld t1, ofs(t0);         \
  beqz t1, 9970b

  .option norvc
  .text
  .globl main
main:
  la t0, harts_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0
  CLEAR_TRAP

  // Map VA_PAGE to this hart's data page, with the leaf PTE in this hart's own line
  li s0, ROOT
  li s1, L1_TABLE
  li s4, L0_TABLE
  SET_PTE(s0, 2, s1, PTE_V)
  li t2, ALIAS_PA
  SET_PTE(s0, 3, t2, PTE_LEAF)
  SET_PTE(s1, (VA_PAGE >> 21) & 0x1ff, s4, PTE_V)
  la t2, data_page
  SET_PTE(s4, 0, t2, PTE_LEAF)
  WAIT_DRAIN

  // Poison the leaf PTEs in turn, hart 0 first, while the other hart reads only I/O
  li TESTNUM, 1
#if JC_HART == 0
  WAIT_FLAG(FLAG_READY1)
  POISON_PTE(s4, a2, 9)
  SET_FLAG(FLAG_POISONED0)
  WAIT_FLAG(FLAG_POISONED1)
#else
  SET_FLAG(FLAG_READY1)
  WAIT_FLAG(FLAG_POISONED0)
  POISON_PTE(s4, a2, 10)
  SET_FLAG(FLAG_POISONED1)
#endif

  // Each hart's one POISON_TRAP names its own PTE line and its hart
  INJ_EXPECT_HART_NEXT(EVT_POISON_TRAP, ARRAY_L1D_DATA, s4)
  li s2, VA_PAGE
  li t0, SATP_SV39 | (ROOT >> 12)
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, PRV_S << 11
  csrs mstatus, t0
  li TESTNUM, 2
  la TRAP_RESUME, load_back

#if JC_HART == SLOW_HART
  // Start the other hart, then the slow load, and the load behind it, whose walk reads the
  // poisoned PTE long before the slow load lets its trap commit
  la t3, slow_word
  li t2, ALIAS_OFFSET
  add t3, t3, t2
  SET_FLAG(FLAG_GO)
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 0(t3)
load_access:
  ld a0, LOAD_OFFSET(s2)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
#else
  // Once the slow hart's load has walked, this hart's load walks to its own poisoned PTE
  WAIT_FLAG(FLAG_GO)
  li t0, FAST_DELAY
1:
  addi t0, t0, -1
  bnez t0, 1b
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
load_access:
  ld a0, LOAD_OFFSET(s2)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
#endif
load_back:

  // The load took cause 24 with its own virtual address and PC
  li TESTNUM, 3
  CHECK(TRAP_CAUSE, CAUSE_POISON)
  addi t2, s2, LOAD_OFFSET
  FAIL_IF_NE(TRAP_TVAL, t2)
  la t2, load_access
  FAIL_IF_NE(TRAP_EPC, t2)

  // A full store clears the poison, so the line goes back to memory whole
  li TESTNUM, 4
  csrw satp, zero
  sfence.vma
  sd a2, 0(s4)
  WAIT_DRAIN
  PASS

  // Records the trap, waits until the testbench has taken the event out of ERR_LOG, and
  // resumes in M mode with MPRV clear
  .align 6
harts_trap:
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  li t5, 2000
2:
  addi t5, t5, -1
  bnez t5, 2b
  csrw mepc, TRAP_RESUME
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  li t5, MSTATUS_MPRV
  csrc mstatus, t5
  mret

  .data
  .align 12
data_page:
  .space 4096

  // The line of the slow load, alone in its page, which no earlier access touches
  .align 12
  .globl slow_word
  .globl slow_end
slow_word:
  .dword 0x5a5a5a5a00000001
  .set slow_end, slow_word + 64
  .align 12
