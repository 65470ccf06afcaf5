// PMP regions, matching, the lock bit and PMP checks of page-table walks
#include "priv_test.h"

// Set the configuration byte of one entry in pmpcfg0 or pmpcfg2
#define PMP_CFG(csr, byte, value)   \
  li t0, 0xff << (8 * (byte));      \
  csrc csr, t0;                     \
  li t0, (value) << (8 * (byte));   \
  csrs csr, t0

// Write pmpaddr for a NAPOT region of size bytes at label plus offset
#define PMP_NAPOT_ADDR(csr, label, offset, size) \
  la t0, label;                                  \
  li t1, offset;                                 \
  add t0, t0, t1;                                \
  srli t0, t0, 2;                                \
  ori t0, t0, ((size) >> 3) - 1;                 \
  csrw csr, t0

// Translate M-mode loads and stores as S mode; a trap taken in M mode leaves MPP at U
#define MPRV_AS_S                           \
  li t0, MSTATUS_MPP;                       \
  csrc mstatus, t0;                         \
  li t0, (PRV_S << 11) | MSTATUS_MPRV;      \
  csrs mstatus, t0

#define PMP_TOP_ADDR(csr, label, offset) \
  la t0, label;                          \
  li t1, offset;                         \
  add t0, t0, t1;                        \
  srli t0, t0, 2;                        \
  csrw csr, t0

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Reserved bits, and W without R, read as zero
  li TESTNUM, 1
  PMP_CFG(pmpcfg0, 0, 0x62)
  csrr a0, pmpcfg0
  andi a0, a0, 0xff
  CHECK(a0, 0)
  PMP_CFG(pmpcfg0, 0, 0x7f)
  csrr a0, pmpcfg0
  andi a0, a0, 0xff
  CHECK(a0, 0x1f)
  PMP_CFG(pmpcfg0, 0, 0)
  li t0, 0x3fffffffff
  csrw pmpaddr0, t0
  csrr a0, pmpaddr0
  FAIL_IF_NE(a0, t0)
  csrr a0, pmpaddr20
  CHECK(a0, 0)
  csrr a0, pmpcfg4
  CHECK(a0, 0)

  // Regions: NA4 read-only, NAPOT 256 bytes read-write, TOR with no access
  li TESTNUM, 2
  la t0, pmp_area
  srli t0, t0, 2
  csrw pmpaddr0, t0
  PMP_CFG(pmpcfg0, 0, PMP_NA4 | PMP_R)
  PMP_NAPOT_ADDR(pmpaddr1, pmp_area, 0x100, 256)
  PMP_CFG(pmpcfg0, 1, PMP_NAPOT | PMP_R | PMP_W)
  PMP_TOP_ADDR(pmpaddr2, pmp_area, 0x200)
  PMP_TOP_ADDR(pmpaddr3, pmp_area, 0x300)
  PMP_CFG(pmpcfg0, 3, PMP_TOR)
  csrr a0, pmpcfg0
  li t0, 0x08001b11
  FAIL_IF_NE(a0, t0)

  // M mode ignores entries that are not locked
  la a1, pmp_area
  sw zero, 0(a1)
  sd zero, 0x200(a1)
  ld a0, 0x2f8(a1)
  CHECK_NO_TRAP

  // The same accesses from S mode
  li TESTNUM, 3
  MRET_TO(PRV_S, s_regions)
s_regions:
  la a1, pmp_area
  lw a0, 0(a1)
  CHECK_NO_TRAP
s_na4_store:
  sw a0, 0(a1)
  CHECK(TRAP_CAUSE, 7)
  FAIL_IF_NE(TRAP_TVAL, a1)
  CLEAR_TRAP
s_na4_partial:
  ld a0, 0(a1)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a1)
  CLEAR_TRAP
  li t0, 0x1234
  sd t0, 0x1f8(a1)
  ld a0, 0x1f8(a1)
  CHECK(a0, 0x1234)
  sd t0, 0x100(a1)
  ld a0, 0x1f8(a1)
  sd t0, 0x300(a1)
  CHECK_NO_TRAP
  addi a2, a1, 0x200
s_tor_load:
  lw a0, 0(a2)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  addi a2, a1, 0x2fc
s_tor_store:
  sw a0, 0(a2)
  CHECK(TRAP_CAUSE, 7)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  addi a2, a1, 0x1f0
s_tor_amo:
  amoswap.d a0, a0, (a2)
  CHECK_NO_TRAP
  addi a2, a1, 0x208
  amoswap.d a0, a0, (a2)
  CHECK(TRAP_CAUSE, 7)
  CLEAR_TRAP

  // Fetch from a region without X
  la TRAP_RESUME, s_fetch_back
  addi t0, a1, 0x100
s_fetch:
  jalr ra, 0(t0)
s_fetch_back:
  CHECK(TRAP_CAUSE, 1)
  addi t0, a1, 0x100
  FAIL_IF_NE(TRAP_TVAL, t0)
  FAIL_IF_NE(TRAP_EPC, t0)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP

  // U mode sees the same regions
  li TESTNUM, 4
  MRET_TO(PRV_U, u_regions)
u_regions:
  la a1, pmp_area
  lw a0, 0(a1)
  sd a0, 0x100(a1)
  CHECK_NO_TRAP
  addi a2, a1, 0x200
u_tor_load:
  ld a0, 0(a2)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP

  // An address that no entry matches is refused in S mode and allowed in M mode
  li TESTNUM, 5
  csrw pmpaddr14, zero
  PMP_TOP_ADDR(pmpaddr15, pmp_area, 0x700)
  PMP_CFG(pmpcfg2, 7, PMP_TOR | PMP_R | PMP_W | PMP_X)
  la a1, pmp_area
  ld a0, 0x700(a1)
  CHECK_NO_TRAP
  MRET_TO(PRV_S, s_nomatch)
s_nomatch:
  la a1, pmp_area
  ld a0, 0x6f8(a1)
  CHECK_NO_TRAP
  addi a2, a1, 0x700
  ld a0, 0(a2)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  TO_M
  CLEAR_TRAP
  li t0, 0x3fffffffff
  csrw pmpaddr15, t0
  PMP_CFG(pmpcfg2, 7, PMP_NAPOT | PMP_R | PMP_W | PMP_X)

  // A locked entry binds M mode and ignores writes
  li TESTNUM, 6
  PMP_TOP_ADDR(pmpaddr7, pmp_area, 0x400)
  PMP_CFG(pmpcfg0, 7, PMP_NA4 | PMP_R | PMP_L)
  la a1, pmp_area
  lw a0, 0x400(a1)
  addi a2, a1, 0x400
m_locked_store:
  sw a0, 0(a2)
  CHECK(TRAP_CAUSE, 7)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  PMP_CFG(pmpcfg0, 7, PMP_NA4 | PMP_R | PMP_W)
  li t0, 0
  csrw pmpaddr7, t0
  csrr a0, pmpcfg0
  srli a0, a0, 56
  CHECK(a0, PMP_NA4 | PMP_R | PMP_L)
  csrr a0, pmpaddr7
  addi t0, a1, 0x400
  srli t0, t0, 2
  FAIL_IF_NE(a0, t0)
  sw a0, 0(a2)
  CHECK(TRAP_CAUSE, 7)
  CLEAR_TRAP

  // A locked TOR entry also protects the address register below it
  li TESTNUM, 7
  PMP_TOP_ADDR(pmpaddr8, pmp_area, 0x500)
  PMP_TOP_ADDR(pmpaddr9, pmp_area, 0x600)
  PMP_CFG(pmpcfg2, 1, PMP_TOR | PMP_R | PMP_L)
  csrw pmpaddr8, zero
  csrr a0, pmpaddr8
  la t0, pmp_area
  addi t0, t0, 0x500
  srli t0, t0, 2
  FAIL_IF_NE(a0, t0)
  la a1, pmp_area
  ld a0, 0x5f8(a1)
  CHECK_NO_TRAP
  addi a2, a1, 0x5f8
m_tor_store:
  sd a0, 0(a2)
  CHECK(TRAP_CAUSE, 7)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  sd a0, 0x600(a1)
  CHECK_NO_TRAP

  // Page-table walks read PTEs with S-mode PMP rights
  li TESTNUM, 8
  la s0, root
  li s1, 0x80000000
  SET_PTE(s0, 2, s1, PTE_RWX_AD)
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  MPRV_AS_S
  la a1, pmp_area
  ld a0, 0x1f8(a1)
  CHECK_NO_TRAP
  addi a2, a1, 0x200
m_walk_leaf:
  ld a0, 0(a2)
  CHECK(TRAP_CAUSE, 5)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  PMP_NAPOT_ADDR(pmpaddr10, root, 0, 4096)
  PMP_CFG(pmpcfg2, 2, PMP_NAPOT)
  sfence.vma
  MPRV_AS_S
m_walk_load:
  ld a0, 0x1f8(a1)
  CHECK(TRAP_CAUSE, 5)
  CLEAR_TRAP
  addi a2, a1, 0x1f8
  MPRV_AS_S
m_walk_store:
  sd a0, 0(a2)
  CHECK(TRAP_CAUSE, 7)
  FAIL_IF_NE(TRAP_TVAL, a2)
  CLEAR_TRAP
  PMP_CFG(pmpcfg2, 2, PMP_NAPOT | PMP_R)
  sfence.vma
  MPRV_AS_S
  ld a0, 0x1f8(a1)
  CHECK_NO_TRAP
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  csrw satp, zero
  PMP_CFG(pmpcfg2, 2, 0)
  sfence.vma

  PASS

  PRIV_HANDLERS

  .data
  .align 12
root:
  .zero 4096
pmp_area:
  .zero 4096
