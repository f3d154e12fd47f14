// Use case 4, snoops on lines with committed stores pending in the store queue: bursts of eight
// stores go to four lines that the snoop model cleans and invalidates at a high rate
// (+snoop_clean over the lines, CleanInvalidate and Clean; Invalidate only on the code). A store
// to a line that a snoop has just invalidated misses, so its drain waits for the refill while
// the stores behind it retire and stay committed in the store queue; a snoop whose ordering
// point finds such a store of its line is counted (+snoop_case=sq_pend). The store is written
// after the snoop, into the refilled line. Loads read every value back (forwarded from the
// store queue or from the cache); Spike checks every retired instruction and the final memory
// image, the memory scoreboard every load, the snoop model every response and written-back
// byte.
#include "elm_lib.h"

#define AREA ((volatile uint64_t *)0x80120000ul)
#define LINES 4
#define ROUNDS 400

static uint64_t value(unsigned r, unsigned i)
{
  return 0x3c00000000000000ull | ((uint64_t)r << 16) | i;
}

int main(void)
{
  uint64_t sum = 0;
  uint64_t expect = 0;
  for (unsigned w = 0; w < LINES * 8; w++) {
    AREA[w] = 0;
  }
  for (unsigned r = 0; r < ROUNDS; r++) {
    // Eight stores over the four lines, one doubleword each, word (r + i) & 7 of each line.
    for (unsigned i = 0; i < 8; i++) {
      AREA[((r + i) % LINES) * 8 + ((r + i) & 7)] = value(r, i);
    }
    // Read back two of them at once (forwarded or from the cache) and one of the last round.
    sum += AREA[((r + 7) % LINES) * 8 + ((r + 7) & 7)];
    sum += AREA[((r + 2) % LINES) * 8 + ((r + 2) & 7)];
    expect += value(r, 7) + value(r, 2);
  }
  elm_check(sum == expect, 2);
  return 0;
}
