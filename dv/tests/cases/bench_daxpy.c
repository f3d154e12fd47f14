// DAXPY benchmark, double precision, L1-resident: y = a * x + y on 512-element vectors (8 KiB
// of data), the loop unrolled four times by hand (four FLD pairs, four FMADD.D, four FSD per
// iteration). A warm-up pass brings x, y and the code into the caches; between report marks 0
// and 1 the kernel runs eight times over the vectors (4096 elements), so the cycles between the
// marks divided by 4096 are the cycles per element. With a = 2 and small integers in x and y
// every result is exact, and the program checks the final sum against its closed form.
#include "elm_lib.h"

#define N 512
#define REPS 8

static double x[N] __attribute__((aligned(64)));
static double y[N] __attribute__((aligned(64)));

static void daxpy(int n, double a, const double *restrict xv, double *restrict yv)
{
  for (int i = 0; i < n; i += 4) {
    double x0 = xv[i];
    double x1 = xv[i + 1];
    double x2 = xv[i + 2];
    double x3 = xv[i + 3];
    double y0 = yv[i];
    double y1 = yv[i + 1];
    double y2 = yv[i + 2];
    double y3 = yv[i + 3];
    yv[i] = __builtin_fma(a, x0, y0);
    yv[i + 1] = __builtin_fma(a, x1, y1);
    yv[i + 2] = __builtin_fma(a, x2, y2);
    yv[i + 3] = __builtin_fma(a, x3, y3);
  }
}

int main(void)
{
  elm_fp_enable();
  for (int i = 0; i < N; i++) {
    x[i] = (double)(i & 63);
    y[i] = (double)(i >> 6);
  }
  const double a = 2.0;
  daxpy(N, a, x, y);
  elm_mark(0);
  for (int r = 0; r < REPS; r++) {
    daxpy(N, a, x, y);
  }
  elm_mark(1);
  // After 1 + REPS passes: y[i] = (i >> 6) + 2 * (1 + REPS) * (i & 63).
  double sum = 0.0;
  for (int i = 0; i < N; i++) {
    sum += y[i];
  }
  // sum of (i >> 6) over 512 = 64 * (0 + ... + 7) = 1792; sum of (i & 63) = 8 * 2016 = 16128.
  const double expect = 1792.0 + 2.0 * (1 + REPS) * 16128.0;
  elm_check(sum == expect, 1);
  return 0;
}
