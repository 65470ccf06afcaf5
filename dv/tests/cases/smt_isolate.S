// Hart isolation programs, one kind per build (ISOLATE_KIND)
//
// 1: traps and flushes at a high rate (ECALL, EBREAK, illegal and misaligned accesses,
//    mispredicted branches, FENCE.I, SFENCE.VMA) beside another hart's program
// 2: machine timer interrupts counted to IRQ_TARGET on each hart
// 3: WFI until WFI_WAKES wakes, beside another hart's program
// 4: S and U mode under Sv39 with an ASID of the hart's own, remapping a page and fencing it
//    with every form of SFENCE.VMA
// 5: loads of lines that nothing has touched, each missing in the L1D, so the hart runs ahead
#include "jc_test.h"

#ifndef ISOLATE_KIND
#define ISOLATE_KIND 1
#endif

#define FLOOD_ROUNDS 300
#define IRQ_TARGET 12
#define WFI_WAKES 10
#define SV39_ROUNDS 240
#define STREAM_LINES 1200
#define STREAM_BASE (0x83000000 + 0x100000 * JC_HART)

#define MIP_MTIP 0x80

// One step of a xorshift generator
#define XORSHIFT(reg)  \
  slli t0, reg, 13;    \
  xor reg, reg, t0;    \
  srli t0, reg, 7;     \
  xor reg, reg, t0;    \
  slli t0, reg, 17;    \
  xor reg, reg, t0

  .data
  .align 6
isolate_data:
  .dword 0x0123456789abcdef, 0x0fedcba987654321, 0, 0, 0, 0, 0, 0

  .text
  .globl main
main:

#if ISOLATE_KIND == 1
  call jc_use_trap_handler
  li s0, FLOOD_ROUNDS
  li s1, 0x2545f4914f6cdd1d
  la s2, isolate_data
  li s3, 0
1:
  XORSHIFT(s1)
  andi t1, s1, 7
  slli t1, t1, 3
  la t2, 10f
  add t2, t2, t1
  jr t2

  // Eight slots of two 4-byte instructions each
  .option push
  .option norvc
  .align 3
10:
  ecall
  j 19f
  .word 0
  j 19f
  ld t3, 1(s2)
  j 19f
  fence.i
  j 19f
  sfence.vma
  j 19f
  ebreak
  j 19f
  j 18f
  nop
  j 17f
  nop
  .option pop

  // A branch on a random bit, which the predictor cannot learn
17:
  srli t3, s1, 20
  andi t3, t3, 1
  beqz t3, 19f
  addi s3, s3, 1
  j 19f

  // Ordinary work between the traps
18:
  ld t3, 0(s2)
  mul t3, t3, s1
  sd t3, 16(s2)
  add s3, s3, t3
19:
  addi s0, s0, -1
  bnez s0, 1b
  PASS
#endif

#if ISOLATE_KIND == 2
  la t0, irq_handler
  csrw mtvec, t0
  la s2, isolate_data
  li s0, 0
  li s1, IRQ_TARGET
  li t0, MIP_MTIP
  csrs mie, t0
  csrsi mstatus, 8

  // Work until the handler has counted enough interrupts
1:
  ld t1, 0(s2)
  addi t1, t1, 3
  sd t1, 8(s2)
  mul t2, t1, t1
  sd t2, 16(s2)
  blt s0, s1, 1b
  csrci mstatus, 8
  PASS

  // Counts the interrupt and waits for the timer pulse to end
  .align 2
irq_handler:
  csrr t3, mcause
  bgez t3, irq_bad
  addi s0, s0, 1
2:
  csrr t3, mip
  andi t3, t3, MIP_MTIP
  bnez t3, 2b
  mret
irq_bad:
  li a0, 0x3f0
  j jc_exit
#endif

#if ISOLATE_KIND == 3
  li s0, WFI_WAKES
  li t0, MIP_MTIP
  csrs mie, t0

  // MIE stays clear, so a pending timer wakes WFI without a trap
1:
  wfi
2:
  csrr t0, mip
  andi t0, t0, MIP_MTIP
  bnez t0, 2b
  addi s0, s0, -1
  bnez s0, 1b
  csrc mie, t0
  PASS
#endif

#if ISOLATE_KIND == 5
  li s0, STREAM_LINES
  li s1, STREAM_BASE
  li s2, 0
1:
  ld t0, 0(s1)
  add s2, s2, t0
  mul t1, s0, s0
  add s3, s3, t1
  addi s1, s1, 64
  addi s0, s0, -1
  bnez s0, 1b
  bnez s2, 2f
  PASS
2:
  li a0, 0x3d0
  j jc_exit
#endif

#if ISOLATE_KIND == 4
#define ASID (JC_HART + 1)
#define WINDOW 0xc0000000
#define USER_OFFSET 0x40000000
#define PTE_POINTER 0x01
#define PTE_CODE 0xcf
#define PTE_USER_CODE 0xdf
#define PTE_USER_DATA 0xd7

  // Root: the program's gigapage for S mode, its alias 1 GiB lower for U mode, and a
  // pointer for the data window
  la s1, sv39_root
  la s2, sv39_l1
  la s3, sv39_l0
  li t0, 0x80000000
  srli t0, t0, 12
  slli t0, t0, 10
  ori t1, t0, PTE_CODE
  sd t1, 16(s1)
  ori t1, t0, PTE_USER_CODE
  sd t1, 8(s1)
  srli t0, s2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_POINTER
  sd t0, 24(s1)
  srli t0, s3, 12
  slli t0, t0, 10
  ori t0, t0, PTE_POINTER
  sd t0, 0(s2)

  // Two data pages of the hart, each with a signature, A mapped first
  la s4, sv39_page_a
  la s5, sv39_page_b
  li t0, 0xa000 + JC_HART
  sd t0, 0(s4)
  li t0, 0xb000 + JC_HART
  sd t0, 0(s5)
  srli t0, s4, 12
  slli t0, t0, 10
  ori s6, t0, PTE_USER_DATA
  srli t0, s5, 12
  slli t0, t0, 10
  ori s7, t0, PTE_USER_DATA
  sd s6, 0(s3)

  // PMP entry 15 opens memory to S and U, U ECALLs go to S mode
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  li t0, 0x1f << 56
  csrw pmpcfg2, t0
  li t0, 1 << 8
  csrw medeleg, t0
  la t0, sv39_s_trap
  csrw stvec, t0
  la t0, sv39_m_trap
  csrw mtvec, t0
  li t0, 0x8000000000000000 | (ASID << 44)
  srli t1, s1, 12
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // Enter S mode with SUM set
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800 | 0x40000
  csrs mstatus, t0
  la t0, sv39_s_start
  csrw mepc, t0
  mret

sv39_s_start:
  li s0, 0
  li s8, 0xa000 + JC_HART
  li s9, WINDOW
  li s10, SV39_ROUNDS
1:
  // The window shows the page mapped now
  ld t1, 0(s9)
  bne t1, s8, sv39_fail
  slli t2, s0, 8
  or t2, t2, s8
  sd t2, 8(s9)
  ld t3, 8(s9)
  bne t3, t2, sv39_fail

  // Every fourth round maps the other page and fences it by one of the four forms
  andi t0, s0, 3
  bnez t0, 3f
  li t1, 0xa000 + JC_HART
  bne s8, t1, 2f
  sd s7, 0(s3)
  li s8, 0xb000 + JC_HART
  j 4f
2:
  sd s6, 0(s3)
  li s8, 0xa000 + JC_HART
4:
  srli t0, s0, 2
  andi t0, t0, 3
  li t1, ASID
  beqz t0, 5f
  addi t0, t0, -1
  beqz t0, 6f
  addi t0, t0, -1
  beqz t0, 7f
  sfence.vma s9, t1
  j 3f
5:
  sfence.vma
  j 3f
6:
  sfence.vma s9
  j 3f
7:
  sfence.vma zero, t1
3:
  // Every eighth round checks the window from U mode
  andi t0, s0, 7
  li t1, 4
  bne t0, t1, 8f
  la t0, sv39_u_code
  li t1, USER_OFFSET
  sub t0, t0, t1
  csrw sepc, t0
  li t0, 0x100
  csrc sstatus, t0
  la s11, 8f
  sret
8:
  addi s0, s0, 1
  blt s0, s10, 1b
  PASS

sv39_fail:
  li a0, 0x3e0
  j jc_exit

  // U mode: the window must show the same page; a0 reports a mismatch through ECALL
sv39_u_code:
  ld t1, 0(s9)
  li a0, 0
  beq t1, s8, 1f
  li a0, 1
1:
  ecall

  // S mode: an ECALL from U returns to the S loop, anything else fails
  .align 2
sv39_s_trap:
  csrr t0, scause
  li t1, 8
  bne t0, t1, 1f
  bnez a0, 1f
  jr s11
1:
  li a0, 0x3e1
  j jc_exit

  .align 2
sv39_m_trap:
  csrr a0, mcause
  andi a0, a0, 0x3f
  ori a0, a0, 0x3c0
  j jc_exit

  .bss
  .align 12
sv39_root:
  .zero 4096
sv39_l1:
  .zero 4096
sv39_l0:
  .zero 4096
sv39_page_a:
  .zero 4096
sv39_page_b:
  .zero 4096
#endif
