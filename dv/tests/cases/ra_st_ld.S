// A runahead store and a younger runahead load of the same bytes in one period. The load feeds
// the address of a further load, so the line it prefetches shows which value it read: a probe
// line for the stored value, a line never read otherwise for the old memory value.
#include "jc_test.h"
#include "ra_chase.h"

#define EPISODES 16

  .data
  RA_CHASE_REGION

  // Slot i holds the address of bad line i until episode i stores probe line i
  .align 6
ra_slots:
  .set ra_i, 0
  .rept EPISODES
  .dword ra_bad + ra_i * 64
  .set ra_i, ra_i + 1
  .endr
  .align 6
  .globl ra_probe
ra_probe:
  .zero EPISODES * 64
  .globl ra_probe_end
ra_probe_end:
  .globl ra_bad
ra_bad:
  .zero EPISODES * 64
  .globl ra_bad_end
ra_bad_end:

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  la s1, ra_chase
  la s3, ra_slots
  la s5, ra_probe
  li s2, EPISODES
  li s4, 3
  li s7, 12345

  // Store and load wait for a divide chain, so both run while the hart runs ahead. Odd
  // episodes put work between them, so that the store can leave the SQ first.
1:
  ld s1, 0(s1)
  divu t1, s7, s4
  divu t1, t1, s4
  divu t1, t1, s4
  divu t1, t1, s4
  and t1, t1, zero
  add t2, s3, t1
  sd s5, 0(t2)
  andi t3, s2, 1
  beqz t3, 3f
  li t3, 24
2:
  addi t3, t3, -1
  bnez t3, 2b
3:
  ld t4, 0(t2)
  ld t5, 0(t4)
  addi s3, s3, 8
  addi s5, s5, 64
  addi s2, s2, -1
  bnez s2, 1b

  // Each slot now holds its probe line
  la s3, ra_slots
  la s5, ra_probe
  li s2, EPISODES
  li TESTNUM, 2
4:
  ld t0, 0(s3)
  bne t0, s5, jc_fail
  addi s3, s3, 8
  addi s5, s5, 64
  addi s2, s2, -1
  bnez s2, 4b
  PASS

  RA_TRAP_HANDLER
