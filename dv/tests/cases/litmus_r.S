// R: hart 0 writes x then y, hart 1 writes y then reads x
//
// Outcome bit 0: y ends with hart 1's value. Bit 1: hart 1 read the new x.
// With ordering on both sides, outcome 1 is forbidden.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0xd
#endif
#define LITMUS_JOIN ld t0, 0(Y_ADDR); IS_VALUE(a2, t0, 0x11); slli a1, a1, 1; or a0, a1, a2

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
  sd t3, 0(Y_ADDR)
  ld a1, 0(X_ADDR)
#elif LITMUS_ORDER == 1
  sd t3, 0(Y_ADDR)
  fence w, r
  ld a1, 0(X_ADDR)
#else
  amoswap.d.aqrl t1, t3, (Y_ADDR)
  lr.d.aqrl a1, (X_ADDR)
#endif
  IS_VALUE(a0, a1, 1)
#endif
  LITMUS_END
