#include "kernel.h"

#define ROWS 2560
#define MAX_NNZ (ROWS * 12)
#define X_BITS 19

static int32_t row_ptr[ROWS + 1];
static int32_t col[MAX_NNZ];
static double val[MAX_NNZ];
static double x_warm[1 << X_BITS];
static double x_meas[1 << X_BITS];
static double y[ROWS];

__attribute__((noipa)) static void spmv(const int32_t *rp, const int32_t *ci, const double *v,
                                           const double *x, double *out, int rows)
{
  for (int r = 0; r < rows; r++) {
    double sum = 0.0;
    for (int k = rp[r]; k < rp[r + 1]; k++)
      sum += v[k] * x[ci[k]];
    out[r] = sum;
  }
}

int main(void)
{
  uint64_t seed = 0x5eed0001;
  int nnz = 0;

  // rows of 4 to 11 entries, columns uniform over x
  for (int r = 0; r < ROWS; r++) {
    row_ptr[r] = nnz;
    nnz += 4 + (int)((lcg_next(&seed) >> 61));
  }
  row_ptr[ROWS] = nnz;
  for (int k = 0; k < nnz; k += 2) {
    uint64_t bits = lcg_next(&seed);
    col[k] = (int32_t)((bits >> 40) & ((1u << X_BITS) - 1u));
    col[k + 1] = (int32_t)((bits >> 13) & ((1u << X_BITS) - 1u));
  }

  MARK(MARK_WARMUP);
  spmv(row_ptr, col, val, x_warm, y, ROWS);

  MARK(MARK_MEASURE);
  spmv(row_ptr, col, val, x_meas, y, ROWS);

  MARK(MARK_END);
  keep((uint64_t)y[ROWS - 1]);
  return 0;
}
