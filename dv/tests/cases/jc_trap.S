// Recording trap handler
#include "jc_test.h"

  // Record cause, epc and tval, then resume after the trapping instruction
  .text
  .align 2
  .globl jc_trap_handler
jc_trap_handler:
  csrr TRAP_STATUS, mstatus
  csrr TRAP_CAUSE, mcause
  csrr TRAP_EPC, mepc
  csrr TRAP_TVAL, mtval
  bltz TRAP_CAUSE, 3f
  li t5, 1
  beq TRAP_CAUSE, t5, 2f

  // Step over a 2- or 4-byte instruction
  lhu t5, 0(TRAP_EPC)
  andi t5, t5, 3
  li t4, 3
  addi t6, TRAP_EPC, 2
  bne t5, t4, 1f
  addi t6, TRAP_EPC, 4
1:
  csrw mepc, t6
  mret

  // A fetch fault resumes at TRAP_RESUME
2:
  csrw mepc, TRAP_RESUME
  mret

  // An interrupt clears the supervisor software-pending bit and returns
3:
  csrci mip, 2
  mret

  .globl jc_use_trap_handler
jc_use_trap_handler:
  la t5, jc_trap_handler
  csrw mtvec, t5
  ret
