// Single-precision matrix multiply
#include "jc_kernel.h"

#define N 16

static float a[N][N];
static float b[N][N];
static float c[N][N];

// Small integers and quarters keep every sum exact, so host and target agree bit for bit
static uint64_t sgemm(void) {
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (float)((int)(jc_mix((uint64_t)(i * N + j)) & 15) - 8) * 0.25f;
      b[i][j] = (float)((int)(jc_mix((uint64_t)(i * N + j + 500)) & 15) - 8);
    }
  }

  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      float sum = 0.0f;
      for (int k = 0; k < N; k++) sum += a[i][k] * b[k][j];
      c[i][j] = sum;
    }
  }

  uint64_t checksum = 0;
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      union {
        float f;
        uint32_t u;
      } bits = {c[i][j]};
      checksum = checksum * 33 + bits.u;
    }
  }
  return checksum;
}

JC_KERNEL_MAIN(sgemm)
