// Four back-invalidates at once: a dirty line with a slow B, a clean line, a line with a read in
// flight and a line that is not cached
#include "jc_mailbox.h"

#define VALUE_DIRTY 0x0123456789abcdef

  .text
  .globl main
main:
  la s0, dirty_line
  la s1, clean_line
  la s2, slow_line
  la s3, cold_line

  // Make the first line dirty and the second clean
  li TESTNUM, 1
  li s4, VALUE_DIRTY
  sd s4, 0(s0)
  ld s5, 0(s1)
  fence rw, rw

  // Name the four lines, then send them while a load of the slow line waits for its fill
  li TESTNUM, 2
  MBOX_CMD(CMD_BI_ADD, CMD_DIRTY, s0)
  MBOX_CMD(CMD_BI_ADD, 0, s1)
  MBOX_CMD(CMD_BI_ADD, CMD_READ_OPEN, s2)
  MBOX_CMD(CMD_BI_ADD, 0, s3)
  li t0, INJ_MAILBOX
  ld s6, INJ_MAILBOX_ACK(t0)
  addi s6, s6, 1
  MBOX_POST(CMD_BI_SEND, 0, zero)
  ld s7, 0(s2)
  MBOX_WAIT(s6)

  // Every line reads back as it was
  li TESTNUM, 3
  li t0, 3000
1:
  addi t0, t0, -1
  bnez t0, 1b
  ld a0, 0(s0)
  FAIL_IF_NE(a0, s4)
  ld a0, 0(s1)
  FAIL_IF_NE(a0, s5)
  ld a0, 0(s2)
  CHECK(a0, 0x5105105105105105)
  FAIL_IF_NE(a0, s7)
  ld a0, 0(s3)
  CHECK(a0, 0xc01dc01dc01dc01d)
  PASS

  .section .held, "aw", @progbits
  .align 12
dirty_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .align 12
slow_line:
  .dword 0x5105105105105105, 0, 0, 0, 0, 0, 0, 0

  .data
  .align 6
clean_line:
  .dword 0x0c1ea40c1ea40c1e, 0, 0, 0, 0, 0, 0, 0
cold_line:
  .dword 0xc01dc01dc01dc01d, 0, 0, 0, 0, 0, 0, 0
