// Bus errors on PTE reads end the walk with an access fault of the access type
#include "priv_test.h"
#include "jc_mailbox.h"

// The level-0 table lies alone in the L2 model's read error window, which holds nothing else
#define L0_TABLE 0x80400000
#define VA_BAD 0xC0000000
#define VALUE_GOOD 0x600d600d600d600d

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Root: identity gigapage for S mode, and a level-1 table whose first entry points into the window
  la s0, root
  li s1, 0x80000000
  SET_PTE(s0, 2, s1, PTE_RWX_AD | PTE_G)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  li s3, L0_TABLE
  SET_PTE(s2, 0, s3, PTE_V)

  // The walk must log BUS_FAULT with the PTE's line, three times
  li TESTNUM, 1
  INJ_EXPECT(EVT_BUS_FAULT, 7, s3)
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

s_start:
  // A load and a store whose walks fail, then a fetch
  li TESTNUM, 2
  li a1, VA_BAD
  CLEAR_TRAP
bad_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(bad_load, 0, 5, VA_BAD)
  CLEAR_TRAP
bad_store:
  sd a0, 8(a1)
  CHECK_TRAP_AT(bad_store, 0, 7, VA_BAD + 8)
  CLEAR_TRAP
bad_amo:
  amoadd.d a0, a0, (a1)
  CHECK_TRAP_AT(bad_amo, 0, 7, VA_BAD)
  CLEAR_TRAP
  li TESTNUM, 3
  la TRAP_RESUME, fetch_back
  li t0, VA_BAD + 0x40
  jalr ra, 0(t0)
fetch_back:
  CHECK(TRAP_CAUSE, 1)
  li t0, VA_BAD + 0x40
  FAIL_IF_NE(TRAP_EPC, t0)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP

  // Translation through good tables still works
  li TESTNUM, 4
  la t0, good_word
  ld a0, 0(t0)
  CHECK(a0, VALUE_GOOD)
  TO_M
  PASS

  PRIV_HANDLERS

  .data
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
good_word:
  .dword VALUE_GOOD
