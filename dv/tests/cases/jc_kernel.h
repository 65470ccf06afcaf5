// Kernel support
#ifndef JC_KERNEL_H
#define JC_KERNEL_H

#include <stdint.h>

// Print the expected result on the host and check it on the target
#ifdef JC_HOST
#include <stdio.h>
#define JC_KERNEL_MAIN(kernel)                                             \
  int main(void) {                                                         \
    printf("#define JC_EXPECTED 0x%016llxull\n", (unsigned long long)kernel()); \
    return 0;                                                              \
  }
#else
#define JC_KERNEL_MAIN(kernel) \
  int main(void) { return kernel() == JC_EXPECTED ? 0 : 1; }
#endif

// Keep the compiler from folding a value
#define JC_OPAQUE(value) __asm__ volatile("" : "+r"(value))

static inline uint64_t jc_mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  return x;
}

#endif
