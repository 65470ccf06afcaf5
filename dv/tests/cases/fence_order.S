// A store to a cold line, an ordering instruction and an I/O store, the mark
#include "jc_test.h"

#define ORDER_FENCE_W_O 1
#define ORDER_FENCE_IORW 2
#define ORDER_FENCE_TSO 3
#define ORDER_AMOSWAP_RL 4
#define ORDER_SC_RL 5

#define MARK_ADDR (0x0200f000 + 8 * JC_HART)
#define STORE_LINE (0x80600000 + 0x40 * JC_HART)
#define VALUE_STORE (0x5a5a00005a5a0000 + JC_HART)

  .text
  .globl main
main:
  li TESTNUM, 1
  li s0, STORE_LINE
  li s1, VALUE_STORE
  la s2, sync_word
  li s3, MARK_ADDR

  // The final memory check judges the store, and no load reads its line after it
  sd s1, 8(s0)
#if ORDER == ORDER_FENCE_W_O
  fence w, o
#elif ORDER == ORDER_FENCE_IORW
  fence iorw, iorw
#elif ORDER == ORDER_FENCE_TSO
  fence.tso
#elif ORDER == ORDER_AMOSWAP_RL
  amoswap.d.rl a0, s1, (s2)
#elif ORDER == ORDER_SC_RL
1:
  lr.d a0, (s2)
  sc.d.rl a1, s1, (s2)
  bnez a1, 1b
#endif
  sw TESTNUM, 0(s3)
  PASS

  .section .taken, "aw", @progbits
  .align 6
  .dword 0x0123456789abcdef, 0x1111111111111111, 0, 0, 0, 0, 0, 0

  .data
  .align 6
sync_word:
  .dword 0
