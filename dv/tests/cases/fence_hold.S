// Fence latency of one hart beside the other hart's slow store
#include "jc_test.h"

// KIND selects what hart 1 times and what hart 0 waits in
#define KIND_FENCE 1
#define KIND_FENCE_I 2
#define KIND_SFENCE 3
#define KIND_SATP 4
#define KIND_CLEAN 5

#ifndef KIND
#define KIND KIND_FENCE
#endif

// Hart 1's bound in cycles, far below hart 0's wait
#define BOUND 100

// Hart 0's store waits at least this long for its line
#define SLOW_MIN 1000

#define SLOW_LINE 0x80700000
#define SHARED_BASE 0x82100000
#define READY_OFS 0x00
#define GO_OFS 0x40
#define T0S_OFS 0x80
#define T0E_OFS 0x88
#define DONE_OFS 0xc0

  .globl jc_shared
  .globl jc_shared_end
  .set jc_shared, SHARED_BASE
  .set jc_shared_end, SHARED_BASE + 0x1000

  .text
  .globl main
main:
  li s2, SHARED_BASE
  li t0, 1

#if JC_HART == 0
  // Wait until hart 1 has timed its first round
  li TESTNUM, 10
1:
  ld t1, READY_OFS(s2)
  beqz t1, 1b

  // Store to the cold line, then start hart 1's round
  li s0, SLOW_LINE
  li s1, 0x5a5a00005a5a0000
  sd s1, 8(s0)
  sd t0, GO_OFS(s2)
  csrr a2, mcycle

#if KIND == KIND_CLEAN
  // Wait for the line with a load, with no fence of this hart
  ld a3, 16(s0)
#else
  // Wait for the store's fill in a fence
  fence rw, rw
#endif
  csrr a4, mcycle

  // Publish the window before judging it, so that hart 1 never waits forever
  sd a2, T0S_OFS(s2)
  sd a4, T0E_OFS(s2)
  fence w, w
  sd t0, DONE_OFS(s2)
  li TESTNUM, 4
  sub a5, a4, a2
  li t1, SLOW_MIN
  bltu a5, t1, jc_fail
  PASS

#else
  // Round 0 warms the code, round 1 runs inside hart 0's wait. The check comes first, so that
  // the fetch that runs ahead of round 1 stays in lines that round 0 has fetched.
  li s3, 0
  j round

judge:
  // Wait for hart 0's window
3:
  ld t1, DONE_OFS(s2)
  beqz t1, 3b
  fence r, r
  ld a6, T0S_OFS(s2)
  ld a7, T0E_OFS(s2)

  // Hart 1's operation stays short and lies inside hart 0's wait
  sub a5, a4, a2
  li TESTNUM, 1
  li t1, BOUND
  bgeu a5, t1, jc_fail
  li TESTNUM, 2
  bgeu a6, a2, jc_fail
  li TESTNUM, 3
  bgeu a4, a7, jc_fail
  PASS

round:
  csrr a2, mcycle
#if (KIND == KIND_FENCE_I) || (KIND == KIND_CLEAN)
  fence.i
#elif KIND == KIND_SFENCE
  sfence.vma
#elif KIND == KIND_SATP
  csrw satp, zero
#else
  fence rw, rw
#endif
  csrr a4, mcycle
  bnez s3, judge

  // Tell hart 0, drain the store, and wait for hart 0's store
  sd t0, READY_OFS(s2)
  fence rw, rw
1:
  ld t1, GO_OFS(s2)
  beqz t1, 1b

  // Let hart 0 reach its fence or load
  csrr t1, mcycle
  addi t1, t1, 200
2:
  csrr t2, mcycle
  bltu t2, t1, 2b
  li s3, 1
  j round
#endif

#if JC_HART == 0
  .section .slow, "aw", @progbits
  .align 6
  .dword 0x0123456789abcdef, 0x1111111111111111, 0x2222222222222222, 0, 0, 0, 0, 0
#endif
