// Load buffering: each hart reads the other's location, then writes its own
//
// Outcome bit 0: hart 0 read the new x. Bit 1: hart 1 read the new y.
// With a fence or acquire loads on both sides, both new (outcome 3) is forbidden.
// Without them RVWMO allows it.
#include "litmus.h"

#if LITMUS_ORDER == 0
#define LITMUS_ALLOWED 0xf
#else
#define LITMUS_ALLOWED 0x7
#endif
#define LITMUS_JOIN slli a1, a1, 1; or a0, a0, a1

#if JC_HART == 0
#define MINE Y_ADDR
#define OTHER X_ADDR
#define MINE_K 1
#define OTHER_K 0x11
#else
#define MINE X_ADDR
#define OTHER Y_ADDR
#define MINE_K 0x11
#define OTHER_K 1
#endif

  LITMUS_BEGIN
  ori t3, TAG, MINE_K
#if LITMUS_ORDER == 0
  ld a1, 0(OTHER)
  sd t3, 0(MINE)
#elif LITMUS_ORDER == 1
  ld a1, 0(OTHER)
  fence r, w
  sd t3, 0(MINE)
#else
  lr.d.aq a1, (OTHER)
  sd t3, 0(MINE)
#endif
  IS_VALUE(a0, a1, OTHER_K)
  LITMUS_END
