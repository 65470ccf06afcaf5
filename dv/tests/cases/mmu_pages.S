// Sv39 at the top level: more pages than the L1 TLBs hold, Svade in every mode, global pages
// across ASIDs and SFENCE.VMA with each operand form
#include "priv_test.h"

// 48 pages in 24 level-0 tables, more than the DTLB and the walk cache hold
#define REGIONS 24
#define PAGES (2 * REGIONS)
#define PASSES 3
#define VA_POOL 0xC0000000
#define REGION_SHIFT 21
#define VA_PAGE(r, k) (VA_POOL + ((r) << REGION_SHIFT) + (k) * 4096)

// Svade pages in the level-1 entry after the pool
#define VA_SVADE 0xC3000000
#define SV_A_CLEAR 0
#define SV_D_CLEAR 1
#define SV_U_A_CLEAR 2
#define SV_U_D_CLEAR 3
#define SV_X_A_CLEAR 4
#define SV_U_X_A_CLEAR 5
#define VA_SV(n) (VA_SVADE + (n) * 4096)

// A global page and a private one, mapped by both address spaces
#define VA_G 0xE0000000
#define VA_P 0xE0001000
#define ASID_1 1
#define ASID_2 2
#define SATP_ASID_SHIFT 44

// The leaf PTE of level-0 table at index with the page at label
#define LEAF(table, index, label, flags) \
  la t2, label;                        \
  SET_PTE(table, index, t2, flags)

#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

// satp of an address space
#define SATP(reg, root_label, asid) \
  la reg, root_label;             \
  srli reg, reg, 12;              \
  li t0, SATP_SV39 | ((asid) << SATP_ASID_SHIFT); \
  or reg, reg, t0

  .option norvc
  .text
  .globl main
main:
  PRIV_SETUP

  // Both roots: identity gigapage, user alias and the level-1 tables
  la s0, root
  la s1, root_2
  li t2, 0x80000000
  SET_PTE(s0, 2, t2, PTE_RWX_AD | PTE_G)
  SET_PTE(s1, 2, t2, PTE_RWX_AD | PTE_G)
  SET_PTE(s0, 1, t2, PTE_RWX_AD | PTE_U)
  SET_PTE(s1, 1, t2, PTE_RWX_AD | PTE_U)
  la s2, l1_table
  SET_PTE(s0, 3, s2, PTE_V)
  la s3, l1_table_2
  SET_PTE(s1, 3, s3, PTE_V)

  // The pool: level-1 entry r points at level-0 table r, whose entries 0 and 1 map two pages
  la s4, l0_tables
  la s5, pool
  li a3, 0
1:
  slli t3, a3, 12
  add t3, t3, s4
  slli t4, a3, 3
  add t4, t4, s2
  srli t0, t3, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(t4)
  slli t4, a3, 13
  add t4, t4, s5
  srli t0, t4, 12
  slli t0, t0, 10
  ori t0, t0, RW_AD
  sd t0, 0(t3)
  li t1, 1 << 10
  add t0, t0, t1
  sd t0, 8(t3)
  addi a3, a3, 1
  li t1, REGIONS
  bne a3, t1, 1b

  // Svade pages
  la a5, svade_table
  SET_PTE(s2, 24, a5, PTE_V)
  LEAF(a5, SV_A_CLEAR, sv_page, PTE_V | PTE_R | PTE_W | PTE_D)
  LEAF(a5, SV_D_CLEAR, sv_page, PTE_V | PTE_R | PTE_W | PTE_A)
  LEAF(a5, SV_U_A_CLEAR, sv_page, PTE_V | PTE_R | PTE_W | PTE_U | PTE_D)
  LEAF(a5, SV_U_D_CLEAR, sv_page, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A)
  LEAF(a5, SV_X_A_CLEAR, sv_page, PTE_V | PTE_X)
  LEAF(a5, SV_U_X_A_CLEAR, sv_page, PTE_V | PTE_X | PTE_U)

  // The global and the private page of each address space
  la a6, gp_table
  SET_PTE(s2, 256, a6, PTE_V)
  LEAF(a6, 0, page_g, RW_AD | PTE_G)
  LEAF(a6, 1, page_p1, RW_AD)
  la s5, gp_table_2
  SET_PTE(s3, 256, s5, PTE_V)
  LEAF(s5, 0, page_g, RW_AD | PTE_G)
  LEAF(s5, 1, page_p2, RW_AD)

  li TESTNUM, 1
  SATP(t1, root, ASID_1)
  csrw satp, t1
  sfence.vma
  MRET_TO(PRV_S, s_start)

s_start:
  // Write every page in the first pass and read it back in the others, each read waiting for the
  // one before, so that each DTLB miss is served alone
  li TESTNUM, 2
  li a4, 0
2:
  li a3, 0
3:
  srli t3, a3, 1
  slli t3, t3, REGION_SHIFT
  andi t4, a3, 1
  slli t4, t4, 12
  add t3, t3, t4
  li t4, VA_POOL
  add t3, t3, t4
  xori t5, t3, 0x5a5
  bnez a4, 4f
  sd t5, 0(t3)
  j 5f
4:
  andi t0, t6, 0
  add t0, t0, t3
  ld t6, 0(t0)
  FAIL_IF_NE(t6, t5)
5:
  addi a3, a3, 1
  li t1, PAGES
  bne a3, t1, 3b
  addi a4, a4, 1
  li t1, PASSES
  bne a4, t1, 2b
  CHECK_NO_TRAP

  // Svade in S mode: A clear faults loads, stores and AMOs, D clear faults stores and AMOs, and
  // A clear faults a fetch
  li TESTNUM, 3
  li a1, VA_SV(SV_A_CLEAR)
s_a_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(s_a_load, 0, 13, VA_SV(SV_A_CLEAR))
  CLEAR_TRAP
s_a_amo:
  amoor.d a0, a0, (a1)
  CHECK_TRAP_AT(s_a_amo, 0, 15, VA_SV(SV_A_CLEAR))
  CLEAR_TRAP
  li a1, VA_SV(SV_D_CLEAR) + 24
  ld a0, 0(a1)
  CHECK(a0, 0x5ade5ade)
  CHECK_NO_TRAP
s_d_amo:
  amoswap.w a0, a0, (a1)
  CHECK_TRAP_AT(s_d_amo, 0, 15, VA_SV(SV_D_CLEAR) + 24)
  CLEAR_TRAP
s_d_store:
  sb a0, 3(a1)
  CHECK_TRAP_AT(s_d_store, 0, 15, VA_SV(SV_D_CLEAR) + 27)
  CLEAR_TRAP
  la TRAP_RESUME, s_fetch_back
  li t0, VA_SV(SV_X_A_CLEAR) + 8
  jalr ra, 0(t0)
s_fetch_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_SV(SV_X_A_CLEAR) + 8
  FAIL_IF_NE(TRAP_EPC, t0)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP

  // A global page keeps its mapping in the second address space, a private one does not
  li TESTNUM, 4
  li a1, VA_G
  li a2, VA_P
  ld a0, 0(a1)
  CHECK(a0, 0x6106106106106106)
  ld a0, 0(a2)
  CHECK(a0, 0x1111111111111111)
  SATP(t1, root_2, ASID_2)
  csrw satp, t1
  ld a0, 0(a1)
  CHECK(a0, 0x6106106106106106)
  ld a0, 0(a2)
  CHECK(a0, 0x2222222222222222)
  SATP(t1, root, ASID_1)
  csrw satp, t1
  ld a0, 0(a2)
  CHECK(a0, 0x1111111111111111)
  CHECK_NO_TRAP

  // SFENCE.VMA after a PTE store, with address and ASID, ASID alone, address alone and neither
  li TESTNUM, 5
  la a6, gp_table
  LEAF(a6, 1, page_p3, RW_AD)
  li t1, ASID_1
  sfence.vma a2, t1
  ld a0, 0(a2)
  CHECK(a0, 0x3333333333333333)
  LEAF(a6, 1, page_p1, RW_AD)
  li t1, ASID_1
  sfence.vma zero, t1
  ld a0, 0(a2)
  CHECK(a0, 0x1111111111111111)
  LEAF(a6, 1, page_p3, RW_AD)
  sfence.vma a2, zero
  ld a0, 0(a2)
  CHECK(a0, 0x3333333333333333)
  LEAF(a6, 0, page_g2, RW_AD | PTE_G)
  sfence.vma a1, zero
  ld a0, 0(a1)
  CHECK(a0, 0x6226226226226226)
  LEAF(a6, 0, page_g, RW_AD | PTE_G)
  sfence.vma zero, zero
  ld a0, 0(a1)
  CHECK(a0, 0x6106106106106106)
  CHECK_NO_TRAP
  TO_M

  // MPRV translates M-mode loads, stores and AMOs with MPP, so Svade faults them with their tval
  li TESTNUM, 6
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  li a1, VA_SV(SV_A_CLEAR) + 8
m_s_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(m_s_load, 0, 13, VA_SV(SV_A_CLEAR) + 8)
  CLEAR_TRAP
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  li a1, VA_SV(SV_D_CLEAR) + 16
m_s_store:
  sd a0, 0(a1)
  CHECK_TRAP_AT(m_s_store, 0, 15, VA_SV(SV_D_CLEAR) + 16)
  CLEAR_TRAP

  // The handler leaves MPP at M, so MPP is set to U again for each access
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  li a1, VA_SV(SV_U_A_CLEAR) + 32
m_u_amo:
  amoadd.d a0, a0, (a1)
  CHECK_TRAP_AT(m_u_amo, 0, 15, VA_SV(SV_U_A_CLEAR) + 32)
  CLEAR_TRAP
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  li a1, VA_SV(SV_U_D_CLEAR) + 40
  ld a0, 0(a1)
  CHECK(a0, 0)
m_u_store:
  sw a0, 0(a1)
  CHECK_TRAP_AT(m_u_store, 0, 15, VA_SV(SV_U_D_CLEAR) + 40)
  CLEAR_TRAP
  li t0, MSTATUS_MPRV
  csrc mstatus, t0

  // Svade in U mode, with the handler in M mode
  li TESTNUM, 7
  MRET_TO_USER(u_start)
u_start:
  li a1, VA_SV(SV_U_A_CLEAR)
u_a_load:
  ld a0, 0(a1)
  CHECK_TRAP_AT(u_a_load, 0, 13, VA_SV(SV_U_A_CLEAR))
  CLEAR_TRAP
u_a_store:
  sd a0, 0(a1)
  CHECK_TRAP_AT(u_a_store, 0, 15, VA_SV(SV_U_A_CLEAR))
  CLEAR_TRAP
  li a1, VA_SV(SV_U_D_CLEAR)
  ld a0, 0(a1)
  CHECK(a0, 0x5ade)
u_d_amo:
  amomax.d a0, a0, (a1)
  CHECK_TRAP_AT(u_d_amo, 0, 15, VA_SV(SV_U_D_CLEAR))
  CLEAR_TRAP
  la TRAP_RESUME, u_fetch_back
  li t0, VA_SV(SV_U_X_A_CLEAR) + 4
  jalr ra, 0(t0)
u_fetch_back:
  CHECK(TRAP_CAUSE, 12)
  li t0, VA_SV(SV_U_X_A_CLEAR) + 4
  FAIL_IF_NE(TRAP_EPC, t0)
  FAIL_IF_NE(TRAP_TVAL, t0)
  CLEAR_TRAP
  TO_M
  PASS

  PRIV_HANDLERS

  .data
  .align 12
root:
  .space 4096
root_2:
  .space 4096
l1_table:
  .space 4096
l1_table_2:
  .space 4096
svade_table:
  .space 4096
gp_table:
  .space 4096
gp_table_2:
  .space 4096
sv_page:
  .dword 0x5ade, 0, 0, 0x5ade5ade
  .space 4096 - 32
page_g:
  .dword 0x6106106106106106
  .space 4088
page_g2:
  .dword 0x6226226226226226
  .space 4088
page_p1:
  .dword 0x1111111111111111
  .space 4088
page_p2:
  .dword 0x2222222222222222
  .space 4088
page_p3:
  .dword 0x3333333333333333
  .space 4088

  .bss
  .align 12
l0_tables:
  .space 4096 * REGIONS
pool:
  .space 4096 * PAGES
