// L1-resident integer kernel with four independent chains
#include "jc_kernel.h"

#define WORDS 512
#define PASSES 48

static uint64_t table[WORDS];

static uint64_t intkernel(void) {
  for (unsigned i = 0; i < WORDS; i++) table[i] = jc_mix(i + 1);

  uint64_t a = 1;
  uint64_t b = 2;
  uint64_t c = 3;
  uint64_t d = 4;
  for (unsigned pass = 0; pass < PASSES; pass++) {
    for (unsigned i = 0; i < WORDS; i += 4) {
      const uint64_t w0 = table[i];
      const uint64_t w1 = table[i + 1];
      const uint64_t w2 = table[i + 2];
      const uint64_t w3 = table[i + 3];
      a = (a + w0) ^ (w1 >> 3);
      b = (b ^ w1) + (w2 << 5);
      c = (c + w2) - (w3 >> 7);
      d = (d ^ w3) + (w0 >> 11);
      a += b >> 13;
      c ^= d << 2;
    }
    JC_OPAQUE(a);
  }
  return a ^ (b * 3) ^ (c * 5) ^ (d * 7);
}

JC_KERNEL_MAIN(intkernel)
