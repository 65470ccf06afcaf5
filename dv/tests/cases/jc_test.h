// Assembly test macros
#ifndef JC_TEST_H
#define JC_TEST_H

#ifndef JC_HART
#define JC_HART 0
#endif

#define TESTNUM s11

// Fail unless reg holds value
#define CHECK(reg, value) \
  li t6, value;           \
  beq reg, t6, 9999f;     \
  j jc_fail;              \
9999:

// Fail when two registers differ or match
#define FAIL_IF_NE(a, b) \
  beq a, b, 9999f;       \
  j jc_fail;             \
9999:

#define FAIL_IF_EQ(a, b) \
  bne a, b, 9999f;       \
  j jc_fail;             \
9999:

// Register-register and register-immediate operations
#define TEST_RR(n, op, expect, a, b) \
  li TESTNUM, n;                     \
  li a0, a;                          \
  li a1, b;                          \
  op a2, a0, a1;                     \
  CHECK(a2, expect)

#define TEST_RI(n, op, expect, a, imm) \
  li TESTNUM, n;                       \
  li a0, a;                            \
  op a2, a0, imm;                      \
  CHECK(a2, expect)

// Trap record kept by jc_trap_handler
#define TRAP_CAUSE s8
#define TRAP_EPC s9
#define TRAP_TVAL s10
#define TRAP_RESUME s7
#define TRAP_STATUS s6

#define CLEAR_TRAP \
  li TRAP_CAUSE, -1; \
  li TRAP_EPC, -1;   \
  li TRAP_TVAL, -1

// Check the trap the instruction at label raised
#define CHECK_TRAP(label, cause, tval) \
  CHECK(TRAP_CAUSE, cause);            \
  la t5, label;                        \
  beq TRAP_EPC, t5, 9998f;             \
  j jc_fail;                           \
9998:                                  \
  CHECK(TRAP_TVAL, tval)

#define PASS \
  li a0, 0;  \
  j jc_exit

#endif
