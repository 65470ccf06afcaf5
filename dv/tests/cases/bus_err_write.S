// Bus errors on an I/O store and on a write-back
#include "jc_mailbox.h"

// The I/O window and the first page of the held section answer writes with an error
#define IO_WINDOW 0x02010000
#define WAY_STRIDE 4096
#define CONFLICTS 16

  .text
  .globl main
main:
  // The I/O store has committed, so only err_irq and the log report it
  li TESTNUM, 1
  li s0, IO_WINDOW + 8
  INJ_EXPECT(EVT_BUS_IO_ST, 7, s0)
  li s1, 0x1234
  sd s1, 0(s0)
  fence iorw, iorw

  // A dirty line of the window leaves by eviction, and its data is lost
  li TESTNUM, 2
  la s2, lost_line
  INJ_EXPECT(EVT_BUS_WB, 7, s2)
  li s3, 0x5a5a5a5a5a5a5a5a
  sd s3, 0(s2)
  fence rw, rw
  li t1, WAY_STRIDE
  mv t2, s2
  li t3, CONFLICTS
1:
  add t2, t2, t1
  ld t4, 0(t2)
  addi t3, t3, -1
  bnez t3, 1b

  // Wait for both errors
  li t0, 3000
2:
  addi t0, t0, -1
  bnez t0, 2b
  PASS

  .section .held, "aw", @progbits
  .align 12
lost_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .space WAY_STRIDE * (CONFLICTS + 1)
