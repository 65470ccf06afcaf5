// RV64C compressed instructions
#include "jc_test.h"

  .data
  .align 6
cdata:
  .space 512

  .text
  .globl main
main:
  .option push
  .option rvc
  la s1, cdata

  // c.li, c.addi, c.addiw, c.lui
  li TESTNUM, 1
  c.li a0, -32
  CHECK(a0, -32)
  li TESTNUM, 2
  c.li a0, 31
  c.addi a0, -32
  CHECK(a0, -1)
  li TESTNUM, 3
  c.addi a0, 31
  CHECK(a0, 30)
  li TESTNUM, 4
  li a0, 0x7fffffff
  c.addiw a0, 1
  CHECK(a0, 0xffffffff80000000)
  li TESTNUM, 5
  li a0, 0x12345678ffffffff
  c.addiw a0, 0
  CHECK(a0, -1)
  li TESTNUM, 6
  c.lui a0, 0x1f
  CHECK(a0, 0x1f000)
  li TESTNUM, 7
  c.lui a0, 0xfffff
  CHECK(a0, 0xfffffffffffff000)
  li TESTNUM, 8
  c.lui a0, 0xfffe0
  CHECK(a0, 0xfffffffffffe0000)

  // c.addi16sp and c.addi4spn
  li TESTNUM, 10
  mv s2, sp
  c.addi16sp sp, -512
  sub a0, s2, sp
  CHECK(a0, 512)
  li TESTNUM, 11
  c.addi16sp sp, 496
  sub a0, s2, sp
  CHECK(a0, 16)
  li TESTNUM, 12
  c.addi16sp sp, 16
  c.addi4spn a0, sp, 1020
  sub a0, a0, sp
  CHECK(a0, 1020)
  li TESTNUM, 13
  c.addi4spn a0, sp, 4
  sub a0, a0, sp
  CHECK(a0, 4)

  // Shifts by 1, 31 and 63
  li TESTNUM, 20
  li a0, 1
  c.slli a0, 63
  CHECK(a0, 0x8000000000000000)
  li TESTNUM, 21
  c.srai a0, 63
  CHECK(a0, -1)
  li TESTNUM, 22
  c.srli a0, 63
  CHECK(a0, 1)
  li TESTNUM, 23
  li a0, 0x8000000000000000
  c.srai a0, 31
  CHECK(a0, 0xffffffff00000000)
  li TESTNUM, 24
  c.srli a0, 1
  CHECK(a0, 0x7fffffff80000000)
  li TESTNUM, 25
  c.slli a0, 31
  CHECK(a0, 0xc000000000000000)

  // c.andi and register-register forms
  li TESTNUM, 30
  li a0, 0x1234
  c.andi a0, -32
  CHECK(a0, 0x1220)
  li TESTNUM, 31
  li a0, 0x1234
  c.andi a0, 31
  CHECK(a0, 0x14)
  li TESTNUM, 32
  li a0, 5
  li a1, 7
  c.sub a0, a1
  CHECK(a0, -2)
  li TESTNUM, 33
  li a0, 0xff00
  li a1, 0x0ff0
  c.xor a0, a1
  CHECK(a0, 0xf0f0)
  li TESTNUM, 34
  li a0, 0xff00
  c.or a0, a1
  CHECK(a0, 0xfff0)
  li TESTNUM, 35
  li a0, 0xff00
  c.and a0, a1
  CHECK(a0, 0x0f00)
  li TESTNUM, 36
  li a0, 0x80000000
  li a1, 1
  c.subw a0, a1
  CHECK(a0, 0x7fffffff)
  li TESTNUM, 37
  li a0, 0x7fffffff
  c.addw a0, a1
  CHECK(a0, 0xffffffff80000000)
  li TESTNUM, 38
  li a1, 0x5555
  c.mv a0, a1
  CHECK(a0, 0x5555)
  li TESTNUM, 39
  c.add a0, a1
  CHECK(a0, 0xaaaa)

  // Loads and stores with the largest offsets
  li TESTNUM, 40
  li a0, 0xffffffff89abcdef
  c.sw a0, 124(s1)
  c.lw a1, 124(s1)
  CHECK(a1, 0xffffffff89abcdef)
  li TESTNUM, 41
  li a0, 0x0123456789abcdef
  c.sd a0, 248(s1)
  c.ld a1, 248(s1)
  CHECK(a1, 0x0123456789abcdef)
  li TESTNUM, 42
  c.sd a0, 120(s1)
  c.lw a1, 120(s1)
  CHECK(a1, 0xffffffff89abcdef)
  li TESTNUM, 43
  c.lw a1, 124(s1)
  CHECK(a1, 0x01234567)

  // Stack-pointer forms
  li TESTNUM, 44
  mv s2, sp
  mv sp, s1
  li a0, 0xfedcba9876543210
  c.sdsp a0, 504(sp)
  c.ldsp a1, 504(sp)
  c.sdsp a0, 240(sp)
  li a2, 0x80000001
  c.swsp a2, 252(sp)
  c.lwsp a3, 252(sp)
  c.lwsp a4, 244(sp)
  mv sp, s2
  CHECK(a1, 0xfedcba9876543210)
  li TESTNUM, 45
  CHECK(a3, 0xffffffff80000001)
  li TESTNUM, 46
  CHECK(a4, 0xfffffffffedcba98)

  // Jumps and branches
  li TESTNUM, 50
  li a0, 0
  c.j 1f
  li a0, 1
1:
  CHECK(a0, 0)
  li TESTNUM, 51
  li a0, 0
  c.beqz a0, 2f
  li a0, 1
2:
  CHECK(a0, 0)
  li TESTNUM, 52
  li a0, 5
  c.beqz a0, 8f
  c.bnez a0, 3f
8:
  j jc_fail
3:
  li TESTNUM, 53
  li a0, 3
  li a1, 0
4:
  c.addi a1, 2
  c.addi a0, -1
  c.bnez a0, 4b
  CHECK(a1, 6)

  // c.jr and c.jalr link pc + 2
  li TESTNUM, 54
  la a0, 5f
  c.jr a0
  j jc_fail
5:
  li TESTNUM, 55
  la a0, 6f
  c.jalr a0
7:
  j jc_fail
6:
  la a1, 7b
  FAIL_IF_NE(ra, a1)

  // Hints retire without effect
  li TESTNUM, 60
  li a0, 9
  c.nop
  .hword 0x0005
  .hword 0x4015
  .hword 0x802a
  .hword 0x902a
  .hword 0x0006
  CHECK(a0, 9)
  CHECK(x0, 0)

  .option pop
  PASS
