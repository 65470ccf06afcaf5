// Bus errors on I/O loads and on the fill of a committed store
#include "jc_mailbox.h"

// The I/O window answers reads and writes with an error, and so does the first page of the
// held section
#define IO_WINDOW 0x02020000
#define CAUSE_LOAD_ACCESS 5

// The last trap was a load access fault at label with the address in reg
#define CHECK_LOAD_FAULT(label, reg) \
  CHECK(TRAP_CAUSE, CAUSE_LOAD_ACCESS); \
  la t5, label;                      \
  FAIL_IF_NE(TRAP_EPC, t5);          \
  FAIL_IF_NE(TRAP_TVAL, reg)

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  call jc_use_trap_handler
  li s0, IO_WINDOW

  // Integer I/O loads of each size take a precise load access fault and write nothing
  li TESTNUM, 1
  INJ_EXPECT(EVT_BUS_FAULT, 7, s0)
  li a0, 0x77
  CLEAR_TRAP
load_1:
  ld a0, 0(s0)
  CHECK_LOAD_FAULT(load_1, s0)
  CHECK(a0, 0x77)

  li TESTNUM, 2
  addi s1, s0, 12
  CLEAR_TRAP
load_2:
  lw a0, 12(s0)
  CHECK_LOAD_FAULT(load_2, s1)
  CHECK(a0, 0x77)

  li TESTNUM, 3
  addi s1, s0, 17
  CLEAR_TRAP
load_3:
  lbu a0, 17(s0)
  CHECK_LOAD_FAULT(load_3, s1)
  CHECK(a0, 0x77)

  // FP I/O loads of both sizes fault the same way and leave their register
  li TESTNUM, 4
  fmv.d.x fa0, zero
  addi s1, s0, 24
  CLEAR_TRAP
load_4:
  fld fa0, 24(s0)
  CHECK_LOAD_FAULT(load_4, s1)
  fmv.x.d a0, fa0
  CHECK(a0, 0)

  li TESTNUM, 5
  addi s1, s0, 36
  CLEAR_TRAP
load_5:
  flw fa0, 36(s0)
  CHECK_LOAD_FAULT(load_5, s1)
  fmv.x.d a0, fa0
  CHECK(a0, 0)

  // An I/O load behind a miss, with the good value ready in the register
  li TESTNUM, 6
  la s2, good
  li a0, 0x55
  CLEAR_TRAP
  ld t3, 0(s2)
load_6:
  lh a0, 2(s0)
  addi s1, s0, 2
  CHECK_LOAD_FAULT(load_6, s1)
  CHECK(a0, 0x55)
  CHECK(t3, 0x0102030405060708)

  // A committed store misses on a line whose read fails. Its bytes are discarded and err_irq
  // rises, without a trap.
  li TESTNUM, 7
  la s3, fill_line
  INJ_EXPECT(EVT_BUS_ST_FILL, 7, s3)
  li t1, 0x1234
  CLEAR_TRAP
  sd t1, 8(s3)
  fence rw, rw
  li t0, 3000
1:
  addi t0, t0, -1
  bnez t0, 1b
  CHECK(TRAP_CAUSE, -1)

  ld ra, 0(sp)
  addi sp, sp, 16
  PASS

  .data
  .align 6
good:
  .dword 0x0102030405060708, 0

  .section .held, "aw", @progbits
  .align 12
fill_line:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
