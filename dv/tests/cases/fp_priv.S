// FP in S and U mode under Sv39
#include "priv_test.h"

#define ONE_D 0x3ff0000000000000
#define THREE_D 0x4008000000000000
#define HALF_S 0x3f000000
#define NAN_BOX 0xffffffff00000000
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15
#define FFLAGS_NX 0x1
#define SSTATUS_FS 0x6000
#define SSTATUS_SD 0x8000000000000000

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Root: identity gigapage for S mode, user alias gigapage, and a level-1 table whose
  // level-0 table maps one supervisor page at VA_SUPER
  la s0, root
  li s1, 0x80000000
  SET_PTE(s0, 2, s1, PTE_RWX_AD | PTE_G)
  SET_PTE(s0, 1, s1, PTE_RWX_AD | PTE_U)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l0_table
  SET_PTE(s2, 1, s3, PTE_V)
  la s4, super_page
  SET_PTE(s3, 0, s4, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

  // Turn on Sv39 with FS dirty from M mode
  li TESTNUM, 1
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MRET_TO(PRV_S, s_start)

  // S mode: arithmetic, loads and stores through the identity gigapage, and flags
s_start:
  li TESTNUM, 2
  csrw fflags, zero
  la s5, fp_data
  fld fa0, 0(s5)
  fld fa1, 8(s5)
  fadd.d fa2, fa0, fa1
  fsd fa2, 16(s5)
  ld a0, 16(s5)
  CHECK(a0, THREE_D)
  li t0, 3
  fcvt.d.l fa3, t0
  fdiv.d fa4, fa0, fa3
  csrr a1, fflags
  CHECK(a1, FFLAGS_NX)
  csrr a2, sstatus
  srli a2, a2, 63
  CHECK(a2, 1)

  // S mode: the supervisor page of the level-0 table, FLW and FSW
  li TESTNUM, 3
  li s1, 0xC0200000
  li t0, HALF_S
  fmv.w.x fa5, t0
  fsw fa5, 4(s1)
  flw fa6, 4(s1)
  fmv.x.d a0, fa6
  CHECK(a0, NAN_BOX | HALF_S)
  fmadd.s fa7, fa6, fa6, fa6
  fsw fa7, 8(s1)
  lwu a1, 8(s1)
  CHECK(a1, 0x3f400000)

  // Back to M, then U mode through the user alias
  TO_M
  li TESTNUM, 4
  MRET_TO_USER(u_start)
u_start:
  // la is PC-relative, so it gives the user alias here
  la s5, fp_data
  fld ft0, 0(s5)
  fld ft1, 8(s5)
  fmul.d ft2, ft0, ft1
  fsd ft2, 24(s5)
  ld a0, 24(s5)
  li t0, 0x4000000000000000
  FAIL_IF_NE(a0, t0)
  fsqrt.d ft3, ft1
  fcvt.l.d a1, ft3, rtz
  CHECK(a1, 1)
  frflags a2
  CHECK(a2, FFLAGS_NX)

  // U mode: the supervisor page faults for an FP load and an FP store
  li TESTNUM, 5
  li s1, 0xC0200000
  CLEAR_TRAP
u_load:
  fld ft4, 0(s1)
  CHECK_TRAP(u_load, CAUSE_LOAD_PAGE, 0xC0200000)
  CLEAR_TRAP
u_store:
  fsw ft0, 8(s1)
  li t2, 0xC0200008
  CHECK(TRAP_CAUSE, CAUSE_STORE_PAGE)
  FAIL_IF_NE(TRAP_TVAL, t2)
  CLEAR_TRAP
  TO_M

  // M mode reads back what U mode stored, and bare translation again
  li TESTNUM, 6
  csrw satp, zero
  sfence.vma
  la s5, fp_data
  ld a0, 24(s5)
  li t0, 0x4000000000000000
  FAIL_IF_NE(a0, t0)
  PASS

  PRIV_HANDLERS

  .data
  .align 6
fp_data:
  .dword ONE_D, 0x4000000000000000, 0, 0
  .align 12
root:
  .space 4096
l1_table:
  .space 4096
l0_table:
  .space 4096
super_page:
  .space 4096
