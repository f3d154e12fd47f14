// Use case 4, load-load ordering on a line invalidation: pairs of an older load whose address
// waits for two divides and a younger load of another word of the same line that issues at once
// and reads the line first. The snoop model invalidates the program's two read-only lines at a
// high rate (+snoop_inval and +snoop_clean over them: Invalidate and CleanInvalidate). An
// invalidation that reaches its ordering point between the younger load's read and the older
// load's makes the load queue mark the older load, whose completion then flushes and refetches
// it, so the younger load reads the line again after it. The testbench counts those refetches
// (+snoop_case=load_order fails the test when none happened). Every load returns the data's
// fixed value; Spike checks each retired instruction.
#include "elm_lib.h"

#define WORDS 16
#define ROUNDS 400

// The snooped lines (their address is in the test's +snoop_inval and +snoop_clean ranges).
static const uint64_t region[WORDS] __attribute__((aligned(65536))) = {
    0x1101110111011101ull, 0x1102110211021102ull, 0x1103110311031103ull, 0x1104110411041104ull,
    0x1105110511051105ull, 0x1106110611061106ull, 0x1107110711071107ull, 0x1108110811081108ull,
    0x2201220122012201ull, 0x2202220222022202ull, 0x2203220322032203ull, 0x2204220422042204ull,
    0x2205220522052205ull, 0x2206220622062206ull, 0x2207220722072207ull, 0x2208220822082208ull};

// An older load of word wo whose address waits for two divides, then a younger load of word wy
// of the same line; returns the sum of both.
static uint64_t pair(const uint64_t *line, unsigned wo, unsigned wy, uint64_t d)
{
  uint64_t a;
  uint64_t q = 1000003;
  __asm__ volatile(
      "  divu %0, %0, %4\n"
      "  divu %0, %0, %4\n"
      "  andi %0, %0, 0\n"
      "  add %0, %0, %2\n"
      "  ld %1, 0(%0)\n"
      "  ld %0, 0(%3)\n"
      : "+&r"(q), "=&r"(a)
      : "r"(line + wo), "r"(line + wy), "r"(d)
      : "memory");
  return a + q;
}

int main(void)
{
  uint64_t sum = 0;
  uint64_t expect = 0;
  elm_check((uintptr_t)region == 0x80020000u, 1);
  for (unsigned r = 0; r < ROUNDS; r++) {
    unsigned l = r & 1;
    unsigned wo = (r * 5 + 3) & 7;
    unsigned wy = (wo + 1 + (r & 3)) & 7;
    const uint64_t *line = &region[l * 8];
    sum += pair(line, wo, wy, 3 + (r & 7));
    expect += line[wo] + line[wy];
  }
  elm_check(sum == expect, 2);
  return 0;
}
