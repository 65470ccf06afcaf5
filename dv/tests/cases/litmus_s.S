// S: hart 0 writes x then y, hart 1 reads y then writes x
//
// Outcome bit 0: hart 1 read the new y. Bit 1: x ends with hart 0's value.
// With ordering on both sides, outcome 3 is forbidden.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0x7
#endif
#define LITMUS_JOIN ld t0, 0(X_ADDR); IS_VALUE(a2, t0, 1); slli a2, a2, 1; or a0, a1, a2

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
  ori t3, TAG, 0x11
#if LITMUS_ORDER == 0
  ld a1, 0(Y_ADDR)
  sd t3, 0(X_ADDR)
#elif LITMUS_ORDER == 1
  ld a1, 0(Y_ADDR)
  fence r, w
  sd t3, 0(X_ADDR)
#else
  lr.d.aq a1, (Y_ADDR)
  sd t3, 0(X_ADDR)
#endif
  IS_VALUE(a0, a1, 2)
#endif
  LITMUS_END
