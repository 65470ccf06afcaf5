// Message passing with FP data: hart 0 writes x with FSD, then y, and hart 1 reads y, then x
// with FLD and FLW
//
// Outcome bit 0: hart 1 read the new y. Bit 1: its FLD read the new x. Bit 2: its FLW read the
// new low word of x. With fences on both sides, a new y with an old x is forbidden, and so is
// an FLD that read the new x before an FLW that read the old one (CoRR).
#include "litmus.h"

#define LITMUS_ALLOWED 0xd1
#define LITMUS_JOIN mv a0, a1

  LITMUS_BEGIN
#if JC_HART == 0
  ori t0, TAG, 1
  fmv.d.x ft0, t0
  fsd ft0, 0(X_ADDR)
  ori t0, TAG, 2
  fence w, w
  sd t0, 0(Y_ADDR)
  li a0, 0
#else
  ld a1, 0(Y_ADDR)
  fence r, r
  fld ft1, 0(X_ADDR)
  flw ft2, 0(X_ADDR)
  fmv.x.d a2, ft1
  fmv.x.w a5, ft2
  IS_VALUE(a3, a1, 2)
  IS_VALUE(a4, a2, 1)
  IS_VALUE(a6, a5, 1)
  slli a4, a4, 1
  slli a6, a6, 2
  or a0, a3, a4
  or a0, a0, a6
#endif
  LITMUS_END
