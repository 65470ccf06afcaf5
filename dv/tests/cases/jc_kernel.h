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

// Repeat f(s), f(s + 1) and so on, for tables filled at compile time
#define JC_REP2(f, s) f(s) f((s) + 1)
#define JC_REP4(f, s) JC_REP2(f, s) JC_REP2(f, (s) + 2)
#define JC_REP8(f, s) JC_REP4(f, s) JC_REP4(f, (s) + 4)
#define JC_REP16(f, s) JC_REP8(f, s) JC_REP8(f, (s) + 8)
#define JC_REP32(f, s) JC_REP16(f, s) JC_REP16(f, (s) + 16)
#define JC_REP64(f, s) JC_REP32(f, s) JC_REP32(f, (s) + 32)
#define JC_REP128(f, s) JC_REP64(f, s) JC_REP64(f, (s) + 64)
#define JC_REP256(f, s) JC_REP128(f, s) JC_REP128(f, (s) + 128)
#define JC_REP512(f, s) JC_REP256(f, s) JC_REP256(f, (s) + 256)
#define JC_REP1024(f, s) JC_REP512(f, s) JC_REP512(f, (s) + 512)
#define JC_REP2048(f, s) JC_REP1024(f, s) JC_REP1024(f, (s) + 1024)
#define JC_REP4096(f, s) JC_REP2048(f, s) JC_REP2048(f, (s) + 2048)

static inline uint64_t jc_mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  return x;
}

#endif
