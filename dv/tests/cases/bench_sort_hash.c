// Integer sort-and-hash benchmark, L1-resident (about 9 KiB of data): LSD radix sort of 1024
// 32-bit keys (four 8-bit passes) followed by a four-lane multiplicative hash of the sorted
// keys, repeated on two key sets. The first run warms the caches and predictors; the second
// runs between report marks 0 and 1, whose cycle distance and mcycle/minstret values the
// testbench prints as the kernel's cycles, instructions and IPC.
#include "elm_lib.h"

#define N 1024

static uint32_t keys[N];
static uint32_t tmp[N];
static uint32_t count[256];

static void radix_sort(uint32_t *a, uint32_t *t)
{
  for (int shift = 0; shift < 32; shift += 8) {
    for (int i = 0; i < 256; i++) count[i] = 0;
    for (int i = 0; i < N; i++) count[(a[i] >> shift) & 0xff]++;
    uint32_t sum = 0;
    for (int i = 0; i < 256; i++) {
      uint32_t c = count[i];
      count[i] = sum;
      sum += c;
    }
    for (int i = 0; i < N; i++) {
      uint32_t k = a[i];
      t[count[(k >> shift) & 0xff]++] = k;
    }
    uint32_t *x = a;
    a = t;
    t = x;
  }
}

static uint64_t hash4(const uint32_t *a)
{
  uint64_t h0 = 1;
  uint64_t h1 = 2;
  uint64_t h2 = 3;
  uint64_t h3 = 4;
  for (int i = 0; i < N; i += 4) {
    h0 = (h0 ^ a[i]) * 0x9e3779b97f4a7c15ull;
    h1 = (h1 ^ a[i + 1]) * 0xc2b2ae3d27d4eb4full;
    h2 = (h2 ^ a[i + 2]) * 0x165667b19e3779f9ull;
    h3 = (h3 ^ a[i + 3]) * 0x27d4eb2f165667c5ull;
  }
  return h0 ^ (h1 << 1) ^ (h2 << 2) ^ (h3 << 3);
}

static uint64_t kernel(void)
{
  uint64_t h = 0;
  uint32_t s = 2463534242u;
  for (int set = 0; set < 2; set++) {
    for (int i = 0; i < N; i++) {
      s ^= s << 13;
      s ^= s >> 17;
      s ^= s << 5;
      keys[i] = s;
    }
    radix_sort(keys, tmp);
    for (int i = 1; i < N; i++) {
      elm_check(keys[i - 1] <= keys[i], 1);
    }
    h ^= hash4(keys) + (uint64_t)set;
  }
  return h;
}

int main(void)
{
  uint64_t warm = kernel();
  elm_mark(0);
  uint64_t h = kernel();
  elm_mark(1);
  elm_check(h == warm, 2);
  return 0;
}
