// 2+2W: hart 0 writes x then y, hart 1 writes y then x
//
// Outcome bit 0: x ends with hart 0's value. Bit 1: y ends with hart 1's value.
// With ordering on both sides, outcome 3 (both first stores last) is forbidden.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0x7
#endif
#define LITMUS_JOIN ld t0, 0(X_ADDR); IS_VALUE(a2, t0, 1); ld t0, 0(Y_ADDR); IS_VALUE(a3, t0, 0x11); \
  slli a3, a3, 1; or a0, a2, a3

#if JC_HART == 0
#define FIRST X_ADDR
#define SECOND Y_ADDR
#define FIRST_K 1
#define SECOND_K 2
#else
#define FIRST Y_ADDR
#define SECOND X_ADDR
#define FIRST_K 0x11
#define SECOND_K 0x12
#endif

  LITMUS_BEGIN
  ori t3, TAG, FIRST_K
  ori t4, TAG, SECOND_K
  sd t3, 0(FIRST)
#if LITMUS_ORDER == 0
  sd t4, 0(SECOND)
#elif LITMUS_ORDER == 1
  fence w, w
  sd t4, 0(SECOND)
#else
  amoswap.d.rl t1, t4, (SECOND)
#endif
  li a0, 0
  LITMUS_END
