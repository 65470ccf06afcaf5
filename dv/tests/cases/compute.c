// L1-resident integer matrix multiply
#include "jc_kernel.h"

#define N 24

static int32_t a[N][N];
static int32_t b[N][N];
static int32_t c[N][N];

static uint64_t compute(void) {
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (int32_t)(jc_mix((uint64_t)(i * N + j)) & 0xff) - 128;
      b[i][j] = (int32_t)(jc_mix((uint64_t)(i * N + j + 1000)) & 0xff) - 128;
    }
  }

  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      int32_t sum = 0;
      for (int k = 0; k < N; k++) sum += a[i][k] * b[k][j];
      c[i][j] = sum;
    }
  }

  uint64_t checksum = 0;
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) checksum = checksum * 31 + (uint32_t)c[i][j];
  }
  return checksum;
}

JC_KERNEL_MAIN(compute)
