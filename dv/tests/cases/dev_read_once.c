// A device load reads its device once (LSU document: device loads are not searched; device
// space is accessed once, at the ROB head). The AXI model's read-sensitive device register
// (+dev_count_reg, a word of the HTIF page) returns the number of its reads. Each round loads
// a pointer to it from a line the snoop model keeps invalidating (so the device load's address
// is often late and the load waits for its first pass), then the device load, then a younger
// load at an address 5 mod 8 (it crosses a doubleword, so the load queue counts it as having
// read any line) and a younger load of another pointer (a line the snoop model invalidates),
// while the snoop model sends Invalidate and CleanInvalidate for unrelated
// lines (+snoop_inval, +snoop_clean). Every device load must return the count one above the
// previous one (exit code 2) and the last must equal the number of device loads (exit code
// 3; on Spike, which has no such register, every read returns 0); the testbench (elm_tb_lsu_check, +dev_read_count) requires as many AXI reads of device
// space as retired device loads and each load of the register to return its read count, and
// +lsu_case=dev_issue_marked a run in which a device load
// was marked on an invalidation before its first pass.
#include "elm_lib.h"

#define ROUNDS 400
#define DEV_COUNT 0x40000f00u  // the read-sensitive register (+dev_count_reg)

// Pointers to the register, in lines the snoop model invalidates (never written).
static const uint64_t ptr_line[64] __attribute__((aligned(4096))) = {
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT,
    DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT, DEV_COUNT};

// Data the crossing loads read (the program writes it: Clean and CleanInvalidate only).
static uint64_t cross_data[512] __attribute__((aligned(4096)));

int main(void)
{
  uint64_t prev = 0;
  uint64_t sum = 0;
  int counting = 0;
  // The test's +snoop_inval and +snoop_clean ranges name these addresses.
  elm_check((uintptr_t)ptr_line == 0x80002000u && (uintptr_t)cross_data == 0x80003000u, 1);
  for (unsigned i = 0; i < 512; i++) cross_data[i] = i * 0x0101010101010101ull;
  for (unsigned r = 0; r < ROUNDS; r++) {
    uint64_t v;
    uint64_t c;
    uint64_t p;
    const uint64_t *pp = &ptr_line[(r * 9) & 63];
    const unsigned char *cp = (const unsigned char *)&cross_data[(r * 13) & 255] + 5;
    const uint64_t *yp = &ptr_line[(r * 9 + 17) & 63];
    uint64_t y;
    __asm__ volatile(
        "  ld %[p], 0(%[pp])\n"
        "  ld %[v], 0(%[p])\n"
        "  ld %[c], 0(%[cp])\n"
        "  ld %[y], 0(%[yp])\n"
        : [v] "=&r"(v), [c] "=&r"(c), [p] "=&r"(p), [y] "=&r"(y)
        : [pp] "r"(pp), [cp] "r"(cp), [yp] "r"(yp)
        : "memory");
    elm_check(y == DEV_COUNT, 5);
    // On Spike (no such register) the word reads 0 every time.
    if (r == 0) counting = (v != 0);
    elm_check(counting ? v == prev + 1 : v == 0, 2);
    prev = v;
    sum += c;
  }
  elm_check(!counting || prev == ROUNDS, 3);
  return sum == 0 ? 4 : 0;
}
