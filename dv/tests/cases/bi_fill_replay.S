// A fill that a back-invalidate keeps from being installed serves younger loads, or an LR, of its
// line, and the second agent writes the line before an older load reads it
#include "jc_mailbox.h"

#define VALUE_NEW 0x4e4e4e4e4e4e4e4e

// One I/O load of a chain, whose address depends on the last one and whose value is zero
#define IO_LINK                  \
  ld t5, INJ_MAILBOX_ACK(t4);    \
  andi t5, t5, 0;                \
  add t4, t4, t5

  .text
  .globl main
main:
  la s0, slow_line
  li s1, VALUE_NEW
  li t0, INJ_MAILBOX
  ld s6, INJ_MAILBOX_ACK(t0)
  addi s6, s6, 1

#ifndef FILL_LR
  // The agent writes word 0 after the response. The older load's address waits for a chain of
  // I/O loads, so it misses only after the response, while the younger loads join the miss
  // that the back-invalidate meets. The chain is unrolled, so that the younger loads issue
  // while it waits.
  li TESTNUM, 1
  MBOX_DATA(s1)
  MBOX_POST(CMD_BI_AGENT_WRITE, CMD_READ_OPEN | CMD_WAIT_READ, s0)
  li t4, INJ_MAILBOX
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  IO_LINK
  add t6, s0, t5
  ld a0, 0(t6)
  ld a1, 0(s0)
  ld a2, 8(s0)
  MBOX_WAIT(s6)
  FAIL_IF_NE(a0, s1)
  FAIL_IF_NE(a1, s1)
  CHECK(a2, 0x0000000022222222)
#else
  // The agent writes word 1 after the response. The LR is served by the fill that is not
  // installed, so it holds no reservation and the SC fails. The cycle of the LR's commit is
  // read for the log.
  li TESTNUM, 2
  addi t6, s0, 8
  MBOX_DATA(s1)
  MBOX_POST(CMD_BI_AGENT_WRITE, CMD_READ_OPEN | CMD_WAIT_READ, t6)
  lr.d a0, (s0)
  csrr a3, cycle
  sc.d a1, s1, (s0)
  MBOX_WAIT(s6)
  CHECK(a0, 0x0000000011111111)
  beqz a1, jc_fail
  ld a2, 8(s0)
  FAIL_IF_NE(a2, s1)
  ld a0, 0(s0)
  CHECK(a0, 0x0000000011111111)
#endif
  PASS

  .section .held, "aw", @progbits
  .align 12
slow_line:
  .dword 0x0000000011111111, 0x0000000022222222, 0, 0, 0, 0, 0, 0
