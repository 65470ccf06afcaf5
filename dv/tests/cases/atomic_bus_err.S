// LR, SC and AMOs whose line fill fails, once and on every read
#include "jc_test.h"

// Lines whose first read alone fails, lines whose every read ends with SLVERR and with DECERR,
// and a line that reads normally, each hart its own
#define ONCE_LINES (0x80500000 + JC_HART * 0x10000)
#define SLVERR_LINES (0x80560000 + JC_HART * 0x10000)
#define DECERR_LINES (0x80540000 + JC_HART * 0x10000)
#define GOOD_LINES (0x80600000 + JC_HART * 0x10000)
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_ACCESS 7

// An SC without a reservation fails, and it may do so without reading its line, which the
// interface leaves open. Accept a failure without a trap, or cause 7 at label with the address.
#define CHECK_SC_FAILED(label, address)            \
  li t6, -1;                                       \
  bne TRAP_CAUSE, t6, 9994f;                       \
  FAIL_IF_EQ(a1, zero);                            \
  j 9993f;                                         \
9994:                                              \
  CHECK_TRAP(label, CAUSE_STORE_ACCESS, address);  \
  CHECK(a1, 0x5a5a);                               \
9993:

  .text
  .globl main
main:
  call jc_use_trap_handler
  li s1, ONCE_LINES
  li s2, SLVERR_LINES
  li s3, DECERR_LINES
  li s4, GOOD_LINES
  li a2, 0x1234

  // LR whose line fails once, then LR and SC of the same word succeed
  li TESTNUM, 1
  CLEAR_TRAP
  li a0, 0x5a5a
lr_once:
  lr.d a0, (s1)
  CHECK_TRAP(lr_once, CAUSE_LOAD_ACCESS, ONCE_LINES)
  CHECK(a0, 0x5a5a)
  CLEAR_TRAP
  lr.d a0, (s1)
  sc.d a1, a2, (s1)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a0, 0)
  CHECK(a1, 0)
  ld a0, 0(s1)
  CHECK(a0, 0x1234)

  // SC with no reservation on a line that fails once, and again
  li TESTNUM, 2
  CLEAR_TRAP
  li a1, 0x5a5a
  addi t3, s1, 64
sc_once:
  sc.d a1, a2, (t3)
  CHECK_SC_FAILED(sc_once, ONCE_LINES + 64)
  CLEAR_TRAP
  li a1, 0x5a5a
sc_once_again:
  sc.d a1, a2, (t3)
  CHECK_SC_FAILED(sc_once_again, ONCE_LINES + 64)

  // SC after an LR of another line, whose own line fails once
  li TESTNUM, 3
  CLEAR_TRAP
  lr.d a0, (s4)
  li a1, 0x5a5a
  addi t3, s1, 128
sc_other_once:
  sc.d a1, a2, (t3)
  CHECK_SC_FAILED(sc_other_once, ONCE_LINES + 128)

  // AMO whose line fails once writes nothing, then succeeds
  li TESTNUM, 4
  CLEAR_TRAP
  li a0, 0x5a5a
  addi t3, s1, 192
amo_once:
  amoadd.d a0, a2, (t3)
  CHECK_TRAP(amo_once, CAUSE_STORE_ACCESS, ONCE_LINES + 192)
  CHECK(a0, 0x5a5a)
  CLEAR_TRAP
  ld a0, 192(s1)
  CHECK(a0, 0)
  amoadd.d a0, a2, (t3)
  CHECK(TRAP_CAUSE, -1)
  CHECK(a0, 0)
  ld a0, 192(s1)
  CHECK(a0, 0x1234)

  // A word AMO whose line fails once
  li TESTNUM, 5
  CLEAR_TRAP
  li a0, 0x5a5a
  addi t3, s1, 256 + 4
amo_w_once:
  amoswap.w a0, a2, (t3)
  CHECK_TRAP(amo_w_once, CAUSE_STORE_ACCESS, ONCE_LINES + 256 + 4)
  CHECK(a0, 0x5a5a)

  // Every read fails, with SLVERR and then with DECERR: each access traps, and again when
  // it is repeated
  li TESTNUM, 6
  CLEAR_TRAP
lr_slverr:
  lr.d a0, (s2)
  CHECK_TRAP(lr_slverr, CAUSE_LOAD_ACCESS, SLVERR_LINES)
  CLEAR_TRAP
lr_slverr_again:
  lr.d a0, (s2)
  CHECK_TRAP(lr_slverr_again, CAUSE_LOAD_ACCESS, SLVERR_LINES)
  li TESTNUM, 7
  CLEAR_TRAP
  li a1, 0x5a5a
  addi t3, s2, 64
sc_slverr:
  sc.d a1, a2, (t3)
  CHECK_SC_FAILED(sc_slverr, SLVERR_LINES + 64)
  li TESTNUM, 8
  CLEAR_TRAP
  addi t3, s2, 128
amo_slverr:
  amoor.d a0, a2, (t3)
  CHECK_TRAP(amo_slverr, CAUSE_STORE_ACCESS, SLVERR_LINES + 128)
  li TESTNUM, 9
  CLEAR_TRAP
lr_decerr:
  lr.w a0, (s3)
  CHECK_TRAP(lr_decerr, CAUSE_LOAD_ACCESS, DECERR_LINES)
  li TESTNUM, 10
  CLEAR_TRAP
  li a1, 0x5a5a
  addi t3, s3, 64
sc_decerr:
  sc.w a1, a2, (t3)
  CHECK_SC_FAILED(sc_decerr, DECERR_LINES + 64)
  li TESTNUM, 11
  CLEAR_TRAP
  addi t3, s3, 128
amo_decerr:
  amomax.d a0, a2, (t3)
  CHECK_TRAP(amo_decerr, CAUSE_STORE_ACCESS, DECERR_LINES + 128)
  CLEAR_TRAP
amo_decerr_again:
  amomax.d a0, a2, (t3)
  CHECK_TRAP(amo_decerr_again, CAUSE_STORE_ACCESS, DECERR_LINES + 128)
  PASS
