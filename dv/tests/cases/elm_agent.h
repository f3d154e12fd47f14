// elm_agent.h: the script of the testbench's second coherent agent (elm_tb_l2_agent in the
// cluster-L2 model, on with +agent=1). A program defines the global array elm_agent_script;
// the agent reads it from the ELF image at the start and runs it against the program, taking
// each line it accesses through the snoop channel first (a write: CleanInvalidate, then the
// memory write; a read: Clean, then the memory read). Words the agent writes must be words
// the program never stores to (give them lines of their own, ELM_AGENT_LINE in .data, which the
// start-up code does not clear); the program may read them, and use AMOs on them that write
// back the value they read.
#ifndef ELM_AGENT_H
#define ELM_AGENT_H

#include <stdint.h>

#define AG_END 0         // stop
#define AG_WRITE 1       // *addr = k + arg
#define AG_READ 2        // log *addr
#define AG_DELAY 3       // wait a random number of cycles in [lo, hi]: arg = AG_RANGE(lo, hi)
#define AG_INC 4         // k++
#define AG_LOOP 5        // if k < arg: go to command number addr
#define AG_POLL_GE 6     // read *addr until it is >= k + arg (not logged)
#define AG_DUMP 7        // addr[0] = log size, addr[1..] = the log (line by line)
#define AG_WRITE_PAIR 8  // *addr = *(uint64_t *)arg = k, in one snoop (one line)
#define AG_WRITE_LINE 9  // a random one of arg lines from addr: every word's upper half = k
#define AG_UNTIL 10      // read *addr; while it is 0, go to command number arg
#define AG_SET 11        // k = arg

#define AG_RANGE(lo, hi) (((uint64_t)(hi) << 32) | (uint64_t)(lo))
#define AG_AT(n) ((const volatile void *)(uintptr_t)(n))

typedef struct {
  uint64_t op;
  const volatile void *addr;
  uint64_t arg;
} elm_agent_cmd_t;

// A doubleword alone in its line, initialized in the ELF image (not cleared at start-up).
typedef struct {
  volatile uint64_t v;
  uint64_t pad[7];
} __attribute__((aligned(64))) elm_agent_line_t;

#define ELM_AGENT_LINE __attribute__((section(".data"), aligned(64)))

#endif
