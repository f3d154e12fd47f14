// Stream prefetch bounds: three load streams run, one 8-byte load per 64-byte line, up to the
// last lines before memory the program may not touch: (1) the second half of a page whose
// next page is one the program never uses (it stands for an unmapped frame), (2) the last
// page of main memory (0xffff_f000, main memory ends at 0x1_0000_0000), (3) the first half of
// a page whose second half and next page a locked PMP region denies (M mode included). The
// prefetcher must stay inside the page of the load that trained it and check PMP and the
// main-memory range like a load. The testbench (elm_tb_perf) attributes every AXI read to
// its source and fails on any read in the ranges that +forbid_read names (the PMP region, past
// main memory), on a stream-prefetch read in the ranges of +forbid_pf_read (the page after
// stream 1: a load on the mispredicted path past the loop's exit branch may read it in M mode,
// a legal speculative access, counted and printed) and, in a configuration with a prefetcher,
// on fewer stream-prefetch lookups than +pf_min. The sum of the loads (memory never written:
// 0) is checked here and against Spike.
#include "elm_test.h"

  .macro STREAM base, first, lines
  li a0, \base + 64 * \first
  li a1, \lines
1:
  ld t0, 0(a0)
  add s3, s3, t0
  addi a0, a0, 64
  addi a1, a1, -1
  bnez a1, 1b
  .endm

  TEST_BEGIN
  li s3, 0
  // Locked PMP region 1 (TOR from pmpaddr0): no access to [0x9000_0800, 0x9000_1800).
  li t0, 0x90000800 >> 2
  csrw pmpaddr0, t0
  li t0, 0x90001800 >> 2
  csrw pmpaddr1, t0
  li t0, (0x88 << 8)  // pmp1cfg = L | TOR, no R/W/X; pmp0cfg = OFF
  csrw pmpcfg0, t0
  STREAM 0xa0000000, 32, 32
  STREAM 0xfffff000, 32, 32
  STREAM 0x90000000, 0, 32
  CHECK s3, 0, 1
  TEST_PASS
