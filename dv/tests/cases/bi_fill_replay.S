// A fill that a back-invalidate keeps from being installed serves younger loads of its line, and
// the second agent writes the line before an older load reads it. An LR's fill is installed.
#include "jc_mailbox.h"

#define VALUE_NEW 0x4e4e4e4e4e4e4e4e
#define VALUE_SC 0x5c5c5c5c5c5c5c5c
#define VALUE_STORE 0x5d5d5d5d5d5d5d5d
#define VALUE_AGENT 0x6a6a6a6a6a6a6a6a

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
  // The agent writes word 1 after the response. The LR's read is on the bus when the L2 model's
  // request is accepted, so its MSHR is excepted and installs the line. The LR reserves it and
  // the SC, within the protection, succeeds, so the line leaves dirty with the SC's data. The
  // cycle of the LR's commit is read for the log.
  li TESTNUM, 2
  li s2, VALUE_SC
  addi t6, s0, 8
  MBOX_DATA(s1)
  MBOX_POST(CMD_BI_AGENT_WRITE, CMD_READ_OPEN | CMD_WAIT_READ | CMD_DIRTY, t6)
  lr.d a0, (s0)
  csrr a3, cycle
  sc.d a1, s2, (s0)
  MBOX_WAIT(s6)
  CHECK(a0, 0x0000000011111111)
  bnez a1, jc_fail

  // The second agent reads word 0 after a response, and must find the SC's data
  MBOX_DATA(s2)
  MBOX_CMD(CMD_AGENT_READ, 0, s0)
  ld a2, 8(s0)
  FAIL_IF_NE(a2, s1)
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s2)

  // A store makes the second line dirty, and the L2 model takes it back and holds the B of its
  // write-back. The LR misses while the request is open, so its read is held until the
  // response, after which the agent has written word 0. The LR reads the agent's value, and the
  // SC succeeds.
  li TESTNUM, 3
  la s3, held_line
  li s4, VALUE_STORE
  li s5, VALUE_AGENT
  sd s4, 16(s3)
  fence rw, rw
  MBOX_DATA(s5)
  MBOX_CMD(CMD_BI_AGENT_WRITE, CMD_DIRTY, s3)

  // Wait one more I/O read, so that the line has left before the LR
  ld t1, INJ_MAILBOX_ACK(t0)
  lr.d a0, (s3)
  sc.d a1, s2, (s3)
  FAIL_IF_NE(a0, s5)
  bnez a1, jc_fail
  ld a2, 16(s3)
  FAIL_IF_NE(a2, s4)
  ld a0, 0(s3)
  FAIL_IF_NE(a0, s2)
#endif
  PASS

  .section .held, "aw", @progbits
  .align 12
slow_line:
  .dword 0x0000000011111111, 0x0000000022222222, 0, 0, 0, 0, 0, 0
held_line:
  .dword 0x0000000033333333, 0, 0, 0, 0, 0, 0, 0
