// Sorting: quicksort and insertion sort of the same pseudo-random array must agree, be
// ordered, and keep the sum and xor of the elements.
#include "elm_lib.h"

#define N 300

static int64_t a[N];
static int64_t b[N];

static uint64_t lcg(uint64_t *s)
{
  *s = *s * 6364136223846793005ull + 1442695040888963407ull;
  return *s >> 17;
}

static void quicksort(int64_t *v, int lo, int hi)
{
  while (lo < hi) {
    int64_t p = v[(lo + hi) / 2];
    int i = lo;
    int j = hi;
    while (i <= j) {
      while (v[i] < p) i++;
      while (v[j] > p) j--;
      if (i <= j) {
        int64_t t = v[i];
        v[i] = v[j];
        v[j] = t;
        i++;
        j--;
      }
    }
    if (j - lo < hi - i) {
      quicksort(v, lo, j);
      lo = i;
    } else {
      quicksort(v, i, hi);
      hi = j;
    }
  }
}

static void insertion_sort(int64_t *v, int n)
{
  for (int i = 1; i < n; i++) {
    int64_t x = v[i];
    int j = i - 1;
    while (j >= 0 && v[j] > x) {
      v[j + 1] = v[j];
      j--;
    }
    v[j + 1] = x;
  }
}

int main(void)
{
  uint64_t s = 12345;
  int64_t sum = 0;
  uint64_t x = 0;
  for (int i = 0; i < N; i++) {
    a[i] = (int64_t)lcg(&s) - (1ll << 45);
    b[i] = a[i];
    sum += a[i];
    x ^= (uint64_t)a[i];
  }
  quicksort(a, 0, N - 1);
  insertion_sort(b, N);
  int64_t sum2 = 0;
  uint64_t x2 = 0;
  for (int i = 0; i < N; i++) {
    elm_check(a[i] == b[i], 1);
    if (i > 0) {
      elm_check(a[i - 1] <= a[i], 2);
    }
    sum2 += a[i];
    x2 ^= (uint64_t)a[i];
  }
  elm_check(sum == sum2, 3);
  elm_check(x == x2, 4);
  return 0;
}
