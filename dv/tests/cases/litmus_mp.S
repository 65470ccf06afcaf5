// Message passing: hart 0 writes x then y, hart 1 reads y then x
//
// Outcome bit 0: hart 1 read the new y. Bit 1: hart 1 read the new x.
// With a fence or release and acquire on both sides, y new and x old (outcome 1) is
// forbidden by RVWMO. Without them every outcome is allowed.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0xd
#endif
#define LITMUS_JOIN mv a0, a1

  LITMUS_BEGIN
#if JC_HART == 0
  ori t0, TAG, 1
  sd t0, 0(X_ADDR)
  ori t0, TAG, 2
#if LITMUS_ORDER == 0
  sd t0, 0(Y_ADDR)
#elif LITMUS_ORDER == 1
  fence w, w
  sd t0, 0(Y_ADDR)
#else
  amoswap.d.rl t1, t0, (Y_ADDR)
#endif
  li a0, 0
#else
#if LITMUS_ORDER == 0
  ld a1, 0(Y_ADDR)
  ld a2, 0(X_ADDR)
#elif LITMUS_ORDER == 1
  ld a1, 0(Y_ADDR)
  fence r, r
  ld a2, 0(X_ADDR)
#else
  lr.d.aq a1, (Y_ADDR)
  ld a2, 0(X_ADDR)
#endif
  IS_VALUE(a3, a1, 2)
  IS_VALUE(a4, a2, 1)
  slli a4, a4, 1
  or a0, a3, a4
#endif
  LITMUS_END
