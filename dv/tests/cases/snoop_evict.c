// Use case 4, snoops on lines being evicted: the program writes 12 lines in each of four sets
// (stride 4 KiB, more lines per set than either configuration has ways), so that nearly every
// store misses and its dirty victim goes to the write-back buffer. The testbench's snoop model
// sends Clean and CleanInvalidate to those lines (+snoop_clean over the area with
// +snoop_page_lines=4: the four sets the program uses) and Invalidate only to the program's
// code (+snoop_inval). A snoop whose line is in the write-back buffer at its ordering point is
// answered from that entry after the write-back's B response; the snoop model checks each
// response (dirty only after the B, never before a write-back open at the request), every
// written-back byte, and the testbench counts the case (+snoop_case=wbb). Each round reads back
// what the previous round wrote to every line; Spike checks every retired instruction and the
// final memory image.
#include "elm_lib.h"

#define AREA ((volatile uint64_t *)0x80100000ul)
#define WAYS 12
#define SETS 4
#define ROUNDS 40
#define PAGE_WORDS 512
#define LINE_WORDS 8

static uint64_t value(unsigned r, unsigned k, unsigned s)
{
  return 0x5a00000000000000ull | ((uint64_t)r << 24) | ((uint64_t)k << 8) | s;
}

static volatile uint64_t *word(unsigned k, unsigned s, unsigned w)
{
  return AREA + k * PAGE_WORDS + s * LINE_WORDS + w;
}

int main(void)
{
  unsigned bad = 0;
  for (unsigned r = 0; r < ROUNDS; r++) {
    for (unsigned k = 0; k < WAYS; k++) {
      for (unsigned s = 0; s < SETS; s++) {
        if (r != 0 && *word(k, s, (r - 1) & 7) != value(r - 1, k, s)) {
          bad++;
        }
        *word(k, s, r & 7) = value(r, k, s);
      }
    }
  }
  elm_check(bad == 0, 2);
  for (unsigned k = 0; k < WAYS; k++) {
    for (unsigned s = 0; s < SETS; s++) {
      for (unsigned w = 0; w < 8; w++) {
        unsigned last = ROUNDS - 8 + ((w - ROUNDS) & 7);
        elm_check(*word(k, s, w) == value(last, k, s), 3);
      }
    }
  }
  return 0;
}
