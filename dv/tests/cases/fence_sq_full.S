// FENCE behind a full store queue (LSU document, "FENCE": the fence completes only when every
// older load has produced data and no store older than it is left in the SQ; RVWMO, FENCE
// RW,RW). Machine mode, rounds of 20 to 28 SD to distinct lines the core does not hold (each
// drain misses, so the committed stores stay queued and the SQ fills: 24 entries in the
// Application configuration, 8 in the Management one), then FENCE, then a load of another
// line not held. The testbench (elm_tb_lsu_check, +fence_probe) fails a demand read of a
// probe line while the store queue still holds a committed store, and +lsu_case=fence_full_sq
// a run in which the head fence was never checked with a full SQ at its position. The stored
// values are checked against Spike (co-simulation and the final memory image).
#include "elm_test.h"

#define ROUNDS 48
#define STORE_BASE 0x81000000  // lines never used by the program image
#define PROBE_BASE 0x82000000  // one probe line per 4 KiB page

  TEST_BEGIN
  li s0, STORE_BASE
  li s1, PROBE_BASE
  li s2, ROUNDS
  li s3, 12345       // LCG state: the number of stores of each round
  li s4, 0           // sum of the probe loads (memory never written: 0)
  li s6, 0x9e3779b97f4a7c15
1:
  // n = 20 + (state >> 33) % 9
  li t0, 6364136223846793005
  mul s3, s3, t0
  li t0, 1442695040888963407
  add s3, s3, t0
  srli t1, s3, 33
  li t0, 9
  remu t1, t1, t0
  addi t1, t1, 20
2:
  add s6, s6, s2
  sd s6, 0(s0)
  addi s0, s0, 64
  addi t1, t1, -1
  bnez t1, 2b
  fence
  ld t2, 0(s1)
  add s4, s4, t2
  li t0, 4096
  add s1, s1, t0
  addi s2, s2, -1
  bnez s2, 1b
  CHECK s4, 0, 1
  // Read back the last store (nonzero; the co-simulation checks its value).
  ld t2, -64(s0)
  bnez t2, 3f
  TEST_FAIL 2
3:
  TEST_PASS
