// Reset under traffic: a program that keeps the AXI port busy with refills and write-backs
// from start to end (a 64 KiB array, twice the Application D-cache, cleared by the start-up
// code, written, then read back in two orders). The testbench (+reset_at=N) asserts reset in
// a cycle with AXI reads and writes open, reloads the memory from the ELF and checks the whole
// second run against Spike.
#include "elm_lib.h"

#define N 8192

static uint64_t buf[N];

static uint64_t mix(uint64_t v)
{
  v ^= v >> 31;
  v *= 0x9e3779b97f4a7c15ull;
  v ^= v >> 29;
  return v;
}

int main(void)
{
  for (int i = 0; i < N; i++) {
    buf[i] = mix((uint64_t)i);
  }
  uint64_t fwd = 0;
  for (int i = 0; i < N; i++) {
    fwd += buf[i];
  }
  // Stride 9 visits every element once (9 and N are coprime).
  uint64_t strided = 0;
  for (int i = 0, j = 0; i < N; i++, j = (j + 9) & (N - 1)) {
    strided += buf[j];
  }
  elm_check(fwd == strided, 1);
  elm_puts("reset_traffic: ");
  elm_puthex(fwd);
  elm_putchar('\n');
  return 0;
}
