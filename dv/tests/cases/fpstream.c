// FP kernel over arrays that miss in the L1D
#include "jc_kernel.h"

#define N 2560
#define GATHERS 512

static double x[N];
static double y[N];
static float scale[GATHERS];
static uint32_t gather[GATHERS];

static uint64_t bits_of(double value) {
  union {
    double d;
    uint64_t u;
  } bits = {value};
  return bits.u;
}

static uint64_t fpstream(void) {
  // Fill with values whose sums and products round, and a gather order that jumps across lines
  uint32_t seed = 12345;
  for (int i = 0; i < N; i++) {
    seed = seed * 1664525u + 1013904223u;
    x[i] = (double)(int32_t)(seed >> 12) / 4096.0 - 128.0;
    y[i] = (double)(int32_t)(seed & 0xffff) / 3.0;
  }
  for (int k = 0; k < GATHERS; k++) {
    seed = seed * 1664525u + 1013904223u;
    gather[k] = (seed >> 8) % N;
    scale[k] = (float)(int32_t)(seed & 0xfff) / 7.0f;
  }

  // Fused multiply-add over both arrays
  double alpha = 1.0 / 3.0;
  JC_OPAQUE(alpha);
  for (int i = 0; i < N; i++) y[i] = __builtin_fma(alpha, x[i], y[i]);

  // Gathered dot product in both precisions, with square roots of the magnitudes
  double sum = 0.0;
  float small = 0.0f;
  for (int k = 0; k < GATHERS; k++) {
    const double value = x[gather[k]];
    sum = __builtin_fma(value, (double)scale[k], sum);
    small = __builtin_fmaf((float)value, scale[k], small);
    if ((k & 7) == 0) sum += __builtin_sqrt(__builtin_fabs(y[gather[k]]));
  }

  // Divides whose operands miss, stored back
  for (int i = 0; i < N; i += 3) y[i] = y[i] / (1.0 + __builtin_fabs(x[i]));

  uint64_t checksum = bits_of(sum) ^ ((uint64_t)bits_of((double)small) << 1);
  for (int i = 0; i < N; i += 5) checksum = checksum * 31 + bits_of(y[i]);
  return checksum;
}

JC_KERNEL_MAIN(fpstream)
