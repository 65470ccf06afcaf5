// Sv39 translation, permissions, Svade faults and SFENCE.VMA
#include "priv_test.h"

// Virtual pages of the 4 KiB table, and the 2 MiB window at 0xC000_0000
#define VA_2M 0xC0000000
#define VA_4K(index) (0xC0200000 + (index) * 4096)
#define VALUE_A 0x1111
#define VALUE_B 0x2222

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Root: identity gigapage for S mode, user alias gigapage, and a level-1 table
  la s0, root
  li s1, 0x80000000
  SET_PTE(s0, 2, s1, PTE_RWX_AD | PTE_G)
  SET_PTE(s0, 1, s1, PTE_RWX_AD | PTE_U)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)

  // A gigapage whose PPN is not aligned, and walks that leave memory
  li s1, 0x80200000
  SET_PTE(s0, 4, s1, PTE_RWX_AD)
  li s1, 0x40000000
  SET_PTE(s0, 5, s1, PTE_V)
  li s1, 1
  slli s1, s1, 40
  SET_PTE(s0, 6, s1, PTE_V)

  // Level 1: a 2 MiB data page, the level-0 table, a misaligned megapage, a pointer with A set
  li s1, 0x80000000
  SET_PTE(s2, 0, s1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  la s3, l0_table
  SET_PTE(s2, 1, s3, PTE_V)
  li s1, 0x80001000
  SET_PTE(s2, 2, s1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  SET_PTE(s2, 3, s3, PTE_V | PTE_A)

  // Level 0: one 4 KiB page of each kind
  la s4, page_a
  la s5, page_b
  SET_PTE(s3, 0, s4, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  SET_PTE(s3, 1, s4, PTE_V | PTE_R | PTE_A | PTE_D)
  SET_PTE(s3, 2, s4, PTE_V | PTE_R | PTE_W | PTE_D)
  SET_PTE(s3, 3, s4, PTE_V | PTE_R | PTE_W | PTE_A)
  SET_PTE(s3, 4, s4, PTE_V | PTE_X | PTE_A)
  SET_PTE(s3, 5, s4, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D)
  SET_PTE(s3, 6, s4, PTE_R | PTE_W | PTE_A | PTE_D)
  SET_PTE(s3, 7, s4, PTE_V | PTE_W | PTE_A | PTE_D)
  SET_PTE(s3, 8, s4, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  li t0, 1
  slli t0, t0, 54
  ld t1, 64(s3)
  or t1, t1, t0
  sd t1, 64(s3)
  li s1, 1
  slli s1, s1, 40
  SET_PTE(s3, 9, s1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  SET_PTE(s3, 10, s5, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  la s1, code_page
  SET_PTE(s3, 11, s1, PTE_V | PTE_X | PTE_A)
  SET_PTE(s3, 12, s1, PTE_V | PTE_X | PTE_U | PTE_A)
  SET_PTE(s3, 13, s1, PTE_V | PTE_X)
  la s1, cross_page
  SET_PTE(s3, 14, s1, PTE_V | PTE_X | PTE_A)
  SET_PTE(s3, 16, s4, PTE_V)

  // Turn on Sv39 with ASID 0
  li TESTNUM, 1
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  csrr a0, satp
  FAIL_IF_NE(a0, t0)
  sfence.vma

  // S mode runs through the identity gigapage and reads the 2 MiB and 4 KiB pages
  li TESTNUM, 2
  MRET_TO(PRV_S, s_start)
s_start:
  la t0, page_a
  li t1, 0x80000000
  sub t0, t0, t1
  li t1, VA_2M
  add t0, t0, t1
  ld a0, 0(t0)
  CHECK(a0, VALUE_A)
  li t0, VA_4K(0)
  ld a0, 0(t0)
  CHECK(a0, VALUE_A)
  li t1, 0x3333
  sd t1, 8(t0)
  la t0, page_a
  ld a0, 8(t0)
  CHECK(a0, 0x3333)
  li t0, VA_4K(10)
  ld a0, 0(t0)
  CHECK(a0, VALUE_B)
  CHECK_NO_TRAP

  // A read-only page refuses stores and AMOs, which report a store page fault
  li TESTNUM, 3
  li a1, VA_4K(1)
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
ro_store:
  sd a0, 0(a1)
  CHECK_TRAP_AT(ro_store, 0, 15, VA_4K(1))
  CLEAR_TRAP
ro_amo:
  amoadd.d a0, a0, (a1)
  CHECK_TRAP_AT(ro_amo, 0, 15, VA_4K(1))
  CLEAR_TRAP

  // Svade: A clear faults every access, D clear faults stores
  li TESTNUM, 4
  li a1, VA_4K(2)
a_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(a_load, 0, 13, VA_4K(2))
  CLEAR_TRAP
a_lr:
  lr.d a0, (a1)
  CHECK_TRAP_AT(a_lr, 0, 13, VA_4K(2))
  CLEAR_TRAP
  li a1, VA_4K(3) + 16
  ld a0, -16(a1)
  CHECK(a0, VALUE_A)
  CHECK_NO_TRAP
d_store:
  sw a0, 0(a1)
  CHECK_TRAP_AT(d_store, 0, 15, VA_4K(3) + 16)
  CLEAR_TRAP
d_sc:
  sc.d a0, a0, (a1)
  CHECK_TRAP_AT(d_sc, 0, 15, VA_4K(3) + 16)
  CLEAR_TRAP

  // MXR opens execute-only pages to loads
  li TESTNUM, 5
  li a1, VA_4K(4)
x_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(x_load, 0, 13, VA_4K(4))
  CLEAR_TRAP
  li t0, MSTATUS_MXR
  csrs sstatus, t0
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  CHECK_NO_TRAP
  li t0, MSTATUS_MXR
  csrc sstatus, t0

  // SUM opens user pages to S-mode loads and stores, never to fetches
  li TESTNUM, 6
  li a1, VA_4K(5)
sum_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(sum_load, 0, 13, VA_4K(5))
  CLEAR_TRAP
sum_store:
  sd a0, 0(a1)
  CHECK_TRAP_AT(sum_store, 0, 15, VA_4K(5))
  CLEAR_TRAP
  li t0, MSTATUS_SUM
  csrs sstatus, t0
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  CHECK_NO_TRAP
  la TRAP_RESUME, sum_fetch_back
  li t0, VA_4K(12)
sum_fetch:
  jalr ra, 0(t0)
sum_fetch_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_4K(12)
  FAIL_IF_NE(TRAP_EPC, t0)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP
  li t0, MSTATUS_SUM
  csrc sstatus, t0

  // Invalid and reserved PTE forms
  li TESTNUM, 7
  li a1, VA_4K(6)
inv_v:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_v, 0, 13, VA_4K(6))
  CLEAR_TRAP
  li a1, VA_4K(7)
inv_w:
  sd a0, 0(a1)
  CHECK_TRAP_AT(inv_w, 0, 15, VA_4K(7))
  CLEAR_TRAP
  li a1, VA_4K(8)
inv_rsvd:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_rsvd, 0, 13, VA_4K(8))
  CLEAR_TRAP
  li a1, VA_4K(16)
inv_level0:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_level0, 0, 13, VA_4K(16))
  CLEAR_TRAP
  li a1, 0xC0600000
inv_pointer_a:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_pointer_a, 0, 13, 0xC0600000)
  CLEAR_TRAP
  li a1, 0xC0400000
inv_mega:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_mega, 0, 13, 0xC0400000)
  CLEAR_TRAP
  li a1, 0x100000000
inv_giga:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_giga, 0, 13, 0x100000000)
  CLEAR_TRAP
  li a1, 0xFFFFFFC000000000
inv_unmapped:
  sd a0, 0(a1)
  CHECK_TRAP_AT(inv_unmapped, 0, 15, 0xFFFFFFC000000000)
  CLEAR_TRAP
  li a1, 0x4000000000
inv_canonical:
  ld a0, 0(a1)
  CHECK_TRAP_AT(inv_canonical, 0, 13, 0x4000000000)
  CLEAR_TRAP

  // Walks and leaves outside memory give access faults
  li TESTNUM, 8
  li a1, 0x140000000
acc_io_table:
  ld a0, 0(a1)
  CHECK_TRAP_AT(acc_io_table, 0, 5, 0x140000000)
  CLEAR_TRAP
  li a1, 0x180000000
acc_high_table:
  sd a0, 0(a1)
  CHECK_TRAP_AT(acc_high_table, 0, 7, 0x180000000)
  CLEAR_TRAP
  li a1, VA_4K(9)
acc_high_leaf:
  ld a0, 0(a1)
  CHECK_TRAP_AT(acc_high_leaf, 0, 5, VA_4K(9))
  CLEAR_TRAP

  // Fetches from a supervisor page, a page with A clear, and across a page into an invalid one
  li TESTNUM, 9
  li t0, VA_4K(11)
  jalr ra, 0(t0)
  CHECK(a0, 0x5a)
  CHECK_NO_TRAP
  la TRAP_RESUME, fetch_a_back
  li t0, VA_4K(13)
  jalr ra, 0(t0)
fetch_a_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_4K(13)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP
  la TRAP_RESUME, fetch_cross_back
  li t0, VA_4K(14) + 4094
  jalr ra, 0(t0)
fetch_cross_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_4K(14) + 4094
  FAIL_IF_NE(TRAP_EPC, t0)
  li t0, VA_4K(15)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP

  // SFENCE.VMA after a PTE store, with each operand form; a2 names ASID 0, which satp holds
  li TESTNUM, 10
  li a2, 0
  li a1, VA_4K(10)
  ld a0, 0(a1)
  CHECK(a0, VALUE_B)
  la s3, l0_table
  la s4, page_a
  SET_PTE(s3, 10, s4, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sfence.vma a1, zero
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  la s5, page_b
  SET_PTE(s3, 10, s5, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sfence.vma zero, zero
  ld a0, 0(a1)
  CHECK(a0, VALUE_B)
  SET_PTE(s3, 10, s4, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sfence.vma zero, a2
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  SET_PTE(s3, 10, s5, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sfence.vma a1, a2
  ld a0, 0(a1)
  CHECK(a0, VALUE_B)
  CHECK_NO_TRAP

  // satp from S mode: a reserved mode is ignored, the ASID keeps 16 bits
  li TESTNUM, 11
  csrr s1, satp
  li t0, 0x3000000000000000
  csrw satp, t0
  csrr a0, satp
  FAIL_IF_NE(a0, s1)
  li t0, 0xffff << 44
  or t0, t0, s1
  csrw satp, t0
  sfence.vma
  csrr a0, satp
  FAIL_IF_NE(a0, t0)
  li t0, VA_4K(0)
  ld a0, 0(t0)
  CHECK(a0, VALUE_A)
  csrw satp, s1
  sfence.vma
  TO_M
  CLEAR_TRAP

  // U mode: user pages only, and page faults delegated to S mode
  li TESTNUM, 12
  MRET_TO_USER(u_start)
u_start:
  li a1, VA_4K(5)
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  sd a0, 8(a1)
  CHECK_NO_TRAP
  li a1, VA_4K(0)
u_load:
  ld a0, 0(a1)
  CHECK(TRAP_CAUSE, 13)
  FAIL_IF_NE(TRAP_TVAL, a1)
  li t0, MSTATUS_MPP
  and t0, TRAP_STATUS, t0
  CHECK(t0, 0)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  li t0, (1 << 12) | (1 << 13) | (1 << 15)
  csrw medeleg, t0
  MRET_TO_USER(u_deleg)
u_deleg:
  li a1, VA_4K(0)
  ld a0, 0(a1)
  CHECK(TRAP_CAUSE, 13)
  FAIL_IF_NE(TRAP_TVAL, a1)
  andi t0, TRAP_STATUS, MSTATUS_SPP
  CHECK(t0, 0)
  CLEAR_TRAP
  la a1, u_data
  sd a0, 0(a1)
  CHECK(TRAP_CAUSE, -1)
  la TRAP_RESUME, u_fetch_back
  li t0, VA_4K(11)
  jalr ra, 0(t0)
u_fetch_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_4K(11)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  csrw medeleg, zero

  // MPRV in M mode translates loads and stores with MPP, fetches stay bare
  li TESTNUM, 13
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  li a1, VA_4K(0)
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  li a1, VA_4K(5)
mprv_s_user:
  ld a0, 0(a1)
  CHECK_TRAP_AT(mprv_s_user, 0, 13, VA_4K(5))
  CLEAR_TRAP
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld a0, 0(a1)
  CHECK(a0, VALUE_A)
  li a1, VA_4K(0)
mprv_u_super:
  sd a0, 0(a1)
  CHECK_TRAP_AT(mprv_u_super, 0, 15, VA_4K(0))
  CLEAR_TRAP
  li t0, MSTATUS_MPRV
  csrc mstatus, t0

  // An address that is not sign-extended from bit 38
  li TESTNUM, 14
  MRET_TO(PRV_S, s_last)
s_last:
  li a1, 0x8000000080000000
s_noncanonical:
  ld a0, 0(a1)
  CHECK_TRAP_AT(s_noncanonical, 0, 13, 0x8000000080000000)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  csrw satp, zero
  sfence.vma

  PASS

  PRIV_HANDLERS

  // Code reached through the 4 KiB table
  .section .text.pages, "ax"
  .align 12
code_page:
  li a0, 0x5a
  ret
  .align 12

  // The last two bytes of the page hold the lower half of a NOP
cross_page:
  .skip 4094, 0
  .2byte 0x0013
  .2byte 0x0000
  .align 12

  .data
  .align 12
root:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
page_a:
  .dword VALUE_A
  .zero 4088
page_b:
  .dword VALUE_B
  .zero 4088
u_data:
  .dword 0
