#include "kernel.h"

#define COUNT 29000
#define A_BITS 19

static int32_t b[COUNT];
static int64_t a_warm[1 << A_BITS];
static int64_t a_meas[1 << A_BITS];

__attribute__((noipa)) static int64_t gather(const int32_t *idx, const int64_t *a, int count)
{
  int64_t sum = 0;
  for (int i = 0; i < count; i++) {
    int32_t j = idx[i];
    if (j >= 0)
      sum += a[j];
  }
  return sum;
}

int main(void)
{
  uint64_t seed = 0x5eed0006;

  // indices in [-2^19, 2^19): the negative half is skipped
  for (int i = 0; i < COUNT; i += 2) {
    uint64_t bits = lcg_next(&seed);
    b[i] = (int32_t)(bits >> 32) >> (31 - A_BITS);
    b[i + 1] = (int32_t)(bits >> 8) >> (31 - A_BITS);
  }

  // a[] keeps Spike's zeroed memory: only the gather addresses matter
  MARK(MARK_WARMUP);
  int64_t total = gather(b, a_warm, COUNT);

  MARK(MARK_MEASURE);
  total += gather(b, a_meas, COUNT);

  MARK(MARK_END);
  keep((uint64_t)total);
  return 0;
}
