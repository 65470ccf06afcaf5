// CoRR: hart 0 writes x twice, hart 1 reads x twice
//
// Each read is classed 0 (an older iteration's value), 1 (the first store) or 2 (the
// second store), and the outcome is the first class plus three times the second. A second
// read older in coherence than the first is forbidden whatever the ordering, so the
// allowed outcomes are 0, 3, 4, 6, 7 and 8.
#include "litmus.h"

#define LITMUS_ALLOWED 0x1d9
#define LITMUS_JOIN mv a0, a1

  LITMUS_BEGIN
#if JC_HART == 0
  ori t0, TAG, 1
  sd t0, 0(X_ADDR)
  ori t0, TAG, 2
  sd t0, 0(X_ADDR)
  li a0, 0
#else
  ld a1, 0(X_ADDR)
  ld a2, 0(X_ADDR)
  IS_VALUE(a3, a1, 1)
  IS_VALUE(a4, a1, 2)
  slli a4, a4, 1
  or a3, a3, a4
  IS_VALUE(a4, a2, 1)
  IS_VALUE(a5, a2, 2)
  slli a5, a5, 1
  or a4, a4, a5
  li t0, 3
  mul a4, a4, t0
  add a0, a3, a4
#endif
  LITMUS_END
