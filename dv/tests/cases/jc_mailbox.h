// Requests to the testbench through its I/O mailbox
#ifndef JC_MAILBOX_H
#define JC_MAILBOX_H

#include "jc_test.h"

// I/O words of the testbench's mailbox (+inj_mailbox): ERR_INJ value, expected event, answer,
// command of the L2 model and its data
#define INJ_MAILBOX 0x0200e000
#define INJ_MAILBOX_ARM 0
#define INJ_MAILBOX_EXPECT 8
#define INJ_MAILBOX_ACK 16
#define INJ_MAILBOX_CMD 24
#define INJ_MAILBOX_DATA 32

// Commands: back-invalidate a line with the batch, send the batch, back-invalidate a line whose
// response lets the second agent write the data word, let the second agent read a word after
// back-invalidating its line, and let the second agent take a line and write the data word
#define CMD_BI_ADD 1
#define CMD_BI_SEND 2
#define CMD_BI_AGENT_WRITE 3
#define CMD_AGENT_READ 4
#define CMD_AGENT_TAKE 5
#define CMD_DIRTY 0x01
#define CMD_READ_OPEN 0x02
#define CMD_WAIT_READ 0x04

// ERR_INJ fields and targets, and the event codes of ERR_STATUS
#define INJ_ARM_BIT 0x1
#define INJ_DOUBLE 0x2
#define INJ_TARGET(t) ((t) << 4)
#define INJ_BIT0(b) ((b) << 8)
#define INJ_BIT1(b) ((b) << 16)
#define ARRAY_L1I_TAG 0
#define ARRAY_L1I_DATA 1
#define ARRAY_L1D_TAG 2
#define ARRAY_L1D_DATA 3
#define ARRAY_ITLB 4
#define ARRAY_DTLB 5
#define ARRAY_L2TLB 6
#define EVT_CORRECTED 1
#define EVT_REFETCHED 2
#define EVT_POISON_TRAP 3
#define EVT_WB_POISON 4
#define EVT_TAG_LOSS 5
#define EVT_BUS_WB 6
#define EVT_BUS_IO_ST 7
#define EVT_BUS_ST_FILL 8
#define EVT_BUS_FAULT 9

// Arm ERR_INJ and wait until the testbench has written it (t0 to t2 are used)
#define INJ_ARM(value)          \
  li t0, INJ_MAILBOX;           \
  ld t2, INJ_MAILBOX_ACK(t0);   \
  li t1, value;                 \
  sd t1, INJ_MAILBOX_ARM(t0);   \
  addi t2, t2, 1;               \
9990:                           \
  ld t1, INJ_MAILBOX_ACK(t0);   \
  bne t1, t2, 9990b

// Name an event that the testbench must find in ERR_LOG, for the address in reg
#define INJ_EXPECT(code, array, reg)                 \
  li t0, INJ_MAILBOX;                                \
  li t1, ((code) << 48) | ((array) << 52);           \
  or t1, t1, reg;                                    \
  sd t1, INJ_MAILBOX_EXPECT(t0)

// Name the next event of its code that the testbench must find in ERR_LOG, in the order named
#define INJ_EXPECT_NEXT(code, array, reg)                      \
  li t0, INJ_MAILBOX;                                          \
  li t1, ((code) << 48) | ((array) << 52) | (1 << 55);         \
  or t1, t1, reg;                                              \
  sd t1, INJ_MAILBOX_EXPECT(t0)

// Name the next event of its code that this hart's accesses must log, in the order named among
// this hart's events, with this hart in ERR_LOG.HART
#define INJ_EXPECT_HART_NEXT(code, array, reg)                                   \
  li t0, INJ_MAILBOX;                                                            \
  li t1, ((code) << 48) | ((array) << 52) | (1 << 55) | (1 << 56) | (JC_HART << 57); \
  or t1, t1, reg;                                                                \
  sd t1, INJ_MAILBOX_EXPECT(t0)

// Send a command for the address in reg with flags and wait for its answer (t0 to t2 are used)
#define MBOX_CMD(op, flags, reg)                    \
  li t0, INJ_MAILBOX;                               \
  ld t2, INJ_MAILBOX_ACK(t0);                       \
  li t1, ((op) << 56) | ((flags) << 48);            \
  or t1, t1, reg;                                   \
  sd t1, INJ_MAILBOX_CMD(t0);                       \
  addi t2, t2, 1;                                   \
9991:                                               \
  ld t1, INJ_MAILBOX_ACK(t0);                       \
  bne t1, t2, 9991b

// Send a command without waiting for its answer, and wait until the answers reach the count in
// reg with MBOX_WAIT (t0 to t2 are used)
#define MBOX_POST(op, flags, reg)                   \
  li t0, INJ_MAILBOX;                               \
  li t1, ((op) << 56) | ((flags) << 48);            \
  or t1, t1, reg;                                   \
  sd t1, INJ_MAILBOX_CMD(t0)

#define MBOX_WAIT(reg)                              \
  li t0, INJ_MAILBOX;                               \
  mv t2, reg;                                       \
9992:                                               \
  ld t1, INJ_MAILBOX_ACK(t0);                       \
  bltu t1, t2, 9992b

// The data word of the next command
#define MBOX_DATA(reg)                              \
  li t0, INJ_MAILBOX;                               \
  sd reg, INJ_MAILBOX_DATA(t0)

// Wait until the stores have drained into the L1D
#define WAIT_DRAIN     \
  fence rw, rw;        \
  li t0, 400;          \
9980:                  \
  addi t0, t0, -1;     \
  bnez t0, 9980b

#endif
