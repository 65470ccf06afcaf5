// Page walks begun in runahead under Sv39. The page tables sit in a region whose reads are
// slow, so a walk of a runahead load is still reading PTEs when the blocking fill ends the
// period.
#include "jc_test.h"
#include "ra_chase.h"

#define STEPS 40
#define FAR_BASE 0x80080000
#define FAR_STEP (8 * 4096)
#define PTE_LEAF 0xcf

  .data
  RA_CHASE_REGION

  // Root, level 1 and level 0 tables, identity mapping 2 MiB from 0x8000_0000 in 4 KiB pages
  .align 12
  .globl ra_pt
ra_pt:
ra_root:
  .zero 4096
ra_l1:
  .zero 4096
ra_l0:
  .zero 4096
  .globl ra_pt_end
ra_pt_end:

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  li t0, 0x3fffffffff
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  // Build the tables
  la t0, ra_root
  la t1, ra_l1
  srli t2, t1, 12
  slli t2, t2, 10
  ori t2, t2, 1
  sd t2, 16(t0)
  la t0, ra_l0
  srli t2, t0, 12
  slli t2, t2, 10
  ori t2, t2, 1
  sd t2, 0(t1)
  li t1, 0x80000000
  li t2, 512
1:
  srli t3, t1, 12
  slli t3, t3, 10
  ori t3, t3, PTE_LEAF
  sd t3, 0(t0)
  addi t0, t0, 8
  li t4, 4096
  add t1, t1, t4
  addi t2, t2, -1
  bnez t2, 1b

  // Push the tables out of the L1D by reading the chase region once
  la t0, ra_chase
  li t1, RA_CHASE_LINES
2:
  ld t2, 0(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 2b

  // Translate and continue in S mode
  la t0, ra_root
  srli t0, t0, 12
  li t1, 0x8000000000000000
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  la t0, 3f
  csrw mepc, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x800
  csrs mstatus, t0
  mret

  // Each step blocks on the chase. The far load waits for a divide chain, so it issues in
  // runahead, on a page of its own whose PTE line has not been read yet.
3:
  la s1, ra_chase
  li s3, FAR_BASE
  li s2, STEPS
  li s4, 3
  li s7, 12345
  li s6, FAR_STEP
4:
  ld s1, 0(s1)
  divu t1, s7, s4
  divu t1, t1, s4
  divu t1, t1, s4
  and t1, t1, zero
  add t2, s3, t1
  ld t0, 0(t2)
  add s3, s3, s6
  addi s2, s2, -1
  bnez s2, 4b
  PASS

  RA_TRAP_HANDLER
