// Stream prefetch bounds with the MSHRs free at each stream's end: the three streams of
// pf_page_bound (up to the end of a page followed by a page the program never uses, up to the
// end of main memory, up to a locked PMP region that starts in the middle of a page), each
// followed by a pause of dependent divisions with no memory access, so that the stream's own
// misses have completed while the stream is still active and every further prefetch lookup
// the prefetcher makes finds a free MSHR: a lookup past the page end, past main memory or into
// the PMP region would become an AXI read. The testbench checks as for pf_page_bound
// (+forbid_read: no read of any source in the PMP region or past main memory;
// +forbid_pf_read: no stream-prefetch read of the page after stream 1; +pf_min: prefetch
// lookups made). The sum of the loads (memory never written: 0) is checked here and against
// Spike.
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

  // About 40 dependent 64-bit divisions (over a thousand cycles), no load or store.
  .macro PAUSE
  li t1, 40
  li t2, -1
  li t3, 3
2:
  div t2, t2, t3
  ori t2, t2, 1
  addi t1, t1, -1
  bnez t1, 2b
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
  PAUSE
  STREAM 0xfffff000, 32, 32
  PAUSE
  STREAM 0x90000000, 0, 32
  PAUSE
  CHECK s3, 0, 1
  TEST_PASS
