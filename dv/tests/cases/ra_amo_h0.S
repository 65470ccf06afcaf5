// Atomics reached in runahead. A branch trained to fall through to an AMO, LR and SC on the
// hart's own line meets, once per episode, a blocking load whose value makes it jump over
// them while the target register names the other hart's reserved line. Only the runahead
// period runs that path, so the other hart's reservation must survive it.
#include "jc_test.h"
#include "ra_chase.h"

#define EPISODES 12
#define WARM 24
#define SHARED 0x80F00000

  .data
  RA_CHASE_REGION
  .align 6
ra_own:
  .zero 64
ra_zero:
  .zero 64

  .text
  .globl main
main:
  la t0, ra_trap
  csrw mtvec, t0
  li s4, SHARED
  la s5, ra_own
  la s1, ra_chase + 64 + 8
  li s6, EPISODES
  li s7, 1

1:
  li s2, WARM + 1
2:
  la a1, ra_zero
  mv a2, s5
  li t1, 1
  bne s2, t1, 3f
  mv a1, s1
  mv a2, s4
3:
  ld t0, 0(a1)
  bnez t0, 4f
  amoadd.d zero, s7, (a2)
  lr.d t3, (a2)
  addi t3, t3, 1
  sc.d t4, t3, (a2)
  fence
4:
  addi s2, s2, -1
  bnez s2, 2b
  li t0, 64 * 37
  add s1, s1, t0
  addi s6, s6, -1
  bnez s6, 1b

  // Own line: one AMO and, at most, one SC increment per warm-up pass
  li TESTNUM, 2
  ld t0, 0(s5)
  li t1, EPISODES * WARM
  blt t0, t1, jc_fail
  li t1, EPISODES * WARM * 2
  bgt t0, t1, jc_fail
  PASS

  RA_TRAP_HANDLER
