// FENCE.I over code that the other hart wrote, while the code's L1D install is held
#include "jc_test.h"

// Instruction encodings of li a0, imm and ret
#define LI_A0(imm) ((((imm) & 0xfff) << 20) | 0x513)
#define RET 0x00008067

// Lines of four L1D sets, 4 KiB apart: W1, W2 and W3 in the first three, D, its set's clean
// lines and the code line C in the fourth. The L2 holds the B of W1's write-back and takes one
// write at a time, so W2's write-back waits in the bus unit and W3's and D's stay in the
// write-back buffer.
#define REGION 0x80900000
#define SET_W1 0x400
#define SET_W2 0x800
#define SET_W3 0xa00
#define SET_C 0xc00
#define CODE_LINE (REGION + 15 * 0x1000 + SET_C)

#define SHARED_BASE 0x82200000
#define FLAG_OFS 0x00

  .globl jc_shared
  .globl jc_shared_end
  .set jc_shared, SHARED_BASE
  .set jc_shared_end, SHARED_BASE + 0x1000

// Make the first line of a set dirty, fill the other seven ways with clean lines in order, and
// read a ninth line, so that the pseudo-LRU victim is the dirty line and its write-back starts.
// A second read of each line after a fence returns only once the line is installed.
.macro evict_dirty set
  li t3, REGION + \set
  li t2, 0x1000
  sd t3, 0(t3)
  fence rw, rw
  ld t1, 8(t3)
  fence r, r
  li t4, 8
1:
  add t3, t3, t2
  ld t1, 0(t3)
  fence r, r
  ld t1, 8(t3)
  fence r, r
  addi t4, t4, -1
  bnez t4, 1b
.endm

  .text
  .globl main
main:
  li s2, SHARED_BASE
  li s0, CODE_LINE

#if JC_HART == 0
  // Wait for the flag, which hart 1 raises after a fence that orders its code store before it
  li TESTNUM, 1
1:
  ld t1, FLAG_OFS(s2)
  beqz t1, 1b
  fence.i
  jalr ra, 0(s0)
  li TESTNUM, 2
  li t1, 42
  bne a0, t1, jc_fail
  PASS

#else
  // Hold the bus's writes: W1's B is held, W2 waits in the bus unit, W3 and D in the buffer
  evict_dirty SET_W1
  evict_dirty SET_W2
  evict_dirty SET_W3
  evict_dirty SET_C

  // Write the new code to the cold line C, whose install waits while D's write-back is unsent
  li t0, (RET << 32) | LI_A0(42)
  sd t0, 0(s0)
  fence w, w
  li t0, 1
  sd t0, FLAG_OFS(s2)
  PASS
#endif

#if JC_HART == 0
  // The old code of line C
  .section .code, "ax", @progbits
  .align 6
  .option norvc
  li a0, 7
  ret
#endif
