// Store buffering: each hart writes its own location, then reads the other's
//
// Outcome bit 0: hart 0 read the new y. Bit 1: hart 1 read the new x.
// With a full fence or RCsc atomics on both sides, both old (outcome 0) is forbidden.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0xe
#endif
#define LITMUS_JOIN slli a1, a1, 1; or a0, a0, a1

#if JC_HART == 0
#define MINE X_ADDR
#define OTHER Y_ADDR
#define MINE_K 1
#define OTHER_K 0x11
#else
#define MINE Y_ADDR
#define OTHER X_ADDR
#define MINE_K 0x11
#define OTHER_K 1
#endif

  LITMUS_BEGIN
  ori t0, TAG, MINE_K
#if LITMUS_ORDER == 0
  sd t0, 0(MINE)
  ld a1, 0(OTHER)
#elif LITMUS_ORDER == 1
  sd t0, 0(MINE)
  fence rw, rw
  ld a1, 0(OTHER)
#else
  amoswap.d.aqrl t1, t0, (MINE)
  lr.d.aqrl a1, (OTHER)
#endif
  IS_VALUE(a0, a1, OTHER_K)
  LITMUS_END
