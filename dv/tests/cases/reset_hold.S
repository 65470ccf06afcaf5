// Raises err_irq_o by an I/O store into a write error window, then runs long enough for resets
#include "jc_test.h"

#define IO_ERR_WORD (0x02010000 + JC_HART * 8)
#define SPIN 3000

  .text
  .globl main
main:
  // The failing store, whose B response raises err_irq_o, and a check that nothing trapped
  li t0, IO_ERR_WORD
  li t1, 0x600d
  sd t1, 0(t0)
  fence rw, rw

  // Loads and stores of the data while the testbench resets the core
  la s0, scratch
  li s1, SPIN
  li s2, 0
1:
  sd s1, 0(s0)
  ld t2, 0(s0)
  add s2, s2, t2
  addi s1, s1, -1
  bnez s1, 1b
  li TESTNUM, 1
  CHECK(s2, SPIN * (SPIN + 1) / 2)
  PASS

  .data
  .align 6
scratch:
  .dword 0
