// One access to a cold line that the L2 takes back after each read: a committed store, an AMO,
// an LR/SC loop, a call into the line, or an S-mode load whose level-0 PTE lies in the line.
// An I/O store to the hart's mark address follows the access, and the testbench counts the
// reads of the line up to it. With ACCESS_AT the access waits for that cycle.
#include "jc_test.h"

#define ACCESS_STORE 1
#define ACCESS_AMO 2
#define ACCESS_LRSC 3
#define ACCESS_FETCH 4
#define ACCESS_WALK 5

#define MARK_ADDR (0x0200f000 + 8 * JC_HART)
#define TAKEN_BASE (0x80600000 + 0x01000000 * JC_HART)
#define VALUE_OLD 0x0123456789abcdef
#define VALUE_ADD 0x0000001000000001
#define VALUE_STORE 0x5a5a00005a5a0000
#define VALUE_RETURN 0x7e57
#define VALUE_PAGE 0x6a6b6c6d6e6f7071

// Sv39 tables of the walk: root, level 1, level 0 (the taken line) and the data page
#define ROOT_PA TAKEN_BASE
#define L1_PA (TAKEN_BASE + 0x1000)
#define L0_PA (TAKEN_BASE + 0x2000)
#define PAGE_PA (TAKEN_BASE + 0x3000)
#define PAGE_VA 0x100000000
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))
#define PTE_POINTER 0x01
#define PTE_RW_AD 0xc7
#define PTE_RWX_AD 0xcf
#define SATP_SV39 0x8000000000000000
#define MSTATUS_MPP 0x1800

// The mark, read back over I/O, whose zero value the later loads of the line depend on, so
// that none of them can read the line before the mark reaches the bus
#define MARK                  \
  fence iorw, iorw;           \
  li t0, MARK_ADDR;           \
  sd TESTNUM, 0(t0);          \
  ld t1, 0(t0);               \
  andi t1, t1, 0;             \
  add s0, s0, t1

  .text
  .globl main
main:
  li TESTNUM, 1
#ifdef ACCESS_AT
  // Wait until the cycle counter reaches ACCESS_AT, so that the other hart's misses come first
  li t0, ACCESS_AT
1:
  csrr t1, cycle
  bltu t1, t0, 1b
#endif
  li s0, TAKEN_BASE
  li s1, VALUE_ADD

#if ACCESS == ACCESS_STORE
  // The final memory check judges the store, and no load reads the line after it
  li s1, VALUE_STORE
  sd s1, 8(s0)
  MARK

#elif ACCESS == ACCESS_AMO
  amoadd.d a0, s1, (s0)
  MARK
  li TESTNUM, 2
  CHECK(a0, VALUE_OLD)
  li TESTNUM, 3
  ld a0, 0(s0)
  CHECK(a0, VALUE_OLD + VALUE_ADD)

#elif ACCESS == ACCESS_LRSC
  li s2, 0
1:
  lr.d a0, (s0)
  add a1, a0, s1
  sc.d a2, a1, (s0)
  addi s2, s2, 1
  bnez a2, 1b
  MARK
  li TESTNUM, 2
  CHECK(a0, VALUE_OLD)
  li TESTNUM, 3
  ld a0, 0(s0)
  CHECK(a0, VALUE_OLD + VALUE_ADD)

#elif ACCESS == ACCESS_FETCH
  li a0, 0
  jalr s0
  MARK
  li TESTNUM, 2
  CHECK(a0, VALUE_RETURN)

#elif ACCESS == ACCESS_WALK
  // Open memory to S mode, turn on Sv39 and enter S mode
  li t0, 0x3fffffffff
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, SATP_SV39 | (ROOT_PA >> 12)
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, 1 << 11
  csrs mstatus, t0
  la t0, s_mode
  csrw mepc, t0
  mret
s_mode:
  li t0, PAGE_VA
  ld a0, 0(t0)
  MARK
  li TESTNUM, 2
  CHECK(a0, VALUE_PAGE)
#endif
  PASS

#if ACCESS == ACCESS_FETCH
  // The function lies at the start of the taken line
  .section .taken, "ax", @progbits
  .align 6
  li a0, VALUE_RETURN
  ret

#elif ACCESS == ACCESS_WALK
  .section .taken, "aw", @progbits
  .align 12
root:
  .dword PTE(0, PTE_RW_AD), 0, PTE(0x80000000, PTE_RWX_AD), 0, PTE(L1_PA, PTE_POINTER)
  .align 12
l1_table:
  .dword PTE(L0_PA, PTE_POINTER)
  .align 12
l0_table:
  .dword PTE(PAGE_PA, PTE_RW_AD)
  .align 12
page:
  .dword VALUE_PAGE

#else
  .section .taken, "aw", @progbits
  .align 6
  .dword VALUE_OLD, 0x1111111111111111, 0, 0, 0, 0, 0, 0
#endif
