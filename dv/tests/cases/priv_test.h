// Privilege test macros and trap handlers
#ifndef PRIV_TEST_H
#define PRIV_TEST_H

#include "jc_test.h"

// Privilege modes and mstatus fields
#define PRV_U 0
#define PRV_S 1
#define PRV_M 3
#define MSTATUS_SIE 0x2
#define MSTATUS_MIE 0x8
#define MSTATUS_SPIE 0x20
#define MSTATUS_MPIE 0x80
#define MSTATUS_SPP 0x100
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPRV 0x20000
#define MSTATUS_SUM 0x40000
#define MSTATUS_MXR 0x80000
#define MSTATUS_TVM 0x100000
#define MSTATUS_TW 0x200000
#define MSTATUS_TSR 0x400000

// Sv39 PTE bits
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_RWX_AD (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

// PMP configuration bits
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18
#define PMP_L 0x80

// The user alias maps virtual PA - USER_OFFSET to PA with U set
#define USER_OFFSET 0x40000000
#define SATP_SV39 0x8000000000000000

// Values of a7 that ask the handlers for a mode switch
#define CALL_TO_M 0x4d
#define CALL_TO_S 0x53

// Enter mode at label through MRET, with MPIE clear
#define MRET_TO(mode, label)       \
  li t0, MSTATUS_MPP | MSTATUS_MPIE; \
  csrc mstatus, t0;                \
  li t0, (mode) << 11;             \
  csrs mstatus, t0;                \
  la t0, label;                    \
  csrw mepc, t0;                   \
  mret

// Enter U mode at the user alias of label
#define MRET_TO_USER(label)        \
  li t0, MSTATUS_MPP | MSTATUS_MPIE; \
  csrc mstatus, t0;                \
  la t0, label;                    \
  li t1, USER_OFFSET;              \
  sub t0, t0, t1;                  \
  csrw mepc, t0;                   \
  mret

// Return to M or S mode at the next instruction
#define TO_M        \
  li a7, CALL_TO_M; \
  ecall;            \
  li a7, 0

// Return to M mode through an illegal instruction, for when ECALL is delegated
#define TO_M_ILLEGAL      \
  li a7, CALL_TO_M;       \
  csrr zero, mscratch;    \
  li a7, 0

#define TO_S        \
  li a7, CALL_TO_S; \
  ecall;            \
  li a7, 0

// Write PTE index of table with the page at pa and flags (registers t0 and t1 are used)
#define SET_PTE(table, index, pa, flags) \
  srli t0, pa, 12;                       \
  slli t0, t0, 10;                       \
  ori t0, t0, flags;                     \
  li t1, (index) * 8;                    \
  add t1, t1, table;                     \
  sd t0, 0(t1)

// Check the last trap's cause, its epc at label plus offset, and tval
#define CHECK_TRAP_AT(label, offset, cause, tval) \
  CHECK(TRAP_CAUSE, cause);                       \
  la t5, label;                                   \
  li t4, offset;                                  \
  add t5, t5, t4;                                 \
  beq TRAP_EPC, t5, 9997f;                        \
  j jc_fail;                                      \
9997:                                             \
  CHECK(TRAP_TVAL, tval)

#define CHECK_NO_TRAP \
  CHECK(TRAP_CAUSE, -1)

// Check an illegal-instruction trap at label, whose tval holds the instruction
#define CHECK_ILLEGAL(label)      \
  CHECK(TRAP_CAUSE, 2);           \
  la t5, label;                   \
  beq TRAP_EPC, t5, 9996f;        \
  j jc_fail;                      \
9996:                             \
  lwu t4, 0(t5);                  \
  beq TRAP_TVAL, t4, 9995f;       \
  j jc_fail;                      \
9995:                             \
  CLEAR_TRAP

// Both handlers record cause, epc, tval and status in the jc_test.h registers. They step
// over a 4-byte instruction, resume at TRAP_RESUME after a fetch fault, switch modes on the
// calls above, and clear the enable bit of an interrupt they take. Tests are assembled
// without compressed instructions, so every trapping instruction is 4 bytes long.
#define PRIV_HANDLERS                \
  .align 6;                          \
priv_m_trap:                         \
  csrr TRAP_CAUSE, mcause;           \
  csrr TRAP_EPC, mepc;               \
  csrr TRAP_TVAL, mtval;             \
  csrr TRAP_STATUS, mstatus;         \
  bgez TRAP_CAUSE, 1f;               \
  li t5, 1;                          \
  sll t5, t5, TRAP_CAUSE;            \
  csrc mie, t5;                      \
  mret;                              \
1:                                   \
  li t5, 1;                          \
  beq TRAP_CAUSE, t5, 4f;            \
  li t5, 12;                         \
  beq TRAP_CAUSE, t5, 4f;            \
  li t5, CALL_TO_M;                  \
  bne a7, t5, 2f;                    \
  li t5, 2;                          \
  beq TRAP_CAUSE, t5, 5f;            \
  li t5, 8;                          \
  beq TRAP_CAUSE, t5, 5f;            \
  li t5, 9;                          \
  bne TRAP_CAUSE, t5, 2f;            \
5:                                   \
  addi t6, TRAP_EPC, 4;              \
  li t5, 0x80000000;                 \
  bgeu t6, t5, 3f;                   \
  li t5, USER_OFFSET;                \
  add t6, t6, t5;                    \
3:                                   \
  csrw mepc, t6;                     \
  li t5, MSTATUS_MPP;                \
  csrs mstatus, t5;                  \
  mret;                              \
2:                                   \
  addi t6, TRAP_EPC, 4;              \
  csrw mepc, t6;                     \
  mret;                              \
4:                                   \
  csrw mepc, TRAP_RESUME;            \
  mret;                              \
  .align 6;                          \
priv_s_trap:                         \
  csrr TRAP_CAUSE, scause;           \
  csrr TRAP_EPC, sepc;               \
  csrr TRAP_TVAL, stval;             \
  csrr TRAP_STATUS, sstatus;         \
  bgez TRAP_CAUSE, 1f;               \
  li t5, 1;                          \
  sll t5, t5, TRAP_CAUSE;            \
  csrc sie, t5;                      \
  sret;                              \
1:                                   \
  li t5, 1;                          \
  beq TRAP_CAUSE, t5, 4f;            \
  li t5, 12;                         \
  beq TRAP_CAUSE, t5, 4f;            \
  li t5, 8;                          \
  bne TRAP_CAUSE, t5, 2f;            \
  li t5, CALL_TO_S;                  \
  bne a7, t5, 2f;                    \
  addi t6, TRAP_EPC, 4;              \
  li t5, 0x80000000;                 \
  bgeu t6, t5, 3f;                   \
  li t5, USER_OFFSET;                \
  add t6, t6, t5;                    \
3:                                   \
  csrw sepc, t6;                     \
  li t5, MSTATUS_SPP;                \
  csrs sstatus, t5;                  \
  sret;                              \
2:                                   \
  addi t6, TRAP_EPC, 4;              \
  csrw sepc, t6;                     \
  sret;                              \
4:                                   \
  csrw sepc, TRAP_RESUME;            \
  sret

// Point both trap vectors at the handlers and open all memory to S and U through PMP entry 15
#define PRIV_SETUP              \
  la t0, priv_m_trap;           \
  csrw mtvec, t0;               \
  la t0, priv_s_trap;           \
  csrw stvec, t0;               \
  li t0, 0x3fffffffff;          \
  csrw pmpaddr15, t0;           \
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56; \
  csrw pmpcfg2, t0;             \
  CLEAR_TRAP

#endif
