// Pointer chase region for the runahead tests
#ifndef RA_CHASE_H
#define RA_CHASE_H

// 2,048 lines of 64 bytes, four times the L1D. Slot s points to slot (1029 s + 371) mod 2048,
// a single cycle through every slot, and holds a value at offset 8.
#define RA_CHASE_LINES 2048

  .macro RA_CHASE_REGION
  .align 6
ra_chase:
  .set ra_slot, 0
  .rept RA_CHASE_LINES
  .dword ra_chase + (((ra_slot * 1029) + 371) % RA_CHASE_LINES) * 64
  .dword (ra_slot * 0x9e3779b9) & 0xffffffff
  .zero 48
  .set ra_slot, ra_slot + 1
  .endr
ra_chase_end:
  .endm

// Steps over an exception. An interrupt clears its own enable bit and counts in s10.
// The handler uses tp and t6 alone.
  .macro RA_TRAP_HANDLER
  .align 2
ra_trap:
  csrr tp, mcause
  bgez tp, 1f
  slli tp, tp, 1
  srli tp, tp, 1
  li t6, 1
  sll t6, t6, tp
  csrc mie, t6
  addi s10, s10, 1
  mret
1:
  csrr tp, mepc
  lhu t6, 0(tp)
  andi t6, t6, 3
  xori t6, t6, 3
  addi tp, tp, 2
  bnez t6, 2f
  addi tp, tp, 2
2:
  csrw mepc, tp
  mret
  .endm

#endif
