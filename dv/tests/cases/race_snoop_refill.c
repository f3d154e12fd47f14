// Race of the requirements: a snoop on a line whose refill has already forwarded to a younger
// load. The program reads eight lines of data at 0x8002_0000 that it never writes (the
// testbench's snoop model sends Invalidate and CleanInvalidate on those lines at random,
// +snoop_inval and +snoop_clean, so they are refilled again and again). Each access pair is an
// older load whose address waits for a divide and a younger load of another word of the same
// line that issues at once: the younger one misses and allocates the refill, which serves it
// its word first; the older one merges into the refill or finds the line again. A snoop
// accepted meanwhile waits for the refill of its line to complete and then invalidates it; the
// load queue then orders the older load after the younger one (it refetches if it had not read
// the line before the invalidation). The testbench counts snoop invalidations of a line on
// which a load was served from the refill while the snoop waited for it (+race=snoop_refill
// fails the test when none occurred).
// With the testbench's second coherent agent (+agent=1, the script below) the lines also
// change: at random times the agent takes one of them from the core (Invalidate or
// CleanInvalidate) and writes a new version k into the upper half of each of its words (the
// lower half keeps the word's tag). Every value must carry its word's tag, and the younger load
// of a pair must return a version at least as new as the older one: an older load that read the
// new version was performed after the invalidation, so a younger load that read the old copy
// must have been refetched (the LSU's load-load ordering on line invalidations,
// doc/units/lsu.rst, which orders loads of one line, a superset of RVWMO's same-address rule).
// The memory scoreboard checks each value against the versions the line held in the load's
// window. Without the agent every version is 0 and Spike checks each retired instruction.
#include "elm_agent.h"
#include "elm_lib.h"

#define LINES 8
#define WORDS (LINES * 8)
#define ROUNDS 300

// The snooped lines (their address is in the test's +snoop_inval and +snoop_clean ranges); word
// w of line l holds the 16-bit tag (l << 8) | (w + 1) four times. Read through a volatile
// pointer: the agent changes them.
static const uint64_t region[WORDS] __attribute__((aligned(65536))) = {
    0x0001000100010001ull, 0x0002000200020002ull, 0x0003000300030003ull, 0x0004000400040004ull,
    0x0005000500050005ull, 0x0006000600060006ull, 0x0007000700070007ull, 0x0008000800080008ull,
    0x0101010101010101ull, 0x0102010201020102ull, 0x0103010301030103ull, 0x0104010401040104ull,
    0x0105010501050105ull, 0x0106010601060106ull, 0x0107010701070107ull, 0x0108010801080108ull,
    0x0201020102010201ull, 0x0202020202020202ull, 0x0203020302030203ull, 0x0204020402040204ull,
    0x0205020502050205ull, 0x0206020602060206ull, 0x0207020702070207ull, 0x0208020802080208ull,
    0x0301030103010301ull, 0x0302030203020302ull, 0x0303030303030303ull, 0x0304030403040304ull,
    0x0305030503050305ull, 0x0306030603060306ull, 0x0307030703070307ull, 0x0308030803080308ull,
    0x0401040104010401ull, 0x0402040204020402ull, 0x0403040304030403ull, 0x0404040404040404ull,
    0x0405040504050405ull, 0x0406040604060406ull, 0x0407040704070407ull, 0x0408040804080408ull,
    0x0501050105010501ull, 0x0502050205020502ull, 0x0503050305030503ull, 0x0504050405040504ull,
    0x0505050505050505ull, 0x0506050605060506ull, 0x0507050705070507ull, 0x0508050805080508ull,
    0x0601060106010601ull, 0x0602060206020602ull, 0x0603060306030603ull, 0x0604060406040604ull,
    0x0605060506050605ull, 0x0606060606060606ull, 0x0607060706070607ull, 0x0608060806080608ull,
    0x0701070107010701ull, 0x0702070207020702ull, 0x0703070307030703ull, 0x0704070407040704ull,
    0x0705070507050705ull, 0x0706070607060706ull, 0x0707070707070707ull, 0x0708070807080708ull};

// An older load of word wo whose address waits for a divide, then a younger load of word wy of
// the same line; returns the sum of both.
static void pair(const volatile uint64_t *line, unsigned wo, unsigned wy, uint64_t d,
                 uint64_t *vo, uint64_t *vy)
{
  uint64_t a;
  uint64_t q = 1000003;
  __asm__ volatile(
      "  divu %0, %0, %5\n"
      "  andi %0, %0, 0\n"
      "  add %0, %0, %2\n"
      "  ld %1, 0(%0)\n"
      "  ld %0, 0(%3)\n"
      : "+&r"(q), "=&r"(a)
      : "r"(line + wo), "r"(line + wy), "r"(0), "r"(d)
      : "memory");
  *vo = a;
  *vy = q;
}

// The agent's script: forever, after a random wait, a new version of a random one of the lines.
const elm_agent_cmd_t elm_agent_script[] = {
    /* 0 */ {AG_SET, 0, 1},
    /* 1 */ {AG_DELAY, 0, AG_RANGE(10, 100)},
    /* 2 */ {AG_WRITE_LINE, region, LINES},
    /* 3 */ {AG_INC, 0, 0},
    /* 4 */ {AG_LOOP, AG_AT(1), ~0ull},
    /* 5 */ {AG_END, 0, 0}};

// Version of a value: 0 while its upper half is still the tag, else the upper half.
static uint64_t version(uint64_t v, unsigned l, unsigned w)
{
  uint64_t tag = (uint64_t)((l << 8) | (w + 1)) * 0x00010001ull;
  elm_check((v & 0xffffffffull) == tag, 3);
  return (v >> 32) == tag ? 0 : v >> 32;
}

int main(void)
{
  const volatile uint64_t *mem = region;
  uint64_t newer = 0;
  elm_check((uintptr_t)region == 0x80020000u, 1);
  for (unsigned r = 0; r < ROUNDS; r++) {
    unsigned l = (r * 3) % LINES;
    unsigned wo = (r * 5 + 3) & 7;
    unsigned wy = (wo + 1 + (r & 3)) & 7;
    uint64_t vo;
    uint64_t vy;
    pair(&mem[l * 8], wo, wy, 3 + (r & 7), &vo, &vy);
    // The younger load no older than the older one (load-load ordering on the line).
    elm_check(version(vy, l, wy) >= version(vo, l, wo), 2);
    newer += version(vy, l, wy) > version(vo, l, wo);
  }
  elm_puts("pairs whose younger load read a newer version than the older one: ");
  elm_puthex(newer);
  elm_puts("\n");
  return 0;
}
