// A line that the L2 model's second agent holds, read and written by the core, then read by the agent
#include "jc_mailbox.h"

#define VALUE_AGENT 0xa6e7a6e7a6e7a6e7
#define VALUE_CORE 0xc0de0000c0de0000

  .text
  .globl main
main:
  la s0, shared_line
  addi s1, s0, 8

  // The agent holds the line and has written word 0, so the L2 must take it back for the read
  li TESTNUM, 1
  li s2, VALUE_AGENT
  MBOX_DATA(s2)
  MBOX_CMD(CMD_AGENT_TAKE, 0, s0)
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s2)

  // The core writes word 1, and the agent's read must see it after the back-invalidate
  li TESTNUM, 2
  li s3, VALUE_CORE
  sd s3, 8(s0)
  fence rw, rw
  MBOX_DATA(s3)
  MBOX_CMD(CMD_AGENT_READ, CMD_DIRTY, s1)

  // The core reads both words back through a new fill
  li TESTNUM, 3
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s2)
  ld a0, 8(s0)
  FAIL_IF_NE(a0, s3)
  PASS

  .data
  .align 6
shared_line:
  .dword 0x1111111111111111, 0x2222222222222222, 0, 0, 0, 0, 0, 0
