// Start-up code
  .section .text.init, "ax"
  .globl _start
_start:
  // Clear the register file
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  // Set up traps, stack and global pointer
  la t0, jc_default_trap
  csrw mtvec, t0
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, jc_stack_top

#ifdef __riscv_flen
  // Turn the FPU on
  li t0, 1 << 13
  csrs mstatus, t0
#endif

  call main
  j jc_exit

  // Report a0 through tohost: zero passes, anything else fails with that code
  .globl jc_exit
jc_exit:
  li t0, 1
  beqz a0, 1f
  slli t0, a0, 1
  ori t0, t0, 1
1:
  la t1, tohost
  sd t0, 0(t1)
2:
  j 2b

  // Fail with the test number in s11
  .globl jc_fail
jc_fail:
  mv a0, s11
  bnez a0, 1f
  li a0, 0x3ff
1:
  j jc_exit

  // An unexpected trap fails with 0x400 plus its cause
  .align 2
jc_default_trap:
  csrr a0, mcause
  andi a0, a0, 0x3f
  ori a0, a0, 0x400
  j jc_exit

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .section .stack, "aw", @nobits
  .align 4
  .space 16384
  .globl jc_stack_top
jc_stack_top:
